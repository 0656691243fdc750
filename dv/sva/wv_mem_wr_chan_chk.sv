// =============================================================================
// wv_mem_wr_chan_chk.sv : write channel buffer and B count checks
// =============================================================================

module wv_mem_wr_chan_chk
  import wv_pkg::*;
  import wv_mem_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   beat_take_i,
    input logic                   beat_valid_o,
    input logic                   pushed_q,
    input logic [BUF_LEVEL_W-1:0] claimed_q,
    input logic [BUF_LEVEL_W-1:0] unclaimed_q,
    input logic [BUF_LEVEL_W-1:0] buffer_level,
    input logic [   WR_OUT_W-1:0] outstanding_q,
    input logic                   resp_i,
    input logic                   burst_take_i
);

  // Every beat promised to an AW is in the buffer, and so is the beat not yet counted
  claimed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (BUF_LEVEL_W + 1)'(claimed_q) + (BUF_LEVEL_W + 1)'(pushed_q) <=
      (BUF_LEVEL_W + 1)'(buffer_level));
  // The unclaimed count tracks the level less the claimed beats and the last push
  unclaimed_track :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unclaimed_q == buffer_level - claimed_q - BUF_LEVEL_W'(pushed_q));
  // A burst granted with no beats claimed ahead of it has its first beat out with its AW
  first_beat_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_take_i && (claimed_q == '0) |=> beat_valid_o);
  take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take_i |-> beat_valid_o);
  take_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take_i |-> claimed_q != '0);
  resp_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_i |-> outstanding_q != '0 || burst_take_i);
  owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= WR_OUT_W'(AXI_MAX_WR_OUT));

endmodule : wv_mem_wr_chan_chk

bind wv_mem_wr_chan wv_mem_wr_chan_chk u_wv_mem_wr_chan_chk (.*);
