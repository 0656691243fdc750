// =============================================================================
// wv_mem_srcbuf_chk.sv : source bank ownership checks
// =============================================================================

module wv_mem_srcbuf_chk
  import wv_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              prod_ready_o,
    input logic                              prod_we_i,
    input logic                              prod_done_i,
    input logic [            SRC_BANK_W-1:0] prod_bank,
    input logic [SRC_BANK_W+SRC_WADDR_W-1:0] ie_mem_src_addr_i,
    input logic                              ie_mem_src_en_i,
    input logic                              mem_ie_src_valid_o,
    input logic [            SRC_BANK_W-1:0] mem_ie_src_bank_o,
    input logic                              ie_mem_src_done_i,
    input logic                              me_en_i,
    input logic [SRC_BANK_W+SRC_WADDR_W-1:0] me_mem_src_addr_i,
    input logic                              me_mem_src_en_i,
    input logic                              mem_me_src_valid_o,
    input logic [            SRC_BANK_W-1:0] mem_me_src_bank_o,
    input logic                              me_mem_src_done_i,
    input logic [SRC_BANK_W+SRC_WADDR_W-1:0] md_mem_src_addr_i,
    input logic                              md_mem_src_en_i,
    input logic                              mem_md_src_valid_o,
    input logic [            SRC_BANK_W-1:0] mem_md_src_bank_o,
    input logic                              md_mem_src_done_i
);

  logic [SRC_BANK_W-1:0] ie_bank;
  logic [SRC_BANK_W-1:0] me_bank;
  logic [SRC_BANK_W-1:0] md_bank;

  assign ie_bank = ie_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W];
  assign me_bank = me_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W];
  assign md_bank = md_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W];

  // Each port touches only the bank it owns
  write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prod_we_i || prod_done_i |-> prod_ready_o);
  ie_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ie_mem_src_en_i |-> mem_ie_src_valid_o && ie_bank == mem_ie_src_bank_o);
  me_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      me_mem_src_en_i |-> mem_me_src_valid_o && me_bank == mem_me_src_bank_o);
  md_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      md_mem_src_en_i |-> mem_md_src_valid_o && md_bank == mem_md_src_bank_o);
  no_sharing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ie_mem_src_en_i && md_mem_src_en_i && ie_bank == md_bank) &&
      !(ie_mem_src_en_i && me_mem_src_en_i && ie_bank == me_bank) &&
      !(me_mem_src_en_i && md_mem_src_en_i && me_bank == md_bank) &&
      !(prod_we_i && me_mem_src_en_i && me_bank == prod_bank) &&
      !(prod_we_i && ie_mem_src_en_i && ie_bank == prod_bank) &&
      !(prod_we_i && md_mem_src_en_i && md_bank == prod_bank));
  ie_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ie_mem_src_done_i |-> mem_ie_src_valid_o);
  me_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_mem_src_done_i |-> mem_me_src_valid_o);
  me_quiet_when_skipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !me_en_i |-> !mem_me_src_valid_o && !me_mem_src_en_i && !me_mem_src_done_i);
  md_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) md_mem_src_done_i |-> mem_md_src_valid_o);

endmodule : wv_mem_srcbuf_chk

bind wv_mem_srcbuf wv_mem_srcbuf_chk u_wv_mem_srcbuf_chk (.*);
