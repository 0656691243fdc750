// =============================================================================
// wv_tq_fdct32_odd.sv : odd outputs of the 32-point forward DCT
// =============================================================================

module wv_tq_fdct32_odd
  import wv_tq_fwd_pkg::*;
#(
    parameter int unsigned VALUE_W = 20
) (
    input  logic                     clk_i,
    input  logic                     advance_i,
    // Differences d0 to d15 of the folded input
    input  logic [15:0][VALUE_W-1:0] in_data_i,
    // Output k is y(2k + 1), eleven stages after the input
    output logic [15:0][VALUE_W-1:0] out_data_o
);

  localparam int unsigned PROD_W = VALUE_W + 15;
  localparam int unsigned SUM_W = PROD_W + 1;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic product_t mul(logic [VALUE_W-1:0] value, int factor);
    return product_t'($signed(value)) * product_t'(factor);
  endfunction

  function automatic value_t scale(sum_t sum);
    return value_t'((sum + sum_t'(ROUND_14)) >>> SHIFT_14);
  endfunction

  // Output pairs of the last step: y(hi) from m(a) and m(15 - a)
  function automatic int unsigned last_out(int unsigned a);
    case (a)
      0:       return 1;
      1:       return 17;
      2:       return 9;
      3:       return 25;
      4:       return 5;
      5:       return 21;
      6:       return 13;
      default: return 29;
    endcase
  endfunction

  // ===========================================================================
  // Stages 1 and 2, rotation by pi / 4
  // ===========================================================================
  product_t [11:4] prod1_q;
  value_t   [15:0] d1_q;
  value_t   [15:0] e2_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int i = 4; i < 12; i++) begin
        prod1_q[i] <= mul(in_data_i[i], COS_16);
      end
      for (int i = 0; i < 16; i++) begin
        d1_q[i] <= $signed(in_data_i[i]);
      end

      e2_q <= d1_q;
      for (int i = 0; i < 4; i++) begin
        e2_q[4+i] <= scale(sum_t'(prod1_q[11-i]) - sum_t'(prod1_q[4+i]));
        e2_q[8+i] <= scale(sum_t'(prod1_q[8+i]) + sum_t'(prod1_q[7-i]));
      end
    end
  end

  // ===========================================================================
  // Stage 3, first add step
  // ===========================================================================
  value_t [15:0] f3_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int i = 0; i < 4; i++) begin
        f3_q[i]    <= e2_q[i] + e2_q[7-i];
        f3_q[4+i]  <= e2_q[3-i] - e2_q[4+i];
        f3_q[8+i]  <= e2_q[15-i] - e2_q[8+i];
        f3_q[12+i] <= e2_q[12+i] + e2_q[11-i];
      end
    end
  end

  // ===========================================================================
  // Stages 4 and 5, rotations by C8 and C24
  // ===========================================================================
  product_t [15:0] prod4_q;
  value_t   [15:0] f4_q;
  value_t   [15:0] g5_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      prod4_q[0]  <= mul(f3_q[13], COS_24);
      prod4_q[1]  <= mul(f3_q[2], COS_8);
      prod4_q[2]  <= mul(f3_q[12], COS_24);
      prod4_q[3]  <= mul(f3_q[3], COS_8);
      prod4_q[4]  <= mul(f3_q[4], COS_24);
      prod4_q[5]  <= mul(f3_q[11], COS_8);
      prod4_q[6]  <= mul(f3_q[5], COS_24);
      prod4_q[7]  <= mul(f3_q[10], COS_8);
      prod4_q[8]  <= mul(f3_q[10], COS_24);
      prod4_q[9]  <= mul(f3_q[5], COS_8);
      prod4_q[10] <= mul(f3_q[11], COS_24);
      prod4_q[11] <= mul(f3_q[4], COS_8);
      prod4_q[12] <= mul(f3_q[12], COS_8);
      prod4_q[13] <= mul(f3_q[3], COS_24);
      prod4_q[14] <= mul(f3_q[13], COS_8);
      prod4_q[15] <= mul(f3_q[2], COS_24);
      f4_q        <= f3_q;

      g5_q        <= f4_q;
      g5_q[2]     <= scale(sum_t'(prod4_q[0]) - sum_t'(prod4_q[1]));
      g5_q[3]     <= scale(sum_t'(prod4_q[2]) - sum_t'(prod4_q[3]));
      g5_q[4]     <= scale(-sum_t'(prod4_q[4]) - sum_t'(prod4_q[5]));
      g5_q[5]     <= scale(-sum_t'(prod4_q[6]) - sum_t'(prod4_q[7]));
      g5_q[10]    <= scale(sum_t'(prod4_q[8]) - sum_t'(prod4_q[9]));
      g5_q[11]    <= scale(sum_t'(prod4_q[10]) - sum_t'(prod4_q[11]));
      g5_q[12]    <= scale(sum_t'(prod4_q[12]) + sum_t'(prod4_q[13]));
      g5_q[13]    <= scale(sum_t'(prod4_q[14]) + sum_t'(prod4_q[15]));
    end
  end

  // ===========================================================================
  // Stage 6, second add step
  // ===========================================================================
  value_t [15:0] h6_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int q = 0; q < 16; q += 8) begin
        h6_q[q]   <= g5_q[q] + g5_q[q+3];
        h6_q[q+1] <= g5_q[q+1] + g5_q[q+2];
        h6_q[q+2] <= g5_q[q+1] - g5_q[q+2];
        h6_q[q+3] <= g5_q[q] - g5_q[q+3];
        h6_q[q+4] <= g5_q[q+7] - g5_q[q+4];
        h6_q[q+5] <= g5_q[q+6] - g5_q[q+5];
        h6_q[q+6] <= g5_q[q+6] + g5_q[q+5];
        h6_q[q+7] <= g5_q[q+7] + g5_q[q+4];
      end
    end
  end

  // ===========================================================================
  // Stages 7 and 8, rotations by C4, C28, C12 and C20
  // ===========================================================================
  product_t [15:0] prod7_q;
  value_t   [15:0] h7_q;
  value_t   [15:0] k8_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      prod7_q[0]  <= mul(h6_q[14], COS_28);
      prod7_q[1]  <= mul(h6_q[1], COS_4);
      prod7_q[2]  <= mul(h6_q[2], COS_28);
      prod7_q[3]  <= mul(h6_q[13], COS_4);
      prod7_q[4]  <= mul(h6_q[10], COS_12);
      prod7_q[5]  <= mul(h6_q[5], COS_20);
      prod7_q[6]  <= mul(h6_q[6], COS_12);
      prod7_q[7]  <= mul(h6_q[9], COS_20);
      prod7_q[8]  <= mul(h6_q[9], COS_12);
      prod7_q[9]  <= mul(h6_q[6], COS_20);
      prod7_q[10] <= mul(h6_q[10], COS_20);
      prod7_q[11] <= mul(h6_q[5], COS_12);
      prod7_q[12] <= mul(h6_q[13], COS_28);
      prod7_q[13] <= mul(h6_q[2], COS_4);
      prod7_q[14] <= mul(h6_q[14], COS_4);
      prod7_q[15] <= mul(h6_q[1], COS_28);
      h7_q        <= h6_q;

      k8_q        <= h7_q;
      k8_q[1]     <= scale(sum_t'(prod7_q[0]) - sum_t'(prod7_q[1]));
      k8_q[2]     <= scale(-sum_t'(prod7_q[2]) - sum_t'(prod7_q[3]));
      k8_q[5]     <= scale(sum_t'(prod7_q[4]) - sum_t'(prod7_q[5]));
      k8_q[6]     <= scale(-sum_t'(prod7_q[6]) - sum_t'(prod7_q[7]));
      k8_q[9]     <= scale(sum_t'(prod7_q[8]) - sum_t'(prod7_q[9]));
      k8_q[10]    <= scale(sum_t'(prod7_q[10]) + sum_t'(prod7_q[11]));
      k8_q[13]    <= scale(sum_t'(prod7_q[12]) - sum_t'(prod7_q[13]));
      k8_q[14]    <= scale(sum_t'(prod7_q[14]) + sum_t'(prod7_q[15]));
    end
  end

  // ===========================================================================
  // Stage 9, third add step
  // ===========================================================================
  value_t [15:0] m9_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int q = 0; q < 16; q += 4) begin
        m9_q[q]   <= k8_q[q] + k8_q[q+1];
        m9_q[q+1] <= k8_q[q] - k8_q[q+1];
        m9_q[q+2] <= k8_q[q+3] - k8_q[q+2];
        m9_q[q+3] <= k8_q[q+3] + k8_q[q+2];
      end
    end
  end

  // ===========================================================================
  // Stages 10 and 11, output rotations
  // ===========================================================================
  // Output y(hi) takes m(a) * C(32 - hi) + m(15 - a) * C(hi), and its partner
  // y(32 - hi) takes m(15 - a) * C(32 - hi) - m(a) * C(hi).
  product_t [15:0] prod_cos10_q;
  product_t [15:0] prod_sin10_q;
  value_t   [15:0] y11_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int a = 0; a < 8; a++) begin
        prod_cos10_q[a]    <= mul(m9_q[a], cos_of(32 - last_out(a)));
        prod_sin10_q[a]    <= mul(m9_q[15-a], cos_of(last_out(a)));
        prod_cos10_q[15-a] <= mul(m9_q[15-a], cos_of(32 - last_out(a)));
        prod_sin10_q[15-a] <= mul(m9_q[a], cos_of(last_out(a)));
      end

      for (int a = 0; a < 8; a++) begin
        y11_q[last_out(a)/2] <= scale(sum_t'(prod_cos10_q[a]) + sum_t'(prod_sin10_q[a]));
        y11_q[(32-last_out(a))/2] <= scale(sum_t'(prod_cos10_q[15-a]) - sum_t'(prod_sin10_q[15-a]));
      end
    end
  end

  assign out_data_o = y11_q;

endmodule : wv_tq_fdct32_odd
