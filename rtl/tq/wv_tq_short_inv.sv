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
    // Size and type of the block entering each pipeline stage
    input  logic         [SHORT_INV_PIPE-1:0] stage_large_i,
    input  wv_tx_type_e  [SHORT_INV_PIPE-1:0] stage_type_i,
    input  wv_tq_block_t                      in_data_i,
    output wv_tq_block_t                      small_data_o,
    output wv_tq_block_t                      large_data_o
);

  typedef word_t block_vec_t[BLOCK_LANES];

  block_vec_t state_q[SHORT_INV_STAGES];

  // Pipeline stage that takes the input of package stage s. A multiply stage
  // takes two pipeline stages, its terms and then their sum.
  function automatic int unsigned first_pipe(int unsigned stage);
    return stage / 2 * 3 + stage % 2 * 2;
  endfunction

  // ===========================================================================
  // Stages
  // ===========================================================================
  // The upper half only ever holds 8x8 vectors, so it runs the 8-point
  // transforms whatever the block size.
  for (genvar stage = 0; stage < SHORT_INV_STAGES; stage++) begin : g_stage
    localparam int unsigned PIPE = first_pipe(stage);

    block_vec_t state_in;
    logic       block8;
    logic       adst;
    vec_t       low;
    vec_t       high;

    assign block8 = stage_large_i[PIPE];
    assign adst = COLUMN ? vert_adst(
        block8 ? TX_8X8 : TX_4X4, stage_type_i[PIPE]
    ) : horz_adst(
        block8 ? TX_8X8 : TX_4X4, stage_type_i[PIPE]
    );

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

    if (stage % 2 == 0) begin : g_multiply
      inv_part_t terms_low_q;
      inv_part_t terms_high_q;
      vec_t      sum_low;
      vec_t      sum_high;

      always_ff @(posedge clk_i) begin
        if (advance_i) begin
          terms_low_q  <= inv_stage_terms(stage, block8 ? TX_8X8 : TX_4X4, adst, low);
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
    end else begin : g_add
      vec_t out_low;
      vec_t out_high;

      always_comb begin
        out_low  = inv_stage(stage, block8 ? TX_8X8 : TX_4X4, adst, low);
        out_high = inv_stage(stage, TX_8X8, adst, high);
      end

      always_ff @(posedge clk_i) begin
        if (advance_i) begin
          for (int lane = 0; lane < LANES; lane++) begin
            state_q[stage][lane]       <= out_low[lane];
            state_q[stage][LANES+lane] <= out_high[lane];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // A 4x4 pass is complete after two package stages and leaves there. Both
  // outputs wrap to 16 bits like the decoder's stored pass results.
  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      small_data_o[lane] = state_q[SHORT_SMALL_STAGES-1][lane][ELEM_W-1:0];
      large_data_o[lane] = state_q[SHORT_INV_STAGES-1][lane][ELEM_W-1:0];
    end
  end

endmodule : wv_tq_short_inv
