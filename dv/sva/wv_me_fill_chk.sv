// =============================================================================
// wv_me_fill_chk.sv : window fill handshake and ring assertions
// =============================================================================

module wv_me_fill_chk
  import wv_pkg::*;
  import wv_me_pkg::*;
#(
    parameter int unsigned SLOTS = LAST_SLOTS
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic                   start_i,
    input logic                   fill_mem_cmd_valid_o,
    input logic                   mem_fill_cmd_ready_i,
    input wv_dma_cmd_t            fill_mem_cmd_o,
    input logic                   mem_fill_rd_valid_i,
    input logic                   fill_mem_rd_ready_o,
    input logic [            1:0] phase_i,
    input logic [STRIP_IDX_W-1:0] released_i,
    input logic [STRIP_IDX_W-1:0] issued_q,
    input logic [STRIP_IDX_W-1:0] filled_q,
    input logic                   head_valid,
    input logic                   fill_win_chroma_we_o,
    input logic [     SLOT_W-1:0] fill_win_luma_slot_o,
    input logic                   fill_win_luma_we_o,
    input logic [     SLOT_W-1:0] fill_win_chroma_slot_o,
    input logic                   fill_win_dec_we_o,
    input logic [     SLOT_W-1:0] fill_win_dec_slot_o
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Command handshake: held until taken, 1 to 4 beats
  assert property (fill_mem_cmd_valid_o && !mem_fill_cmd_ready_i && !clear_i
                   |=> fill_mem_cmd_valid_o && $stable(fill_mem_cmd_o));
  assert property (fill_mem_cmd_valid_o |-> fill_mem_cmd_o.beats inside {[1 : 4]});
  assert property (fill_mem_cmd_valid_o |-> fill_mem_cmd_o.addr[3:0] == '0);

  // Ring: a strip is fetched only into a released slot, and filled after issue
  assert property (fill_mem_cmd_valid_o |-> ({1'b0, issued_q} < {1'b0, released_i} + SLOTS));
  assert property (filled_q <= issued_q);
  assert property ($rose(fill_mem_cmd_valid_o) |-> issued_q - released_i < STRIP_IDX_W'(SLOTS));

  // Every beat belongs to a row that was issued
  assert property (mem_fill_rd_valid_i && fill_mem_rd_ready_o |-> head_valid);

  // Chroma writes keep out of mode decision's cycle
  assert property (fill_win_chroma_we_o |-> phase_i != PHASE_MD);

  // Writes stay inside the ring
  assert property (fill_win_luma_we_o |-> 32'(fill_win_luma_slot_o) < SLOTS);
  assert property (fill_win_chroma_we_o |-> 32'(fill_win_chroma_slot_o) < SLOTS);
  assert property (fill_win_dec_we_o |-> 32'(fill_win_dec_slot_o) < SLOTS);

  // A new frame starts with nothing in flight
  assert property (start_i |-> !head_valid);

endmodule : wv_me_fill_chk

bind wv_me_fill wv_me_fill_chk #(.SLOTS(SLOTS)) u_wv_me_fill_chk (.*);
