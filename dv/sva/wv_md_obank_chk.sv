// =============================================================================
// wv_md_obank_chk.sv : M to P bank ownership assertions
// =============================================================================

module wv_md_obank_chk
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  clear_i,
    input logic                  prod_done_i,
    input logic                  prod_ready_o,
    input logic                  prod_bank_q,
    input logic                  item_wr_i,
    input logic                  coef_wr_i,
    input logic                  hold_q,
    input logic                  hold_last,
    input logic [           1:0] tok_count_q,
    input logic [           1:0] lf_count_q,
    input logic                  md_tok_bank_valid_o,
    input logic                  md_tok_bank_o,
    input logic                  tok_md_bank_done_i,
    input logic [ ITEM_ADDR_W:0] tok_md_item_addr_i,
    input logic                  tok_md_item_en_i,
    input logic [COEF_WADDR_W:0] tok_md_coef_addr_i,
    input logic                  tok_md_coef_en_i,
    input logic                  md_lf_bank_valid_o,
    input logic                  md_lf_bank_o,
    input logic                  lf_md_bank_done_i,
    input logic [           6:0] lf_md_mi_addr_i,
    input logic                  lf_md_mi_en_i,
    input logic [ SRC_WADDR_W:0] lf_md_rec_addr_i,
    input logic                  lf_md_rec_en_i,
    input logic                  lfi_wr_q
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || clear_i);

  // Two banks at most are held
  assert property (tok_count_q <= 2'd2 && lf_count_q <= 2'd2);

  // The registered filter information write lands before its bank is handed over
  assert property (prod_done_i |-> !lfi_wr_q);

  // The producer writes and finishes only a free bank
  assert property (item_wr_i || coef_wr_i || hold_q || prod_done_i |-> prod_ready_o);

  // A bank is released only by a consumer that holds it
  assert property (tok_md_bank_done_i |-> md_tok_bank_valid_o);
  assert property (lf_md_bank_done_i |-> md_lf_bank_valid_o);

  // Consumers read only the bank they hold, never the one being written
  assert property (tok_md_item_en_i |-> md_tok_bank_valid_o && tok_md_item_addr_i[ITEM_ADDR_W] == md_tok_bank_o);
  assert property (tok_md_coef_en_i |-> md_tok_bank_valid_o && tok_md_coef_addr_i[COEF_WADDR_W] == md_tok_bank_o);
  assert property (lf_md_mi_en_i |-> md_lf_bank_valid_o && lf_md_mi_addr_i[6] == md_lf_bank_o);
  assert property (lf_md_rec_en_i |-> md_lf_bank_valid_o && lf_md_rec_addr_i[SRC_WADDR_W] == md_lf_bank_o);
  assert property (md_tok_bank_valid_o && md_lf_bank_valid_o && tok_count_q == 2'd1 && lf_count_q == 2'd1
                   |-> md_tok_bank_o == md_lf_bank_o);

  // A held recon beat finishes its sub-accesses
  assert property (disable iff (!rst_ni) hold_q && !hold_last && !clear_i |=> clear_i || hold_q);

endmodule : wv_md_obank_chk

bind wv_md_obank wv_md_obank_chk u_wv_md_obank_chk (.*);
