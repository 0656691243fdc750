// =============================================================================
// wv_tq_fadst16.sv : 16-point forward ADST, eight stages
// =============================================================================

module wv_tq_fadst16
  import wv_tq_fwd_pkg::*;
#(
    parameter int unsigned VALUE_W = 18
) (
    input  logic                     clk_i,
    input  logic                     advance_i,
    input  logic [15:0][VALUE_W-1:0] in_data_i,
    output logic [15:0][VALUE_W-1:0] out_data_o
);

  localparam int unsigned PROD_W = VALUE_W + 15;
  localparam int unsigned SUM_W = PROD_W + 2;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic product_t mul(logic [VALUE_W-1:0] value, int factor);
    return product_t'($signed(value)) * product_t'(factor);
  endfunction

  function automatic value_t scale(sum_t sum);
    return value_t'((sum + sum_t'(ROUND_14)) >>> SHIFT_14);
  endfunction

  // ===========================================================================
  // Stage 1, rotation products
  // ===========================================================================
  // Pair j rotates inputs 15 - 2j and 2j by the angle of COS_(4j+1)
  product_t [7:0] hi_cos1_q;
  product_t [7:0] hi_sin1_q;
  product_t [7:0] lo_cos1_q;
  product_t [7:0] lo_sin1_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int j = 0; j < 8; j++) begin
        hi_cos1_q[j] <= mul(in_data_i[15-2*j], cos_of(4 * j + 1));
        hi_sin1_q[j] <= mul(in_data_i[15-2*j], cos_of(31 - 4 * j));
        lo_cos1_q[j] <= mul(in_data_i[2*j], cos_of(4 * j + 1));
        lo_sin1_q[j] <= mul(in_data_i[2*j], cos_of(31 - 4 * j));
      end
    end
  end

  // ===========================================================================
  // Stages 2 to 8
  // ===========================================================================
  sum_t     [ 15:0] pair;
  value_t   [ 15:0] e2_q;
  value_t   [  7:0] f3_q;
  product_t [ 15:0] prod3_q;
  value_t   [  3:0] g4_q;
  value_t   [ 15:8] f4_odd_q;
  product_t [  7:0] prod4_q;
  value_t           y0_5_q;
  value_t           y15_5_q;
  product_t [  1:0] prod5_q;
  value_t   [ 11:8] g5_q;
  value_t   [  7:4] g5_odd_q;
  product_t [  7:0] prod5_odd_q;
  value_t           y0_6_q;
  value_t           y1_6_q;
  value_t           y3_6_q;
  value_t           y12_6_q;
  value_t           y14_6_q;
  value_t           y15_6_q;
  value_t   [15:12] g6_q;
  value_t           h2_6_q;
  value_t           h3_6_q;
  product_t [  3:0] prod6_q;
  value_t   [ 15:0] y7_q;
  product_t [  1:0] prod7_q;
  value_t   [ 15:0] y8_q;

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      pair[2*j]   = sum_t'(hi_cos1_q[j]) + sum_t'(lo_sin1_q[j]);
      pair[2*j+1] = sum_t'(hi_sin1_q[j]) - sum_t'(lo_cos1_q[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      // Stage 2
      for (int k = 0; k < 8; k++) begin
        e2_q[k]   <= scale(pair[k] + pair[k+8]);
        e2_q[k+8] <= scale(pair[k] - pair[k+8]);
      end

      // Stage 3
      for (int k = 0; k < 4; k++) begin
        f3_q[k]   <= e2_q[k] + e2_q[k+4];
        f3_q[k+4] <= e2_q[k] - e2_q[k+4];
      end
      prod3_q[0] <= mul(e2_q[8], COS_4);
      prod3_q[1] <= mul(e2_q[9], COS_28);
      prod3_q[2] <= mul(e2_q[8], COS_28);
      prod3_q[3] <= mul(e2_q[9], COS_4);
      prod3_q[4] <= mul(e2_q[10], COS_20);
      prod3_q[5] <= mul(e2_q[11], COS_12);
      prod3_q[6] <= mul(e2_q[10], COS_12);
      prod3_q[7] <= mul(e2_q[11], COS_20);
      prod3_q[8] <= mul(e2_q[13], COS_4);
      prod3_q[9] <= mul(e2_q[12], COS_28);
      prod3_q[10] <= mul(e2_q[12], COS_4);
      prod3_q[11] <= mul(e2_q[13], COS_28);
      prod3_q[12] <= mul(e2_q[15], COS_20);
      prod3_q[13] <= mul(e2_q[14], COS_12);
      prod3_q[14] <= mul(e2_q[14], COS_20);
      prod3_q[15] <= mul(e2_q[15], COS_12);

      // Stage 4, with q8 to q15 the sums of product pairs
      g4_q[0] <= f3_q[0] + f3_q[2];
      g4_q[1] <= f3_q[1] + f3_q[3];
      g4_q[2] <= f3_q[0] - f3_q[2];
      g4_q[3] <= f3_q[1] - f3_q[3];
      f4_odd_q[8] <= scale(
          sum_t'(prod3_q[0]) + sum_t'(prod3_q[1]) + sum_t'(prod3_q[8]) - sum_t'(prod3_q[9])
      );
      f4_odd_q[9] <= scale(
          sum_t'(prod3_q[2]) - sum_t'(prod3_q[3]) + sum_t'(prod3_q[10]) + sum_t'(prod3_q[11])
      );
      f4_odd_q[10] <= scale(
          sum_t'(prod3_q[4]) + sum_t'(prod3_q[5]) + sum_t'(prod3_q[12]) - sum_t'(prod3_q[13])
      );
      f4_odd_q[11] <= scale(
          sum_t'(prod3_q[6]) - sum_t'(prod3_q[7]) + sum_t'(prod3_q[14]) + sum_t'(prod3_q[15])
      );
      f4_odd_q[12] <= scale(
          sum_t'(prod3_q[0]) + sum_t'(prod3_q[1]) - sum_t'(prod3_q[8]) + sum_t'(prod3_q[9])
      );
      f4_odd_q[13] <= scale(
          sum_t'(prod3_q[2]) - sum_t'(prod3_q[3]) - sum_t'(prod3_q[10]) - sum_t'(prod3_q[11])
      );
      f4_odd_q[14] <= scale(
          sum_t'(prod3_q[4]) + sum_t'(prod3_q[5]) - sum_t'(prod3_q[12]) + sum_t'(prod3_q[13])
      );
      f4_odd_q[15] <= scale(
          sum_t'(prod3_q[6]) - sum_t'(prod3_q[7]) - sum_t'(prod3_q[14]) - sum_t'(prod3_q[15])
      );
      prod4_q[0] <= mul(f3_q[4], COS_8);
      prod4_q[1] <= mul(f3_q[5], COS_24);
      prod4_q[2] <= mul(f3_q[4], COS_24);
      prod4_q[3] <= mul(f3_q[5], COS_8);
      prod4_q[4] <= mul(f3_q[7], COS_8);
      prod4_q[5] <= mul(f3_q[6], COS_24);
      prod4_q[6] <= mul(f3_q[6], COS_8);
      prod4_q[7] <= mul(f3_q[7], COS_24);

      // Stage 5
      y0_5_q <= g4_q[0];
      y15_5_q <= -g4_q[1];
      prod5_q[0] <= mul(g4_q[2], COS_16);
      prod5_q[1] <= mul(g4_q[3], COS_16);
      g5_q[8] <= f4_odd_q[8] + f4_odd_q[10];
      g5_q[9] <= f4_odd_q[9] + f4_odd_q[11];
      g5_q[10] <= f4_odd_q[8] - f4_odd_q[10];
      g5_q[11] <= f4_odd_q[9] - f4_odd_q[11];
      g5_odd_q[4] <= scale(
          sum_t'(prod4_q[0]) + sum_t'(prod4_q[1]) + sum_t'(prod4_q[4]) - sum_t'(prod4_q[5])
      );
      g5_odd_q[5] <= scale(
          sum_t'(prod4_q[2]) - sum_t'(prod4_q[3]) + sum_t'(prod4_q[6]) + sum_t'(prod4_q[7])
      );
      g5_odd_q[6] <= scale(
          sum_t'(prod4_q[0]) + sum_t'(prod4_q[1]) - sum_t'(prod4_q[4]) + sum_t'(prod4_q[5])
      );
      g5_odd_q[7] <= scale(
          sum_t'(prod4_q[2]) - sum_t'(prod4_q[3]) - sum_t'(prod4_q[6]) - sum_t'(prod4_q[7])
      );
      prod5_odd_q[0] <= mul(f4_odd_q[12], COS_8);
      prod5_odd_q[1] <= mul(f4_odd_q[13], COS_24);
      prod5_odd_q[2] <= mul(f4_odd_q[12], COS_24);
      prod5_odd_q[3] <= mul(f4_odd_q[13], COS_8);
      prod5_odd_q[4] <= mul(f4_odd_q[15], COS_8);
      prod5_odd_q[5] <= mul(f4_odd_q[14], COS_24);
      prod5_odd_q[6] <= mul(f4_odd_q[14], COS_8);
      prod5_odd_q[7] <= mul(f4_odd_q[15], COS_24);

      // Stage 6
      y0_6_q <= y0_5_q;
      y15_6_q <= y15_5_q;
      h2_6_q <= scale(-sum_t'(prod5_q[0]) - sum_t'(prod5_q[1]));
      h3_6_q <= scale(sum_t'(prod5_q[0]) - sum_t'(prod5_q[1]));
      y1_6_q <= -g5_q[8];
      y14_6_q <= g5_q[9];
      y3_6_q <= -g5_odd_q[4];
      y12_6_q <= g5_odd_q[5];
      prod6_q[0] <= mul(g5_odd_q[6], COS_16);
      prod6_q[1] <= mul(g5_odd_q[7], COS_16);
      prod6_q[2] <= mul(g5_q[10], COS_16);
      prod6_q[3] <= mul(g5_q[11], COS_16);
      g6_q[12] <= scale(
          sum_t'(prod5_odd_q[0]) + sum_t'(prod5_odd_q[1]) +
                           sum_t'(prod5_odd_q[4]) - sum_t'(prod5_odd_q[5])
      );
      g6_q[13] <= scale(
          sum_t'(prod5_odd_q[2]) - sum_t'(prod5_odd_q[3]) +
                           sum_t'(prod5_odd_q[6]) + sum_t'(prod5_odd_q[7])
      );
      g6_q[14] <= scale(
          sum_t'(prod5_odd_q[0]) + sum_t'(prod5_odd_q[1]) -
                           sum_t'(prod5_odd_q[4]) + sum_t'(prod5_odd_q[5])
      );
      g6_q[15] <= scale(
          sum_t'(prod5_odd_q[2]) - sum_t'(prod5_odd_q[3]) -
                           sum_t'(prod5_odd_q[6]) - sum_t'(prod5_odd_q[7])
      );

      // Stage 7
      y7_q[0] <= y0_6_q;
      y7_q[1] <= y1_6_q;
      y7_q[2] <= g6_q[12];
      y7_q[3] <= y3_6_q;
      y7_q[4] <= scale(sum_t'(prod6_q[0]) + sum_t'(prod6_q[1]));
      y7_q[5] <= '0;
      y7_q[6] <= scale(sum_t'(prod6_q[2]) + sum_t'(prod6_q[3]));
      y7_q[7] <= h2_6_q;
      y7_q[8] <= h3_6_q;
      y7_q[9] <= scale(sum_t'(prod6_q[3]) - sum_t'(prod6_q[2]));
      y7_q[10] <= '0;
      y7_q[11] <= scale(sum_t'(prod6_q[1]) - sum_t'(prod6_q[0]));
      y7_q[12] <= y12_6_q;
      y7_q[13] <= -g6_q[13];
      y7_q[14] <= y14_6_q;
      y7_q[15] <= y15_6_q;
      prod7_q[0] <= mul(g6_q[14], COS_16);
      prod7_q[1] <= mul(g6_q[15], COS_16);

      // Stage 8
      y8_q <= y7_q;
      y8_q[5] <= scale(-sum_t'(prod7_q[0]) - sum_t'(prod7_q[1]));
      y8_q[10] <= scale(sum_t'(prod7_q[0]) - sum_t'(prod7_q[1]));
    end
  end

  assign out_data_o = y8_q;

endmodule : wv_tq_fadst16
