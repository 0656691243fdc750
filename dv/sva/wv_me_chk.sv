// =============================================================================
// wv_me_chk.sv : motion estimation handshakes and SB sequence assertions
// =============================================================================

module wv_me_chk
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      fctl_me_stop_i,
    input logic                      me_fctl_done_o,
    input logic                      mvf_mem_rd_cmd_valid_o,
    input logic                      mem_mvf_rd_cmd_ready_i,
    input wv_dma_cmd_t               mvf_mem_rd_cmd_o,
    input logic                      mem_mvf_rd_valid_i,
    input logic      [PMV_BEAT_W:0]  mvf_beats_q,
    input logic                      md_me_pmv_en_i,
    input logic     [PMV_ADDR_W-1:0] md_me_pmv_addr_i,
    input logic                      me_md_cand_bank_o,
    input logic                      bank_done,
    input logic                      mem_me_src_valid_i,
    input logic                      me_mem_src_done_o,
    input logic                      me_mem_src_en_o,
    input logic                      me_md_cand_valid_o,
    input logic                      md_me_cand_done_i,
    input logic                      table_write,
    input logic                      bank_free,
    input logic                      copy_start,
    input logic        [ME_REFS-1:0] ready,
    input logic                      best_valid,
    input logic                      srch_start,
    input logic                      srch_done
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // MV field command held until taken, one mi row of four beats, and beats
  // only when awaited
  assert property (mvf_mem_rd_cmd_valid_o && !mem_mvf_rd_cmd_ready_i && !fctl_me_stop_i
                   |=> mvf_mem_rd_cmd_valid_o && $stable(
      mvf_mem_rd_cmd_o
  ));
  assert property (mvf_mem_rd_cmd_valid_o |-> mvf_mem_rd_cmd_o.beats == DMA_BEATS_W'(PMV_ROW_BEATS));
  assert property (mem_mvf_rd_valid_i |-> mvf_beats_q != '0);

  // The MV field store is read only in the bank mode decision holds, and a
  // bank is handed over only with its MV field complete
  assert property (md_me_pmv_en_i |-> me_md_cand_valid_o && md_me_pmv_addr_i[6] == me_md_cand_bank_o);
  assert property (bank_done |-> mvf_beats_q == '0);

  // Source bank: read and released only while held
  assert property (me_mem_src_en_o |-> mem_me_src_valid_i);
  assert property (me_mem_src_done_o |-> mem_me_src_valid_i);
  assert property (me_mem_src_done_o |=> !me_mem_src_done_o);

  // An SB starts only with its window strips filled
  assert property (copy_start |-> ready == '1);

  // Candidate table: written only into a free bank, and every written
  // entry comes from a search that visited it
  assert property (table_write |-> bank_free);
  assert property (table_write |-> best_valid);
  assert property (md_me_cand_done_i |-> me_md_cand_valid_o);

  // The search leaves its held results when started again, and the frame's
  // done is a pulse
  assert property (srch_start |=> !srch_done);
  assert property (me_fctl_done_o |=> !me_fctl_done_o);

endmodule : wv_me_chk

bind wv_me wv_me_chk u_wv_me_chk (.*);
