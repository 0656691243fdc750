// =============================================================================
// wv_me_span.sv : clamped row span from adjacent strips
// =============================================================================

module wv_me_span
  import wv_pkg::*;
  import wv_me_pkg::*;
#(
    parameter  int unsigned POSITIONS = 3,
    parameter  int unsigned STRIP     = STRIP_PIX,
    parameter  int unsigned OUT       = SPAN_PIX,
    parameter  int unsigned LANE_W    = 9,
    localparam int unsigned SHIFT_W   = $clog2(STRIP),
    localparam int unsigned POS_W     = $clog2(POSITIONS)
) (
    input  logic                                     clk_i,
    input  logic                                     valid_i,
    input  logic        [POSITIONS*STRIP-1:0][7:0]   strips_i,
    input  logic        [        SHIFT_W-1:0]        shift_i,
    // lanes below left_lanes_i repeat the frame's first pixel, which is the
    // first byte of position left_pos_i, and lanes above right_lane_i repeat
    // the last pixel, byte right_byte_i of position right_pos_i
    input  logic        [         LANE_W-1:0]        left_lanes_i,
    input  logic        [          POS_W-1:0]        left_pos_i,
    input  logic signed [         LANE_W-1:0]        right_lane_i,
    input  logic        [          POS_W-1:0]        right_pos_i,
    input  logic        [        SHIFT_W-1:0]        right_byte_i,
    output logic        [            OUT-1:0][7:0]   span_o
);

  logic [POSITIONS-1:0][STRIP-1:0][7:0] by_pos;
  logic [7:0] left_pixel;
  logic [7:0] right_pixel;

  assign by_pos      = strips_i;
  assign left_pixel  = by_pos[left_pos_i][0];
  assign right_pixel = by_pos[right_pos_i][right_byte_i];

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int lane = 0; lane < OUT; lane++) begin
        if (LANE_W'(lane) < left_lanes_i) begin
          span_o[lane] <= left_pixel;
        end else if ($signed(LANE_W'(lane)) > right_lane_i) begin
          span_o[lane] <= right_pixel;
        end else begin
          span_o[lane] <= strips_i[32'(shift_i)+lane];
        end
      end
    end
  end

endmodule : wv_me_span
