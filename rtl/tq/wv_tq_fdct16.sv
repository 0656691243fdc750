// =============================================================================
// wv_tq_fdct16.sv : 16-point forward DCT, nine stages
// =============================================================================

module wv_tq_fdct16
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
  localparam int unsigned SUM_W = PROD_W + 1;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic product_t mul(value_t value, int factor);
    return product_t'(value) * product_t'(factor);
  endfunction

  function automatic value_t scale(sum_t sum);
    return value_t'((sum + sum_t'(ROUND_14)) >>> SHIFT_14);
  endfunction

  // ===========================================================================
  // Stage 1, fold
  // ===========================================================================
  logic   [7:0][VALUE_W-1:0] sum1_q;
  value_t [7:0]              s1_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int n = 0; n < 8; n++) begin
        sum1_q[n] <= $signed(in_data_i[n]) + $signed(in_data_i[15-n]);
        s1_q[7-n] <= $signed(in_data_i[n]) - $signed(in_data_i[15-n]);
      end
    end
  end

  // ===========================================================================
  // Even half, stages 2 to 7
  // ===========================================================================
  logic [7:0][VALUE_W-1:0] even7;
  logic [7:0][VALUE_W-1:0] even8_q;
  logic [7:0][VALUE_W-1:0] even9_q;

  wv_tq_fdct8 #(
      .VALUE_W(VALUE_W)
  ) u_even (
      .clk_i     (clk_i),
      .advance_i (advance_i),
      .in_data_i (sum1_q),
      .out_data_o(even7)
  );

  // ===========================================================================
  // Odd half
  // ===========================================================================
  product_t [ 3:0] prod2_q;
  value_t          s0_2_q;
  value_t          s1_2_q;
  value_t          s6_2_q;
  value_t          s7_2_q;
  value_t   [ 5:2] p3_q;
  value_t          s0_3_q;
  value_t          s1_3_q;
  value_t          s6_3_q;
  value_t          s7_3_q;
  value_t   [ 7:0] t4_q;
  product_t [ 7:0] prod5_q;
  value_t          t0_5_q;
  value_t          t3_5_q;
  value_t          t4_5_q;
  value_t          t7_5_q;
  value_t          q1_6_q;
  value_t          q2_6_q;
  value_t          q5_6_q;
  value_t          q6_6_q;
  value_t          t0_6_q;
  value_t          t3_6_q;
  value_t          t4_6_q;
  value_t          t7_6_q;
  value_t   [ 7:0] u7_q;
  product_t [15:0] prod8_q;
  value_t   [ 7:0] odd9_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      // Stage 2
      prod2_q[0]  <= mul(s1_q[2], COS_16);
      prod2_q[1]  <= mul(s1_q[3], COS_16);
      prod2_q[2]  <= mul(s1_q[4], COS_16);
      prod2_q[3]  <= mul(s1_q[5], COS_16);
      s0_2_q      <= s1_q[0];
      s1_2_q      <= s1_q[1];
      s6_2_q      <= s1_q[6];
      s7_2_q      <= s1_q[7];

      // Stage 3
      p3_q[2]     <= scale(sum_t'(prod2_q[3]) - sum_t'(prod2_q[0]));
      p3_q[3]     <= scale(sum_t'(prod2_q[2]) - sum_t'(prod2_q[1]));
      p3_q[4]     <= scale(sum_t'(prod2_q[2]) + sum_t'(prod2_q[1]));
      p3_q[5]     <= scale(sum_t'(prod2_q[3]) + sum_t'(prod2_q[0]));
      s0_3_q      <= s0_2_q;
      s1_3_q      <= s1_2_q;
      s6_3_q      <= s6_2_q;
      s7_3_q      <= s7_2_q;

      // Stage 4
      t4_q[0]     <= s0_3_q + p3_q[3];
      t4_q[1]     <= s1_3_q + p3_q[2];
      t4_q[2]     <= s1_3_q - p3_q[2];
      t4_q[3]     <= s0_3_q - p3_q[3];
      t4_q[4]     <= s7_3_q - p3_q[4];
      t4_q[5]     <= s6_3_q - p3_q[5];
      t4_q[6]     <= s6_3_q + p3_q[5];
      t4_q[7]     <= s7_3_q + p3_q[4];

      // Stage 5
      prod5_q[0]  <= mul(t4_q[6], COS_24);
      prod5_q[1]  <= mul(t4_q[1], COS_8);
      prod5_q[2]  <= mul(t4_q[2], COS_24);
      prod5_q[3]  <= mul(t4_q[5], COS_8);
      prod5_q[4]  <= mul(t4_q[2], COS_8);
      prod5_q[5]  <= mul(t4_q[5], COS_24);
      prod5_q[6]  <= mul(t4_q[1], COS_24);
      prod5_q[7]  <= mul(t4_q[6], COS_8);
      t0_5_q      <= t4_q[0];
      t3_5_q      <= t4_q[3];
      t4_5_q      <= t4_q[4];
      t7_5_q      <= t4_q[7];

      // Stage 6
      q1_6_q      <= scale(sum_t'(prod5_q[0]) - sum_t'(prod5_q[1]));
      q2_6_q      <= scale(sum_t'(prod5_q[2]) + sum_t'(prod5_q[3]));
      q5_6_q      <= scale(sum_t'(prod5_q[4]) - sum_t'(prod5_q[5]));
      q6_6_q      <= scale(sum_t'(prod5_q[6]) + sum_t'(prod5_q[7]));
      t0_6_q      <= t0_5_q;
      t3_6_q      <= t3_5_q;
      t4_6_q      <= t4_5_q;
      t7_6_q      <= t7_5_q;

      // Stage 7
      u7_q[0]     <= t0_6_q + q1_6_q;
      u7_q[1]     <= t0_6_q - q1_6_q;
      u7_q[2]     <= t3_6_q + q2_6_q;
      u7_q[3]     <= t3_6_q - q2_6_q;
      u7_q[4]     <= t4_6_q - q5_6_q;
      u7_q[5]     <= t4_6_q + q5_6_q;
      u7_q[6]     <= t7_6_q - q6_6_q;
      u7_q[7]     <= t7_6_q + q6_6_q;

      // Stage 8
      prod8_q[0]  <= mul(u7_q[0], COS_30);
      prod8_q[1]  <= mul(u7_q[7], COS_2);
      prod8_q[2]  <= mul(u7_q[1], COS_14);
      prod8_q[3]  <= mul(u7_q[6], COS_18);
      prod8_q[4]  <= mul(u7_q[2], COS_22);
      prod8_q[5]  <= mul(u7_q[5], COS_10);
      prod8_q[6]  <= mul(u7_q[3], COS_6);
      prod8_q[7]  <= mul(u7_q[4], COS_26);
      prod8_q[8]  <= mul(u7_q[4], COS_6);
      prod8_q[9]  <= mul(u7_q[3], COS_26);
      prod8_q[10] <= mul(u7_q[5], COS_22);
      prod8_q[11] <= mul(u7_q[2], COS_10);
      prod8_q[12] <= mul(u7_q[6], COS_14);
      prod8_q[13] <= mul(u7_q[1], COS_18);
      prod8_q[14] <= mul(u7_q[7], COS_30);
      prod8_q[15] <= mul(u7_q[0], COS_2);
      even8_q     <= even7;

      // Stage 9, outputs 1, 9, 5, 13, 3, 11, 7, 15
      odd9_q[0]   <= scale(sum_t'(prod8_q[0]) + sum_t'(prod8_q[1]));
      odd9_q[4]   <= scale(sum_t'(prod8_q[2]) + sum_t'(prod8_q[3]));
      odd9_q[2]   <= scale(sum_t'(prod8_q[4]) + sum_t'(prod8_q[5]));
      odd9_q[6]   <= scale(sum_t'(prod8_q[6]) + sum_t'(prod8_q[7]));
      odd9_q[1]   <= scale(sum_t'(prod8_q[8]) - sum_t'(prod8_q[9]));
      odd9_q[5]   <= scale(sum_t'(prod8_q[10]) - sum_t'(prod8_q[11]));
      odd9_q[3]   <= scale(sum_t'(prod8_q[12]) - sum_t'(prod8_q[13]));
      odd9_q[7]   <= scale(sum_t'(prod8_q[14]) - sum_t'(prod8_q[15]));
      even9_q     <= even8_q;
    end
  end

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      out_data_o[2*k]   = even9_q[k];
      out_data_o[2*k+1] = odd9_q[k];
    end
  end

endmodule : wv_tq_fdct16
