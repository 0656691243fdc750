// =============================================================================
// wv_me_pkg.sv : motion estimation constants and types
// =============================================================================

package wv_me_pkg;
  import wv_pkg::*;

  // ===========================================================================
  // Window geometry
  // ===========================================================================
  localparam int unsigned ME_REFS = 3;
  localparam int unsigned STRIP_PIX = 64;
  localparam int unsigned ROW_BITS = STRIP_PIX * 8;
  localparam int unsigned DEC_PIX = STRIP_PIX / 4;
  localparam int unsigned DEC_BITS = DEC_PIX * 8;
  localparam int unsigned STRIP_IDX_W = 12;  // strips of a frame, up to 64 x 36
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned SLOT_ROW_W = 8;
  localparam int unsigned COORD_W = 14;  // signed pixel coordinate

  localparam int unsigned LAST_SLOTS = 7;
  localparam int unsigned LAST_REACH = 2;
  localparam int unsigned LAST_MARGIN = 56;
  localparam int unsigned LAST_ROWS = 176;
  localparam int unsigned ALT_SLOTS = 5;
  localparam int unsigned ALT_REACH = 1;
  localparam int unsigned ALT_MARGIN = 40;
  localparam int unsigned ALT_ROWS = 144;

  // Four-cycle port schedule of the window RAMs
  localparam logic [1:0] PHASE_MD = 2'd3;

  typedef enum logic {
    FILL_LUMA   = 1'b0,
    FILL_CHROMA = 1'b1
  } wv_me_plane_e;

  // Slot tag, set when the strip's last row is written
  typedef struct packed {
    logic                valid;
    logic [SB_ROW_W-1:0] sb_row;
    logic [SB_COL_W-1:0] strip;
  } wv_me_tag_t;

  // Per-row bookkeeping from command issue to beat arrival
  typedef struct packed {
    wv_me_plane_e         plane;
    logic [SLOT_W-1:0]    slot;
    logic [SLOT_ROW_W-1:0] row;
    logic [DIM_W-1:0]     y;
    logic [2:0]           beats;
    logic [5:0]           edge_byte;  // last byte inside the frame
    logic                 strip_last;
    logic [SB_COL_W-1:0]  strip;
    logic [SB_ROW_W-1:0]  sb_row;
  } wv_me_row_meta_t;

  // ===========================================================================
  // Integer search
  // ===========================================================================
  localparam int unsigned SPAN_PIX = 71;  // 64 columns and 8 offsets
  localparam int unsigned DEC_SPAN_PIX = 47;  // 16 columns and 32 offsets
  localparam int unsigned FINE_LANES = 8;  // per offset row, two rows a pass
  localparam int unsigned COARSE_LANES = 32;
  localparam int unsigned BLOCK_SAD_W = 14;
  localparam int unsigned GROUPS = 128;  // sums of eight differences
  localparam int unsigned PASS_ROW_W = 7;

  typedef struct packed {
    logic signed [7:0] row;
    logic signed [7:0] col;
  } wv_me_vec_t;

  // Vector of lane 0 of the pass's first offset row, and the lanes in use
  typedef struct packed {
    wv_me_vec_t base;
    logic [5:0] lanes;
  } wv_me_pass_t;

  // ===========================================================================
  // Search results
  // ===========================================================================
  localparam int unsigned ME_COST_W = 20;
  localparam int unsigned ME_SHAPES = 169;
  localparam int unsigned ME_IDX_W = 8;
  localparam int unsigned ME_CAND_ADDR_W = 1 + 2 + ME_IDX_W;

  typedef struct packed {
    logic                 valid;
    logic [ME_COST_W-1:0] cost;
    wv_mv_t               mv;
  } wv_me_cand_t;

endpackage : wv_me_pkg
