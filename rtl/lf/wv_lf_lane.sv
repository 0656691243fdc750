// =============================================================================
// wv_lf_lane.sv : one pixel line of the VP9 deblocking filter
// =============================================================================

module wv_lf_lane
  import wv_lf_pkg::*;
(
    input  logic         clk_i,
    input  logic         en_i,
    input  wv_lf_line_t  line_i,
    input  wv_lf_param_t param_i,
    output wv_lf_line_t  line_o
);

  // Pixel index: 0..7 are p7..p0, 8..15 are q0..q7
  localparam int unsigned P0 = 7;
  localparam int unsigned Q0 = 8;

  function automatic logic [7:0] abs_diff(input logic [7:0] a, input logic [7:0] b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic logic signed [8:0] clamp_s8(input logic signed [10:0] value);
    if (value > 11'sd127) return 9'sd127;
    if (value < -11'sd128) return -9'sd128;
    return 9'(value);
  endfunction

  function automatic logic [7:0] clamp_u8(input logic signed [10:0] value);
    if (value > 11'sd255) return 8'd255;
    if (value < 11'sd0) return 8'd0;
    return 8'(value);
  endfunction

  // ===========================================================================
  // Stage 1: decisions and the narrow filter value
  // ===========================================================================
  logic       filter_mask;
  logic       flat_in;
  logic       flat_out;
  logic       high_var;
  logic [9:0] edge_sum;

  always_comb begin
    filter_mask = 1'b1;
    for (int tap = P0 - 3; tap < P0; tap++) begin
      if (abs_diff(line_i[tap], line_i[tap+1]) > 8'(param_i.limit_i)) filter_mask = 1'b0;
    end
    for (int tap = Q0; tap < Q0 + 3; tap++) begin
      if (abs_diff(line_i[tap], line_i[tap+1]) > 8'(param_i.limit_i)) filter_mask = 1'b0;
    end
    // The sum reaches 637, so it needs ten bits
    edge_sum = {1'b0, abs_diff(line_i[P0], line_i[Q0]), 1'b0} +
        10'(abs_diff(line_i[P0-1], line_i[Q0+1]) >> 1);
    if (edge_sum > 10'(param_i.limit_e)) filter_mask = 1'b0;

    flat_in = 1'b1;
    for (int tap = P0 - 3; tap < P0; tap++) begin
      if (abs_diff(line_i[tap], line_i[P0]) > 8'd1) flat_in = 1'b0;
    end
    for (int tap = Q0 + 1; tap <= Q0 + 3; tap++) begin
      if (abs_diff(line_i[tap], line_i[Q0]) > 8'd1) flat_in = 1'b0;
    end

    flat_out = 1'b1;
    for (int tap = 0; tap < P0 - 3; tap++) begin
      if (abs_diff(line_i[tap], line_i[P0]) > 8'd1) flat_out = 1'b0;
    end
    for (int tap = Q0 + 4; tap < LF_TAPS; tap++) begin
      if (abs_diff(line_i[tap], line_i[Q0]) > 8'd1) flat_out = 1'b0;
    end

    high_var = (abs_diff(line_i[P0-1], line_i[P0]) > 8'(param_i.thresh_h)) ||
        (abs_diff(line_i[Q0+1], line_i[Q0]) > 8'(param_i.thresh_h));
  end

  typedef enum logic [1:0] {
    MODE_KEEP,
    MODE_NARROW,
    MODE_FLAT8,
    MODE_FLAT16
  } mode_e;

  mode_e              mode;
  mode_e              mode_q;
  logic               high_var_q;
  wv_lf_line_t        line_q;
  logic signed [10:0] p1_in;
  logic signed [10:0] p0_in;
  logic signed [10:0] q0_in;
  logic signed [10:0] q1_in;
  logic signed [ 8:0] base;
  logic signed [ 8:0] filt;
  logic signed [ 8:0] filt_q;

  assign p1_in = 11'(line_i[P0-1]);
  assign p0_in = 11'(line_i[P0]);
  assign q0_in = 11'(line_i[Q0]);
  assign q1_in = 11'(line_i[Q0+1]);

  // The narrow filter value needs only the four inner pixels, so it is formed
  // here beside the decisions to shorten stage 2.
  always_comb begin
    base = high_var ? clamp_s8(p1_in - q1_in) : 9'sd0;
    filt = clamp_s8(11'(base) + 11'sd3 * (q0_in - p0_in));
  end

  always_comb begin
    mode = MODE_KEEP;
    if ((param_i.wd != LF_WD_NONE) && filter_mask) begin
      if ((param_i.wd == LF_WD_16) && flat_out && flat_in) mode = MODE_FLAT16;
      else if ((param_i.wd != LF_WD_4) && flat_in) mode = MODE_FLAT8;
      else mode = MODE_NARROW;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      mode_q     <= mode;
      high_var_q <= high_var;
      line_q     <= line_i;
      filt_q     <= filt;
    end
  end

  // ===========================================================================
  // Stage 2: filtered pixels
  // ===========================================================================
  // The tap sums are written as balanced trees of pairs, because a running
  // sum was built as a chain of adders that missed the clock.
  function automatic logic [11:0] tree_sum16(input logic [15:0][7:0] terms);
    logic [7:0][ 8:0] level1;
    logic [3:0][ 9:0] level2;
    logic [1:0][10:0] level3;
    for (int k = 0; k < 8; k++) level1[k] = 9'(terms[2*k]) + 9'(terms[2*k+1]);
    for (int k = 0; k < 4; k++) level2[k] = 10'(level1[2*k]) + 10'(level1[2*k+1]);
    for (int k = 0; k < 2; k++) level3[k] = 11'(level2[2*k]) + 11'(level2[2*k+1]);
    return 12'(level3[0]) + 12'(level3[1]);
  endfunction

  function automatic logic [10:0] tree_sum8(input logic [7:0][7:0] terms);
    logic [3:0][8:0] level1;
    logic [1:0][9:0] level2;
    for (int k = 0; k < 4; k++) level1[k] = 9'(terms[2*k]) + 9'(terms[2*k+1]);
    for (int k = 0; k < 2; k++) level2[k] = 10'(level1[2*k]) + 10'(level1[2*k+1]);
    return 11'(level2[0]) + 11'(level2[1]);
  endfunction

  // Wide taps p7..q7 with the outer pixels repeated past either end
  function automatic logic [11:0] wide_sum(input wv_lf_line_t line, input int center);
    logic [15:0][7:0] terms;
    terms[0] = line[center];
    terms[1] = line[center];
    for (int offset = 1; offset <= 7; offset++) begin
      terms[2*offset]   = line[(center-offset<0)?0 : center-offset];
      terms[2*offset+1] = line[(center+offset>15)?15 : center+offset];
    end
    return tree_sum16(terms) + 12'd8;
  endfunction

  // Eight-wide taps p3..q3 with p3 and q3 repeated
  function automatic logic [10:0] flat8_sum(input wv_lf_line_t line, input int center);
    logic [7:0][7:0] terms;
    terms[0] = line[center];
    terms[1] = line[center];
    for (int offset = 1; offset <= 3; offset++) begin
      terms[2*offset]   = line[(center-offset<P0-3)?P0-3 : center-offset];
      terms[2*offset+1] = line[(center+offset>Q0+3)?Q0+3 : center+offset];
    end
    return tree_sum8(terms) + 11'd4;
  endfunction

  logic signed [10:0] p1;
  logic signed [10:0] p0;
  logic signed [10:0] q0;
  logic signed [10:0] q1;
  logic signed [ 8:0] filt1;
  logic signed [ 8:0] filt2;
  logic signed [ 8:0] half;
  wv_lf_line_t        narrow;
  wv_lf_line_t        flat8;
  wv_lf_line_t        flat16;

  assign p1 = 11'(line_q[P0-1]);
  assign p0 = 11'(line_q[P0]);
  assign q0 = 11'(line_q[Q0]);
  assign q1 = 11'(line_q[Q0+1]);

  always_comb begin
    filt1 = ((filt_q + 9'sd4 > 9'sd127) ? 9'sd127 : filt_q + 9'sd4) >>> 3;
    filt2 = ((filt_q + 9'sd3 > 9'sd127) ? 9'sd127 : filt_q + 9'sd3) >>> 3;
    half = (filt1 + 9'sd1) >>> 1;
    narrow = line_q;
    narrow[P0] = clamp_u8(p0 + 11'(filt2));
    narrow[Q0] = clamp_u8(q0 - 11'(filt1));
    if (!high_var_q) begin
      narrow[P0-1] = clamp_u8(p1 + 11'(half));
      narrow[Q0+1] = clamp_u8(q1 - 11'(half));
    end

    flat8 = line_q;
    for (int tap = P0 - 2; tap <= Q0 + 2; tap++) begin
      flat8[tap] = 8'(flat8_sum(line_q, tap) >> 3);
    end

    flat16 = line_q;
    for (int tap = 1; tap <= 14; tap++) begin
      flat16[tap] = 8'(wide_sum(line_q, tap) >> 4);
    end
  end

  always_comb begin
    case (mode_q)
      MODE_NARROW: line_o = narrow;
      MODE_FLAT8:  line_o = flat8;
      MODE_FLAT16: line_o = flat16;
      default:     line_o = line_q;
    endcase
  end

endmodule : wv_lf_lane
