// =============================================================================
// wv_me_subpel_chk.sv : sub-pel engine port and stream assertions
// =============================================================================

module wv_me_subpel_chk
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              clear_i,
    input logic [           1:0]             phase_i,
    input logic                              sp_win_luma_en_o,
    input logic [           2:0][SLOT_W-1:0] sp_win_luma_slot_o,
    input logic [SLOT_ROW_W-1:0]             sp_win_luma_row_o,
    input logic [           1:0]             sp_ref_o,
    input logic                              snap_i,
    input logic [           1:0]             snap_ref_i,
    input logic [   ME_REFS-1:0]             pending_q,
    input logic [   ME_REFS-1:0]             refined_q,
    input logic                              acc_done,
    input logic                              decide_busy_q,
    input logic                              decide_end,
    input logic                              decide_parity_q,
    input logic                              parity_q,
    input logic                              stream_setup
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || clear_i);

  // Window reads keep out of mode decision's cycle, inside the slot's rows
  assert property (sp_win_luma_en_o |-> phase_i != PHASE_MD);
  assert property (sp_win_luma_en_o |-> sp_ref_o != 2'd3);
  assert property (sp_win_luma_en_o |-> 32'(sp_win_luma_row_o)
                   < ((sp_ref_o == 2'd0) ? LAST_ROWS : ALT_ROWS));
  for (genvar pos = 0; pos < 3; pos++) begin : g_slot
    assert property (sp_win_luma_en_o |-> 32'(sp_win_luma_slot_o[pos])
                     < ((sp_ref_o == 2'd0) ? LAST_SLOTS : ALT_SLOTS));
  end

  // A reference is handed over once an SB, and only when it is neither
  // waiting nor holding refined results of the SB
  assert property (snap_i |-> snap_ref_i != 2'd3 && !pending_q[snap_ref_i]);

  // One decision at a time, and a stream's setup never overwrites the
  // stream that is being decided
  assert property (acc_done |-> !decide_busy_q || decide_end);
  assert property (stream_setup && decide_busy_q |-> decide_parity_q != parity_q);

  // Refined results stay until the next SB's hand-over
  assert property (refined_q[0] && !(snap_i && snap_ref_i == 2'd0) |=> refined_q[0]);

endmodule : wv_me_subpel_chk

bind wv_me_subpel wv_me_subpel_chk u_wv_me_subpel_chk (.*);
