// =============================================================================
// wv_md_mi_pkg.sv : mode-info store and MV reference list types
// =============================================================================

package wv_md_mi_pkg;
  import wv_pkg::*;

  // ===========================================================================
  // Store
  // ===========================================================================
  localparam int unsigned MI_READS    = 10;
  localparam int unsigned MI_CANDS    = 8;
  localparam int unsigned MI_ABOVE    = 8;   // read port of the above unit
  localparam int unsigned MI_LEFT     = 9;   // read port of the left unit
  localparam int unsigned MI_LB_ROWS  = 3;
  localparam int unsigned MI_LB_DEPTH = MI_LB_ROWS * (1 << SB_COL_W);
  localparam int unsigned MI_LB_AW    = $clog2(MI_LB_DEPTH);
  localparam int unsigned MI_LB_W     = 256;
  localparam int unsigned MV_REFS     = 3;

  typedef struct packed {
    wv_ref_frame_e  ref_frame;
    wv_inter_mode_e inter_mode;
    wv_mv_t         mv;
  } wv_md_mi_entry_t;

  // Unit position relative to the SB origin, rows and columns -3 to 7
  typedef struct packed {
    logic signed [3:0] row;
    logic signed [3:0] col;
  } wv_md_mi_pos_t;

  // ===========================================================================
  // Reference list
  // ===========================================================================
  localparam int unsigned MVREF_TAG_W   = 4;

  typedef struct packed {
    logic [MVREF_TAG_W-1:0] tag;
    logic                   bank;
    logic [MI_COL_W-1:0]    tile_col_start;
    wv_bsize_e              bsize;
    logic [MI_COL_W-1:0]    mi_col;
    logic [MI_ROW_W-1:0]    mi_row;
  } wv_md_mvref_req_t;

  // Index 0 LAST, 1 GOLDEN, 2 ALTREF
  typedef struct packed {
    logic [MVREF_TAG_W-1:0]   tag;
    wv_mv_t [MV_REFS-1:0]     best_mv;
    wv_mv_t [MV_REFS-1:0]     near_mv;
    wv_mv_t [MV_REFS-1:0]     nearest_mv;
    logic [2:0]               mode_ctx;
    logic [2:0]               ref_p1_ctx;
    logic [2:0]               ref_p2_ctx;
    logic                     above_inter;
    logic                     left_inter;
  } wv_md_mvref_res_t;

endpackage : wv_md_mi_pkg
