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
    input  logic                                   clk_i,
    input  logic                                   valid_i,
    input  logic        [POSITIONS*STRIP-1:0][7:0] strips_i,
    input  logic        [        SHIFT_W-1:0]      shift_i,
    // lanes below left_lanes_i repeat the frame's first pixel, which is the
    // first byte of position left_pos_i, and lanes above right_lane_i repeat
    // the last pixel, byte right_byte_i of position right_pos_i
    input  logic        [         LANE_W-1:0]      left_lanes_i,
    input  logic        [          POS_W-1:0]      left_pos_i,
    input  logic signed [         LANE_W-1:0]      right_lane_i,
    input  logic        [          POS_W-1:0]      right_pos_i,
    input  logic        [        SHIFT_W-1:0]      right_byte_i,
    // chroma spans clamp U and V pairs, so each lane repeats the edge byte
    // of its own component
    input  logic                                   pairs_i,
    output logic        [            OUT-1:0][7:0] span_o
);

  localparam int unsigned PADDED = 1 << POS_W;

  logic [PADDED-1:0][STRIP-1:0][7:0] by_pos;
  logic [1:0][7:0] left_pixel;
  logic [1:0][7:0] right_pixel;
  logic [SHIFT_W-1:0] right_pair;

  // Positions past the last repeat it, so that no select leaves the array
  if (PADDED > POSITIONS) begin : g_pad
    assign by_pos = {{(PADDED - POSITIONS) {strips_i[POSITIONS*STRIP-1-:STRIP]}}, strips_i};
  end else begin : g_full
    assign by_pos = strips_i;
  end
  assign right_pair = {right_byte_i[SHIFT_W-1:1], 1'b0};

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      left_pixel[part] = pairs_i ? by_pos[left_pos_i][part] : by_pos[left_pos_i][0];
      right_pixel[part] = pairs_i ? by_pos[right_pos_i][right_pair+SHIFT_W'(part)]
                                  : by_pos[right_pos_i][right_byte_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int lane = 0; lane < OUT; lane++) begin
        if (LANE_W'(lane) < left_lanes_i) begin
          span_o[lane] <= left_pixel[lane%2];
        end else if ($signed(LANE_W'(lane)) > right_lane_i) begin
          span_o[lane] <= right_pixel[lane%2];
        end else begin
          span_o[lane] <= strips_i[32'(shift_i)+lane];
        end
      end
    end
  end

endmodule : wv_me_span
