// =============================================================================
// wv_me_subpel_pkg.sv : sub-pel engine constants and stream record
// =============================================================================

package wv_me_subpel_pkg;
  import wv_pkg::*;
  import wv_me_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned SP_LANE_W = 9;
  localparam int unsigned SP_LANES = STRIP_PIX;
  localparam int unsigned SP_VARIANTS = 3;
  localparam int unsigned SP_CANDS = 8;
  localparam int unsigned SP_TAPS = 8;
  localparam int unsigned SP_HALF_TAPS = SP_TAPS / 2;
  localparam int unsigned SP_STREAM_PIX = SP_LANES + SP_TAPS;
  localparam int unsigned SP_HISTORY = SP_TAPS + 1;
  localparam int unsigned SP_PART_W = 17;
  localparam int unsigned SP_GROUP_W = 11;
  localparam int unsigned SP_SAD_W = 20;
  localparam int unsigned SP_SQUARES = ME_SQUARES + 2 * 5;  // LAST, then five each
  localparam int unsigned SP_SQUARE_W = 7;
  localparam int unsigned SP_OFFSET_W = 4;
  localparam int unsigned SP_DIFF_W = QMV_W + 1;
  localparam int unsigned SP_TAP_W = 9;

  // ===========================================================================
  // Regular 8-tap filter at quarter-pel phases 0 to 3
  // ===========================================================================
  localparam logic signed [SP_TAP_W-1:0] SP_FILTER[4][SP_TAPS] = '{
      '{9'sd0, 9'sd0, 9'sd0, 9'sd128, 9'sd0, 9'sd0, 9'sd0, 9'sd0},
      '{-9'sd1, 9'sd4, -9'sd16, 9'sd112, 9'sd37, -9'sd11, 9'sd4, -9'sd1},
      '{-9'sd1, 9'sd6, -9'sd19, 9'sd78, 9'sd78, -9'sd19, 9'sd6, -9'sd1},
      '{-9'sd1, 9'sd4, -9'sd11, 9'sd37, 9'sd112, -9'sd16, 9'sd4, -9'sd1}
  };

  // Steps of the eight neighbours
  localparam int SP_STEP_ROW[SP_CANDS] = '{-1, -1, -1, 0, 0, 1, 1, 1};
  localparam int SP_STEP_COL[SP_CANDS] = '{-1, 0, 1, -1, 1, -1, 0, 1};

  // ===========================================================================
  // Records
  // ===========================================================================
  typedef struct packed {
    logic [5:0]                  shift;
    logic [SP_LANE_W-1:0]        left_lanes;
    logic signed [SP_LANE_W-1:0] right_lane;
    logic [1:0]                  left_pos;
    logic [1:0]                  right_pos;
    logic [5:0]                  right_byte;
  } wv_me_sp_span_t;

  // One step of one block, held from its setup to the end of its decision
  typedef struct packed {
    logic [SP_VARIANTS-1:0][SP_TAPS-1:0][SP_TAP_W-1:0] col_taps;
    logic [SP_VARIANTS-1:0]                            col_early;
    logic [SP_VARIANTS-1:0][SP_TAPS-1:0][SP_TAP_W-1:0] row_taps;
    logic [SP_VARIANTS-1:0]                            row_early;
    logic [SP_LANES-1:0]                               lane_mask;
    logic [5:0]                                        src_x;
    logic [5:0]                                        src_y;
    logic [6:0]                                        size;
    wv_me_vec_t                                        vec;
    logic signed [SP_OFFSET_W-1:0]                     center_row;
    logic signed [SP_OFFSET_W-1:0]                     center_col;
    logic                                              quarter;
    logic [SP_SQUARE_W-1:0]                            square;
    wv_me_qvec_t                                       best;
    logic [ME_COST_W-1:0]                              cost;
    logic                                              final_step;
    logic [1:0]                                        job_ref;
    wv_me_vec_t                                        p0;
  } wv_me_sp_stream_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Round by 7 bits and clip to a pixel
  function automatic logic [7:0] sp_clip_pixel(input logic signed [SP_PART_W-1:0] sum);
    logic signed [SP_PART_W-1:0] value;
    value = (sum + $signed(SP_PART_W'(64))) >>> 7;
    if (value < 0) return 8'd0;
    if (value > 255) return 8'd255;
    return value[7:0];
  endfunction

  // First result of each reference: LAST holds every square, the others five
  function automatic logic [SP_SQUARE_W-1:0] sp_result_base(input logic [1:0] ref_idx);
    return (ref_idx == 2'd0) ? '0 :
        SP_SQUARE_W'(ME_SQUARES) + ((ref_idx == 2'd2) ? SP_SQUARE_W'(5) : '0);
  endfunction

endpackage : wv_me_subpel_pkg
