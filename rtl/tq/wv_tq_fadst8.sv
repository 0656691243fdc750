// =============================================================================
// wv_tq_fadst8.sv : 8-point forward ADST, six stages
// =============================================================================

module wv_tq_fadst8
  import wv_tq_fwd_pkg::*;
#(
    parameter int unsigned VALUE_W = 18
) (
    input  logic                    clk_i,
    input  logic                    advance_i,
    input  logic [7:0][VALUE_W-1:0] in_data_i,
    output logic [7:0][VALUE_W-1:0] out_data_o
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

  function automatic value_t scale_neg(sum_t sum);
    return value_t'((sum_t'(ROUND_14_NEG) - sum) >>> SHIFT_14);
  endfunction

  // ===========================================================================
  // Stage 1, rotation products
  // ===========================================================================
  // Pair j rotates inputs hi and lo by the angle of COS_c
  product_t [3:0] hi_cos1_q;
  product_t [3:0] hi_sin1_q;
  product_t [3:0] lo_cos1_q;
  product_t [3:0] lo_sin1_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      hi_cos1_q[0] <= mul(in_data_i[7], COS_2);
      hi_sin1_q[0] <= mul(in_data_i[7], COS_30);
      lo_cos1_q[0] <= mul(in_data_i[0], COS_2);
      lo_sin1_q[0] <= mul(in_data_i[0], COS_30);
      hi_cos1_q[1] <= mul(in_data_i[5], COS_10);
      hi_sin1_q[1] <= mul(in_data_i[5], COS_22);
      lo_cos1_q[1] <= mul(in_data_i[2], COS_10);
      lo_sin1_q[1] <= mul(in_data_i[2], COS_22);
      hi_cos1_q[2] <= mul(in_data_i[3], COS_18);
      hi_sin1_q[2] <= mul(in_data_i[3], COS_14);
      lo_cos1_q[2] <= mul(in_data_i[4], COS_18);
      lo_sin1_q[2] <= mul(in_data_i[4], COS_14);
      hi_cos1_q[3] <= mul(in_data_i[1], COS_26);
      hi_sin1_q[3] <= mul(in_data_i[1], COS_6);
      lo_cos1_q[3] <= mul(in_data_i[6], COS_26);
      lo_sin1_q[3] <= mul(in_data_i[6], COS_6);
    end
  end

  // ===========================================================================
  // Stages 2 to 6
  // ===========================================================================
  sum_t [7:0] pair;
  value_t [7:0] e2_q;
  value_t [3:0] f3_q;
  product_t [7:0] prod3_q;
  value_t [3:0] f4_q;
  value_t [7:4] f4_odd_q;
  product_t [3:0] prod5_q;
  value_t y0_5_q;
  value_t y1_5_q;
  value_t y6_5_q;
  value_t y7_5_q;
  value_t [7:0] y6_q;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      pair[2*j]   = sum_t'(hi_cos1_q[j]) + sum_t'(lo_sin1_q[j]);
      pair[2*j+1] = sum_t'(hi_sin1_q[j]) - sum_t'(lo_cos1_q[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      // Stage 2
      for (int k = 0; k < 4; k++) begin
        e2_q[k]   <= scale(pair[k] + pair[k+4]);
        e2_q[k+4] <= scale(pair[k] - pair[k+4]);
      end

      // Stage 3
      f3_q[0] <= e2_q[0] + e2_q[2];
      f3_q[1] <= e2_q[1] + e2_q[3];
      f3_q[2] <= e2_q[0] - e2_q[2];
      f3_q[3] <= e2_q[1] - e2_q[3];
      prod3_q[0] <= mul(e2_q[4], COS_8);
      prod3_q[1] <= mul(e2_q[5], COS_24);
      prod3_q[2] <= mul(e2_q[4], COS_24);
      prod3_q[3] <= mul(e2_q[5], COS_8);
      prod3_q[4] <= mul(e2_q[7], COS_8);
      prod3_q[5] <= mul(e2_q[6], COS_24);
      prod3_q[6] <= mul(e2_q[6], COS_8);
      prod3_q[7] <= mul(e2_q[7], COS_24);

      // Stage 4
      f4_q <= f3_q;
      f4_odd_q[4] <= scale(
          sum_t'(prod3_q[0]) + sum_t'(prod3_q[1]) + sum_t'(prod3_q[4]) - sum_t'(prod3_q[5])
      );
      f4_odd_q[5] <= scale(
          sum_t'(prod3_q[2]) - sum_t'(prod3_q[3]) + sum_t'(prod3_q[6]) + sum_t'(prod3_q[7])
      );
      f4_odd_q[6] <= scale(
          sum_t'(prod3_q[0]) + sum_t'(prod3_q[1]) - sum_t'(prod3_q[4]) + sum_t'(prod3_q[5])
      );
      f4_odd_q[7] <= scale(
          sum_t'(prod3_q[2]) - sum_t'(prod3_q[3]) - sum_t'(prod3_q[6]) - sum_t'(prod3_q[7])
      );

      // Stage 5
      prod5_q[0] <= mul(f4_q[2], COS_16);
      prod5_q[1] <= mul(f4_q[3], COS_16);
      prod5_q[2] <= mul(f4_odd_q[6], COS_16);
      prod5_q[3] <= mul(f4_odd_q[7], COS_16);
      y0_5_q <= f4_q[0];
      y1_5_q <= -f4_odd_q[4];
      y6_5_q <= f4_odd_q[5];
      y7_5_q <= -f4_q[1];

      // Stage 6
      y6_q[0] <= y0_5_q;
      y6_q[1] <= y1_5_q;
      y6_q[2] <= scale(sum_t'(prod5_q[2]) + sum_t'(prod5_q[3]));
      y6_q[3] <= scale_neg(sum_t'(prod5_q[0]) + sum_t'(prod5_q[1]));
      y6_q[4] <= scale(sum_t'(prod5_q[0]) - sum_t'(prod5_q[1]));
      y6_q[5] <= scale_neg(sum_t'(prod5_q[2]) - sum_t'(prod5_q[3]));
      y6_q[6] <= y6_5_q;
      y6_q[7] <= y7_5_q;
    end
  end

  assign out_data_o = y6_q;

endmodule : wv_tq_fadst8
