// =============================================================================
// wv_tq_fwd4.sv : 4-point forward DCT and ADST
// =============================================================================

module wv_tq_fwd4
  import wv_tq_fwd_pkg::*;
#(
    parameter int unsigned VALUE_W = 18,
    parameter int          ROUND   = ROUND_14,
    parameter int unsigned SHIFT   = SHIFT_14
) (
    input  logic                    clk_i,
    input  logic                    advance_i,
    input  logic [3:0][VALUE_W-1:0] in_data_i,
    input  logic                    out_adst_i,
    output logic [3:0][VALUE_W-1:0] out_data_o
);

  localparam int unsigned PROD_W = VALUE_W + 15;
  localparam int unsigned SUM_W = PROD_W + 3;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic product_t mul(logic [VALUE_W-1:0] value, int factor);
    return product_t'($signed(value)) * product_t'(factor);
  endfunction

  function automatic value_t scale(sum_t sum);
    return value_t'((sum + sum_t'(ROUND)) >>> SHIFT);
  endfunction

  // ===========================================================================
  // Products
  // ===========================================================================
  // Both kinds round once, so each output is a sum of four products. The
  // ADST takes only S3 of input 2.
  product_t [3:0] dct16_q;
  product_t [3:0] dct8_q;
  product_t [3:0] dct24_q;
  product_t [3:0] sin3_q;
  /* verilator lint_off UNUSEDSIGNAL */
  product_t [3:0] sin1_q;
  product_t [3:0] sin2_q;
  product_t [3:0] sin4_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int n = 0; n < 4; n++) begin
        dct16_q[n] <= mul(in_data_i[n], COS_16);
        dct8_q[n]  <= mul(in_data_i[n], COS_8);
        dct24_q[n] <= mul(in_data_i[n], COS_24);
        sin1_q[n]  <= mul(in_data_i[n], SIN_1);
        sin2_q[n]  <= mul(in_data_i[n], SIN_2);
        sin3_q[n]  <= mul(in_data_i[n], SIN_3);
        sin4_q[n]  <= mul(in_data_i[n], SIN_4);
      end
    end
  end

  // ===========================================================================
  // Sums, rounding and kind
  // ===========================================================================
  value_t [3:0] dct;
  value_t [3:0] adst;

  always_comb begin
    dct[0] =
        scale(sum_t'(dct16_q[0]) + sum_t'(dct16_q[1]) + sum_t'(dct16_q[2]) + sum_t'(dct16_q[3]));
    dct[2] =
        scale(sum_t'(dct16_q[0]) - sum_t'(dct16_q[1]) - sum_t'(dct16_q[2]) + sum_t'(dct16_q[3]));
    dct[1] = scale(sum_t'(dct8_q[0]) + sum_t'(dct24_q[1]) - sum_t'(dct24_q[2]) - sum_t'(dct8_q[3]));
    dct[3] = scale(sum_t'(dct24_q[0]) - sum_t'(dct8_q[1]) + sum_t'(dct8_q[2]) - sum_t'(dct24_q[3]));

    adst[0] = scale(sum_t'(sin1_q[0]) + sum_t'(sin2_q[1]) + sum_t'(sin3_q[2]) + sum_t'(sin4_q[3]));
    adst[1] = scale(sum_t'(sin3_q[0]) + sum_t'(sin3_q[1]) - sum_t'(sin3_q[3]));
    adst[2] = scale(sum_t'(sin4_q[0]) - sum_t'(sin1_q[1]) - sum_t'(sin3_q[2]) + sum_t'(sin2_q[3]));
    adst[3] = scale(sum_t'(sin2_q[0]) - sum_t'(sin4_q[1]) + sum_t'(sin3_q[2]) - sum_t'(sin1_q[3]));
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int k = 0; k < 4; k++) begin
        out_data_o[k] <= out_adst_i ? adst[k] : dct[k];
      end
    end
  end

endmodule : wv_tq_fwd4
