// =============================================================================
// wv_tq_inv_pass.sv : decoder inverse 1-D transform of a beat
// =============================================================================

module wv_tq_inv_pass
  import wv_pkg::*;
  import wv_tq_pkg::*;
  import wv_tq_inv_pkg::*;
#(
    parameter bit COLUMN = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  wv_tq_meta_t  in_meta_i,
    input  wv_tq_lanes_t in_data_i,
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output wv_tq_meta_t  out_meta_o,
    output wv_tq_lanes_t out_data_o
);

  // Each stage of the package takes two pipeline stages here, one that
  // selects and forms its terms and one for their sum.
  localparam int unsigned PIPE_STAGES = 2 * INV_STAGES;

  logic                          advance;
  logic        [PIPE_STAGES-1:0] valid_q;
  logic        [PIPE_STAGES-1:0] adst_q;
  wv_tq_meta_t [PIPE_STAGES-1:0] meta_q;
  logic                          in_adst;
  vec_t                          state_q [INV_STAGES];

  assign advance = !valid_q[PIPE_STAGES-1] || out_ready_i;
  assign in_ready_o = advance;

  // The kind is decoded once and carried, to keep it off the stage paths
  assign in_adst = COLUMN ? vert_adst(
      in_meta_i.tx_size, in_meta_i.tx_type
  ) : horz_adst(
      in_meta_i.tx_size, in_meta_i.tx_type
  );

  // Only 16x16 and 32x32 blocks take this pass, so the 4-point and 8-point
  // cases of the package are left out here
  function automatic wv_tx_size_e long_size(wv_tx_size_e size);
    return (size == TX_32X32) ? TX_32X32 : TX_16X16;
  endfunction

  // Pipeline position of the result of each package stage
  function automatic int unsigned result_pos(int unsigned stage);
    return 2 * stage + 1;
  endfunction

  // ===========================================================================
  // Stages
  // ===========================================================================
  for (genvar stage = 0; stage < INV_STAGES; stage++) begin : g_stage
    wv_tx_size_e size;
    vec_t        state_in;
    logic        adst;

    if (stage == 0) begin : g_first
      assign size = long_size(in_meta_i.tx_size);
      assign adst = in_adst;
      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          state_in[lane] = 32'($signed(in_data_i[lane]));
        end
      end
    end else begin : g_next
      assign size     = long_size(meta_q[result_pos(stage-1)].tx_size);
      assign adst     = adst_q[result_pos(stage-1)];
      assign state_in = state_q[stage-1];
    end

    inv_part_t terms;
    inv_part_t terms_q;

    always_comb begin
      terms = inv_stage_terms(stage, size, adst, state_in);
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        terms_q        <= terms;
        state_q[stage] <= inv_stage_sum(terms_q);
      end
    end
  end

  // ===========================================================================
  // Valid and block fields
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      adst_q  <= '0;
      meta_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[PIPE_STAGES-2:0], in_valid_i};
      adst_q  <= {adst_q[PIPE_STAGES-2:0], in_adst};
      meta_q  <= {meta_q[PIPE_STAGES-2:0], in_meta_i};
    end
  end

  // Outputs wrap to 16 bits like the decoder's stored pass results
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_data_o[lane] = state_q[INV_STAGES-1][lane][ELEM_W-1:0];
    end
  end

  assign out_valid_o = valid_q[PIPE_STAGES-1];
  assign out_meta_o  = meta_q[PIPE_STAGES-1];

endmodule : wv_tq_inv_pass
