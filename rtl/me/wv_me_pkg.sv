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

  // Rows of the strips of one SB row
  typedef struct packed {
    logic [DIM_W-1:0] luma_top;
    logic [DIM_W-1:0] chroma_top;
    logic [DIM_W-1:0] luma_first;
    logic [DIM_W-1:0] luma_last;
    logic [DIM_W-1:0] chroma_first;
    logic [DIM_W-1:0] chroma_last;
  } wv_me_row_geom_t;

  // Per-row bookkeeping from command issue to beat arrival
  typedef struct packed {
    wv_me_plane_e          plane;
    logic [SLOT_W-1:0]     slot;
    logic [SLOT_ROW_W-1:0] row;
    logic [DIM_W-1:0]      y;
    logic [2:0]            beats;
    logic [5:0]            edge_byte;   // last byte inside the frame
    logic                  strip_last;
    logic [SB_COL_W-1:0]   strip;
    logic [SB_ROW_W-1:0]   sb_row;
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

  // Previous-frame MV field of an SB, beside each candidate bank: eight mi
  // rows of four beats, two 8-byte entries a beat
  localparam int unsigned PMV_ROWS = 8;
  localparam int unsigned PMV_ROW_BEATS = 4;
  localparam int unsigned PMV_BEATS = PMV_ROWS * PMV_ROW_BEATS;
  localparam int unsigned PMV_BEAT_W = $clog2(PMV_BEATS);
  localparam int unsigned PMV_ADDR_W = 7;
  localparam int unsigned PMV_ENTRY_W = 64;

  // Sub-pel vector in quarter pels
  localparam int unsigned QMV_W = 12;
  localparam int unsigned ME_SQUARES = 85;

  // Entry index of square block s: the 64x64, four 32x32, 16 16x16, 64 8x8
  function automatic logic [ME_IDX_W-1:0] square_index(input logic [6:0] square);
    if (square == '0) return '0;
    if (square < 7'd5) return ME_IDX_W'(square) + ME_IDX_W'(4);
    if (square < 7'd21) return ME_IDX_W'(square) + ME_IDX_W'(20);
    return ME_IDX_W'(square) + ME_IDX_W'(84);
  endfunction

  typedef struct packed {
    logic signed [QMV_W-1:0] row;
    logic signed [QMV_W-1:0] col;
  } wv_me_qvec_t;

  // Span read of mode decision: 72 bytes of one row from x, plane 0 luma
  // and 1 chroma, whose x is an even byte
  localparam int unsigned MD_SPAN_BYTES = 72;

  typedef struct packed {
    logic [1:0]                ref_idx;
    logic                      plane;
    logic signed [COORD_W-1:0] x;
    logic signed [COORD_W-1:0] y;
  } wv_me_span_req_t;

endpackage : wv_me_pkg
