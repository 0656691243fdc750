// =============================================================================
// wv_ie_chk.sv : intra estimation port and lockstep assertions
// =============================================================================

module wv_ie_chk
  import wv_pkg::*;
  import wv_ie_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    fctl_ie_stop_i,
    input logic                                    ie_fctl_done_o,
    input logic                                    mem_ie_src_valid_i,
    input logic       [            SRC_BANK_W-1:0] mem_ie_src_bank_i,
    input logic                                    ie_mem_src_done_o,
    input logic       [SRC_BANK_W+SRC_WADDR_W-1:0] ie_mem_src_addr_o,
    input logic                                    ie_mem_src_en_o,
    input logic                                    load_data_q,
    input logic                                    write_valid_q,
    input logic       [            COPY_BANKS-1:0] copy_re,
    input logic                                    ie_md_cand_valid_o,
    input logic                                    md_ie_cand_done_i,
    input logic       [         IE_PRED_UNITS-1:0] pred_valid,
    input logic       [         IE_PRED_UNITS-1:0] pred_last,
    input logic       [         IE_PRED_UNITS-1:0] pred_req_ready,
    input logic                                    pred_pop,
    input logic                                    src_last,
    input logic       [                       3:0] fifo_level,
    input logic       [         IE_PRED_UNITS-1:0] satd_valid,
    input wv_ie_tag_t [         IE_PRED_UNITS-1:0] satd_tag,
    input logic       [                       9:0] write_count_q,
    input logic                                    table_we
);

  // ===========================================================================
  // Source bank port
  // ===========================================================================
  // Reads stay inside the bank that is offered
  assert property (@(posedge clk_i) disable iff (!rst_ni || fctl_ie_stop_i)
                   ie_mem_src_en_o |-> mem_ie_src_valid_i &&
                   ie_mem_src_addr_o[SRC_WADDR_W+:SRC_BANK_W] == mem_ie_src_bank_i &&
                   ie_mem_src_addr_o[SRC_WADDR_W-1:0] < SRC_WADDR_W'(SRC_BANK_WORDS));

  // A bank is released only while it is held
  assert property (@(posedge clk_i) disable iff (!rst_ni || fctl_ie_stop_i)
                   ie_mem_src_done_o |-> mem_ie_src_valid_i);

  // Release and done are single pulses
  assert property (@(posedge clk_i) disable iff (!rst_ni) ie_mem_src_done_o |=> !ie_mem_src_done_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ie_fctl_done_o |=> !ie_fctl_done_o);

  // Mode decision releases only a bank it was given
  assert property (@(posedge clk_i) disable iff (!rst_ni || fctl_ie_stop_i)
                   md_ie_cand_done_i |-> ie_md_cand_valid_o);

  // Stop leaves no bank handed over
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fctl_ie_stop_i |=> !ie_md_cand_valid_o && !ie_mem_src_done_o);

  // ===========================================================================
  // Source copy
  // ===========================================================================
  // Each word reaches the copy one cycle after the port sampled it. The walk
  // must not read a bank until the last word of the SB has been written.
  assert property (@(posedge clk_i) disable iff (!rst_ni || fctl_ie_stop_i)
                   |copy_re |-> !load_data_q && !write_valid_q);

  // ===========================================================================
  // Lockstep of the five predictor and SATD units
  // ===========================================================================
  assert property (@(posedge clk_i) disable iff (!rst_ni) pred_valid == '0 || pred_valid == '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pred_req_ready == '0 || pred_req_ready == '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) satd_valid == '0 || satd_valid == '1);

  // Prediction and source beats end their block together
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pred_pop |-> pred_last == {IE_PRED_UNITS{src_last}});

  for (genvar unit = 1; unit < IE_PRED_UNITS; unit++) begin : g_tag
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     satd_valid[0] |-> satd_tag[unit] == satd_tag[0]);
  end

  // ===========================================================================
  // Table writes
  // ===========================================================================
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_level <= 4'd8);
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_count_q <= 10'(CAND_ENTRIES));
  assert property (@(posedge clk_i) disable iff (!rst_ni || fctl_ie_stop_i)
                   table_we |-> write_count_q < 10'(CAND_ENTRIES));

  cover property (@(posedge clk_i) disable iff (!rst_ni) ie_fctl_done_o);

endmodule : wv_ie_chk

bind wv_ie wv_ie_chk u_wv_ie_chk (.*);
