// =============================================================================
// wv_tok_walk_masked.sv : coefficient walk with its item address gated
// =============================================================================

module wv_tok_walk_masked
  import wv_pkg::*;
  import wv_tok_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            fctl_tok_pipe_start_i,
    input  wv_frame_cfg_t                   fctl_tok_enc_cfg_i,
    input  logic                            fctl_tok_stop_i,
    input  logic                            md_tok_bank_valid_i,
    input  logic          [  MP_BANK_W-1:0] md_tok_bank_i,
    output logic                            tok_md_bank_done_o,
    output logic          [ITEM_PORT_W-1:0] tok_md_item_addr_o,
    output logic                            tok_md_item_en_o,
    input  logic          [     ITEM_W-1:0] md_tok_item_data_i,
    output logic          [COEF_PORT_W-1:0] tok_md_coef_addr_o,
    output logic                            tok_md_coef_en_o,
    input  logic          [COEF_DATA_W-1:0] md_tok_coef_data_i,
    input  logic                            walk_room_i,
    output logic                            walk_elem_valid_o,
    output wv_tok_elem_t                    walk_elem_o
);

  logic [ITEM_PORT_W-1:0] item_addr;

  wv_tok_walk u_walk (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .fctl_tok_pipe_start_i(fctl_tok_pipe_start_i),
      .fctl_tok_enc_cfg_i   (fctl_tok_enc_cfg_i),
      .fctl_tok_stop_i      (fctl_tok_stop_i),
      .md_tok_bank_valid_i  (md_tok_bank_valid_i),
      .md_tok_bank_i        (md_tok_bank_i),
      .tok_md_bank_done_o   (tok_md_bank_done_o),
      .tok_md_item_addr_o   (item_addr),
      .tok_md_item_en_o     (tok_md_item_en_o),
      .md_tok_item_data_i   (md_tok_item_data_i),
      .tok_md_coef_addr_o   (tok_md_coef_addr_o),
      .tok_md_coef_en_o     (tok_md_coef_en_o),
      .md_tok_coef_data_i   (md_tok_coef_data_i),
      .walk_room_i          (walk_room_i),
      .walk_elem_valid_o    (walk_elem_valid_o),
      .walk_elem_o          (walk_elem_o)
  );

  // The item bank ignores its address while the enable is low
  assign tok_md_item_addr_o = tok_md_item_en_o ? item_addr : '0;

endmodule : wv_tok_walk_masked
