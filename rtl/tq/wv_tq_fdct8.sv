// =============================================================================
// wv_tq_fdct8.sv : 8-point forward DCT, six stages
// =============================================================================

module wv_tq_fdct8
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
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned SPLIT = 7;
  localparam int unsigned PART_W = VALUE_W + SPLIT + 1;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [PART_W-1:0] part_t;

  // A product split at bit SPLIT of its constant, summed one stage later
  typedef struct packed {
    part_t high;
    part_t low;
  } split_t;

  function automatic product_t mul(value_t value, int factor);
    return product_t'(value) * product_t'(factor);
  endfunction

  function automatic split_t mul_split(value_t value, int factor);
    split_t result;
    result.high = part_t'(value) * part_t'(factor >> SPLIT);
    result.low  = part_t'(value) * part_t'(factor & ((1 << SPLIT) - 1));
    return result;
  endfunction

  function automatic sum_t joined(split_t product);
    return (sum_t'(product.high) <<< SPLIT) + sum_t'(product.low);
  endfunction

  function automatic value_t scale(sum_t sum);
    return value_t'((sum + sum_t'(ROUND_14)) >>> SHIFT_14);
  endfunction

  // ===========================================================================
  // Stage 1, fold
  // ===========================================================================
  logic   [3:0][VALUE_W-1:0] sum1_q;
  value_t [3:0]              diff1_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int n = 0; n < 4; n++) begin
        sum1_q[n]  <= $signed(in_data_i[n]) + $signed(in_data_i[7-n]);
        diff1_q[n] <= $signed(in_data_i[n]) - $signed(in_data_i[7-n]);
      end
    end
  end

  // ===========================================================================
  // Even half, stages 2 to 4
  // ===========================================================================
  // The 4-point DCT of the sums takes its own fold first, which halves the
  // products and their fan-in against the one-rounding form of wv_tq_fwd4.
  value_t   [3:0] fold2_q;
  product_t [5:0] even_prod3_q;
  value_t   [3:0] even4_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      fold2_q[0]      <= $signed(sum1_q[0]) + $signed(sum1_q[3]);
      fold2_q[1]      <= $signed(sum1_q[1]) + $signed(sum1_q[2]);
      fold2_q[2]      <= $signed(sum1_q[1]) - $signed(sum1_q[2]);
      fold2_q[3]      <= $signed(sum1_q[0]) - $signed(sum1_q[3]);

      even_prod3_q[0] <= mul(fold2_q[0], COS_16);
      even_prod3_q[1] <= mul(fold2_q[1], COS_16);
      even_prod3_q[2] <= mul(fold2_q[3], COS_8);
      even_prod3_q[3] <= mul(fold2_q[2], COS_24);
      even_prod3_q[4] <= mul(fold2_q[3], COS_24);
      even_prod3_q[5] <= mul(fold2_q[2], COS_8);

      even4_q[0]      <= scale(sum_t'(even_prod3_q[0]) + sum_t'(even_prod3_q[1]));
      even4_q[1]      <= scale(sum_t'(even_prod3_q[2]) + sum_t'(even_prod3_q[3]));
      even4_q[2]      <= scale(sum_t'(even_prod3_q[0]) - sum_t'(even_prod3_q[1]));
      even4_q[3]      <= scale(sum_t'(even_prod3_q[4]) - sum_t'(even_prod3_q[5]));
    end
  end

  // ===========================================================================
  // Odd half
  // ===========================================================================
  product_t                    prod1_2_q;
  product_t                    prod2_2_q;
  value_t                      b0_2_q;
  value_t                      b3_2_q;
  value_t                      p3_q;
  value_t                      q3_q;
  value_t                      b0_3_q;
  value_t                      b3_3_q;
  value_t   [3:0]              u4_q;
  split_t   [7:0]              prod5_q;
  value_t   [3:0]              odd6_q;
  logic     [3:0][VALUE_W-1:0] even5_q;
  logic     [3:0][VALUE_W-1:0] even6_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      // Stage 2, products of C16
      prod1_2_q  <= mul(diff1_q[1], COS_16);
      prod2_2_q  <= mul(diff1_q[2], COS_16);
      b0_2_q     <= diff1_q[0];
      b3_2_q     <= diff1_q[3];

      // Stage 3
      p3_q       <= scale(sum_t'(prod1_2_q) - sum_t'(prod2_2_q));
      q3_q       <= scale(sum_t'(prod1_2_q) + sum_t'(prod2_2_q));
      b0_3_q     <= b0_2_q;
      b3_3_q     <= b3_2_q;

      // Stage 4
      u4_q[0]    <= b3_3_q + p3_q;
      u4_q[1]    <= b3_3_q - p3_q;
      u4_q[2]    <= b0_3_q - q3_q;
      u4_q[3]    <= b0_3_q + q3_q;

      // Stage 5, each product in two parts to keep one constant multiply short
      prod5_q[0] <= mul_split(u4_q[0], COS_28);
      prod5_q[1] <= mul_split(u4_q[3], COS_4);
      prod5_q[2] <= mul_split(u4_q[2], COS_12);
      prod5_q[3] <= mul_split(u4_q[1], COS_20);
      prod5_q[4] <= mul_split(u4_q[1], COS_12);
      prod5_q[5] <= mul_split(u4_q[2], COS_20);
      prod5_q[6] <= mul_split(u4_q[3], COS_28);
      prod5_q[7] <= mul_split(u4_q[0], COS_4);
      even5_q    <= even4_q;

      // Stage 6
      odd6_q[0]  <= scale(joined(prod5_q[0]) + joined(prod5_q[1]));
      odd6_q[1]  <= scale(joined(prod5_q[2]) - joined(prod5_q[3]));
      odd6_q[2]  <= scale(joined(prod5_q[4]) + joined(prod5_q[5]));
      odd6_q[3]  <= scale(joined(prod5_q[6]) - joined(prod5_q[7]));
      even6_q    <= even5_q;
    end
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      out_data_o[2*k]   = even6_q[k];
      out_data_o[2*k+1] = odd6_q[k];
    end
  end

endmodule : wv_tq_fdct8
