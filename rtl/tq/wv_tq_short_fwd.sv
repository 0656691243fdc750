// =============================================================================
// wv_tq_short_fwd.sv : forward 1-D pass over a whole small block
// =============================================================================

module wv_tq_short_fwd
  import wv_pkg::*;
  import wv_tq_pkg::*;
#(
    parameter bit COLUMN = 1'b0
) (
    input  logic         clk_i,
    input  logic         advance_i,
    // The 4x4 and 8x8 vectors enter separately, because the two blocks in
    // flight at a stage need not be the same
    input  wv_tq_block_t in_small_i,
    input  wv_tq_block_t in_large_i,
    // Kinds of the blocks at the 4x4 and 8x8 outputs
    input  logic         small_adst_i,
    input  logic         large_adst_i,
    // A 4x4 block leaves after two stages, an 8x8 block after six (row) or
    // seven (column, with its halving stage)
    output wv_tq_block_t small_data_o,
    output wv_tq_block_t large_data_o
);

  localparam int unsigned VALUE_W = 18;
  localparam int unsigned SMALL_VECTORS = 4;
  localparam int unsigned LARGE_VECTORS = 8;

  // The 4x4 column rounding ((v + 8192) >> 14 + 1) >> 2 is one rounding
  localparam int SMALL_ROUND = COLUMN ? 24576 : 8192;
  localparam int unsigned SMALL_SHIFT = COLUMN ? 16 : 14;
  localparam int unsigned SMALL_GAIN = COLUMN ? 0 : 4;
  localparam int unsigned LARGE_GAIN = COLUMN ? 0 : 2;

  typedef logic signed [VALUE_W-1:0] value_t;

  // ===========================================================================
  // 4x4 vectors in lanes 0 to 15
  // ===========================================================================
  for (genvar vector = 0; vector < SMALL_VECTORS; vector++) begin : g_small
    logic [3:0][VALUE_W-1:0] small_in;
    logic [3:0][VALUE_W-1:0] small_out;

    always_comb begin
      for (int n = 0; n < 4; n++) begin
        small_in[n] = VALUE_W'($signed(in_small_i[vector*4+n])) <<< SMALL_GAIN;
      end
    end

    wv_tq_fwd4 #(
        .VALUE_W(VALUE_W),
        .ROUND  (SMALL_ROUND),
        .SHIFT  (SMALL_SHIFT)
    ) u_fwd4 (
        .clk_i     (clk_i),
        .advance_i (advance_i),
        .in_data_i (small_in),
        .out_adst_i(small_adst_i),
        .out_data_o(small_out)
    );

    for (genvar k = 0; k < 4; k++) begin : g_out
      assign small_data_o[vector*4+k] = ELEM_W'(small_out[k]);
    end
  end

  assign small_data_o[BLOCK_LANES-1:16] = '0;

  // ===========================================================================
  // 8x8 vectors
  // ===========================================================================
  for (genvar vector = 0; vector < LARGE_VECTORS; vector++) begin : g_large
    logic [7:0][VALUE_W-1:0] large_in;
    logic [7:0][VALUE_W-1:0] dct_out;
    logic [7:0][VALUE_W-1:0] adst_out;

    always_comb begin
      for (int n = 0; n < 8; n++) begin
        large_in[n] = VALUE_W'($signed(in_large_i[vector*8+n])) <<< LARGE_GAIN;
      end
    end

    wv_tq_fdct8 #(
        .VALUE_W(VALUE_W)
    ) u_dct (
        .clk_i     (clk_i),
        .advance_i (advance_i),
        .in_data_i (large_in),
        .out_data_o(dct_out)
    );

    wv_tq_fadst8 #(
        .VALUE_W(VALUE_W)
    ) u_adst (
        .clk_i     (clk_i),
        .advance_i (advance_i),
        .in_data_i (large_in),
        .out_data_o(adst_out)
    );

    if (COLUMN) begin : g_half
      // Stage 7, halving toward zero
      logic [7:0][ELEM_W-1:0] half_q;

      always_ff @(posedge clk_i) begin
        if (advance_i) begin
          for (int k = 0; k < 8; k++) begin
            value_t value;
            value = large_adst_i ? $signed(adst_out[k]) : $signed(dct_out[k]);
            half_q[k] <= ELEM_W'((value + value_t'(value < 0)) >>> 1);
          end
        end
      end

      for (genvar k = 0; k < 8; k++) begin : g_out
        assign large_data_o[vector*8+k] = half_q[k];
      end
    end else begin : g_select
      for (genvar k = 0; k < 8; k++) begin : g_out
        assign large_data_o[vector*8+k] = ELEM_W'(large_adst_i ? adst_out[k] : dct_out[k]);
      end
    end
  end

endmodule : wv_tq_short_fwd
