// =============================================================================
// wv_me_srch_chk.sv : search port schedule and selection overrun assertions
// =============================================================================

module wv_me_srch_chk
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [           1:0] phase_i,
    input logic                  last_q,
    input logic                  srch_win_luma_en_o,
    input logic                  srch_win_dec_en_o,
    input logic [SLOT_ROW_W-1:0] srch_win_luma_row_o,
    input logic [SLOT_ROW_W-3:0] srch_win_dec_row_o
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Luma reads keep out of mode decision's cycle of the schedule
  assert property (srch_win_luma_en_o |-> phase_i != PHASE_MD);

  // One kind of read a cycle, inside the slot's rows
  assert property (!(srch_win_luma_en_o && srch_win_dec_en_o));
  assert property (srch_win_luma_en_o |-> 32'(srch_win_luma_row_o) < (last_q ? LAST_ROWS : ALT_ROWS));
  assert property (srch_win_dec_en_o |-> 32'(srch_win_dec_row_o) < (last_q ? LAST_ROWS : ALT_ROWS) / 4);

endmodule : wv_me_srch_chk

bind wv_me_srch wv_me_srch_chk u_wv_me_srch_chk (.*);
