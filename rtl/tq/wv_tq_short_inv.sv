// =============================================================================
// wv_tq_short_inv.sv : decoder inverse 1-D pass over a small block
// =============================================================================

module wv_tq_short_inv
  import wv_pkg::*;
  import wv_tq_pkg::*;
  import wv_tq_inv_pkg::*;
#(
    parameter bit COLUMN = 1'b0
) (
    input  logic                              clk_i,
    input  logic                              advance_i,
    // Type of the block entering each pipeline stage
    input  wv_tx_type_e  [SHORT_INV_PIPE-1:0] stage_type_i,
    input  wv_tq_block_t                      in_data_i,
    // A 4x4 block leaves after three stages, an 8x8 block after twelve
    output wv_tq_block_t                      small_data_o,
    output wv_tq_block_t                      large_data_o
);

  localparam int unsigned SMALL_VECTORS = 4;

  typedef word_t block_vec_t[BLOCK_LANES];

  function automatic logic kind_adst(wv_tx_size_e size, wv_tx_type_e kind);
    return COLUMN ? vert_adst(size, kind) : horz_adst(size, kind);
  endfunction

  // ===========================================================================
  // 4x4 vectors in lanes 0 to 15
  // ===========================================================================
  for (genvar vector = 0; vector < SMALL_VECTORS; vector++) begin : g_small
    logic [3:0][ELEM_W-1:0] small_out;

    wv_tq_inv4 u_inv4 (
        .clk_i     (clk_i),
        .advance_i (advance_i),
        .in_data_i (in_data_i[vector*4+:4]),
        .out_adst_i(kind_adst(TX_4X4, stage_type_i[SHORT_SMALL_PIPE-1])),
        .out_data_o(small_out)
    );

    assign small_data_o[vector*4+:4] = small_out;
  end

  assign small_data_o[BLOCK_LANES-1:4*SMALL_VECTORS] = '0;

  // ===========================================================================
  // 8x8 vectors, each package stage in a term stage and a sum stage
  // ===========================================================================
  block_vec_t state_q[SHORT_INV_STAGES];

  for (genvar stage = 0; stage < SHORT_INV_STAGES; stage++) begin : g_stage
    block_vec_t state_in;
    logic       adst;
    vec_t       low;
    vec_t       high;
    inv_part_t  terms_low_q;
    inv_part_t  terms_high_q;
    vec_t       sum_low;
    vec_t       sum_high;

    assign adst = kind_adst(TX_8X8, stage_type_i[2*stage]);

    if (stage == 0) begin : g_first
      always_comb begin
        for (int lane = 0; lane < BLOCK_LANES; lane++) begin
          state_in[lane] = 32'($signed(in_data_i[lane]));
        end
      end
    end else begin : g_next
      assign state_in = state_q[stage-1];
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        low[lane]  = state_in[lane];
        high[lane] = state_in[LANES+lane];
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        terms_low_q  <= inv_stage_terms(stage, TX_8X8, adst, low);
        terms_high_q <= inv_stage_terms(stage, TX_8X8, adst, high);
      end
    end

    always_comb begin
      sum_low  = inv_stage_sum(terms_low_q);
      sum_high = inv_stage_sum(terms_high_q);
    end

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        for (int lane = 0; lane < LANES; lane++) begin
          state_q[stage][lane]       <= sum_low[lane];
          state_q[stage][LANES+lane] <= sum_high[lane];
        end
      end
    end
  end

  // Outputs wrap to 16 bits like the decoder's stored pass results
  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      large_data_o[lane] = state_q[SHORT_INV_STAGES-1][lane][ELEM_W-1:0];
    end
  end

endmodule : wv_tq_short_inv
