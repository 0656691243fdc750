// =============================================================================
// wv_me_sel_chk.sv : block-row buffer overrun assertions of the selections
// =============================================================================

module wv_me_sel_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       capture_i,
    input logic       group_i,
    input logic [1:0] pending_q,
    input logic [2:0] step_q
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A closed block row never lands on a buffer still waiting for its lanes
  assert property (capture_i |-> !pending_q[group_i]);

  // Row B of an offset pair is taken only after row A
  assert property (pending_q[1] && !pending_q[0] |-> step_q[2]);

endmodule : wv_me_sel_chk

bind wv_me_sel_step wv_me_sel_chk u_wv_me_sel_chk (.*);
