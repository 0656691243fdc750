// =============================================================================
// wv_bsw_chdr_masked.sv : header unit with its update address gated
// =============================================================================

module wv_bsw_chdr_masked
  import wv_pkg::*;
  import wv_bsw_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           start_i,
    input  logic                           inter_i,
    output logic                           bsw_prob_upd_en_o,
    output logic         [PROB_ADDR_W-1:0] bsw_prob_upd_addr_o,
    input  logic         [            8:0] prob_bsw_upd_data_i,
    input  logic         [            3:0] prob_bsw_upd_tx_i,
    output logic                           cmd_valid_o,
    input  logic                           cmd_ready_i,
    output wv_bool_cmd_t                   cmd_o
);

  logic [PROB_ADDR_W-1:0] upd_addr;

  wv_bsw_chdr u_chdr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .start_i            (start_i),
      .inter_i            (inter_i),
      .bsw_prob_upd_en_o  (bsw_prob_upd_en_o),
      .bsw_prob_upd_addr_o(upd_addr),
      .prob_bsw_upd_data_i(prob_bsw_upd_data_i),
      .prob_bsw_upd_tx_i  (prob_bsw_upd_tx_i),
      .cmd_valid_o        (cmd_valid_o),
      .cmd_ready_i        (cmd_ready_i),
      .cmd_o              (cmd_o)
  );

  // The update store ignores its address while the enable is low
  assign bsw_prob_upd_addr_o = bsw_prob_upd_en_o ? upd_addr : '0;

endmodule : wv_bsw_chdr_masked
