// =============================================================================
// wv_md_rd_chk.sv : mode cost fetch and choice assertions
// =============================================================================

module wv_md_rd_chk
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       fetch_i,
    input logic       fetch_busy_o,
    input logic       decide_i,
    input logic       done_o,
    input logic       cost_en_o,
    input logic [4:0] valid_q,
    input logic [1:0] best_o
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || clear_i);

  // A fetch starts only when the previous one and every choice have ended
  assert property (fetch_i |-> !fetch_busy_o && (valid_q == '0));

  // A choice reads only fetched costs, one choice at a time
  assert property (decide_i |-> !fetch_busy_o && (valid_q == '0));

  // Reads belong to a fetch, and every choice ends with one winner
  assert property (cost_en_o |-> fetch_busy_o);
  assert property (decide_i |-> ##5 done_o);
  assert property (done_o |-> best_o != 2'd3);

endmodule : wv_md_rd_chk

bind wv_md_rd wv_md_rd_chk u_wv_md_rd_chk (.*);
