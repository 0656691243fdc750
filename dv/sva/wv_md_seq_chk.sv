// =============================================================================
// wv_md_seq_chk.sv : SB sequence assertions
// =============================================================================

module wv_md_seq_chk
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic stop_i,
    input logic done_o,
    input logic src_valid_i,
    input logic src_done_o,
    input logic cand_valid_i,
    input logic prod_ready_i,
    input logic sb_start_o,
    input logic walk_done_i,
    input logic lb_pix_we_o,
    input logic lb_ctx_we_o
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || stop_i);

  // Frame done is a pulse on the last SB
  assert property (done_o |-> src_done_o);
  assert property (done_o |=> !done_o);

  // Input banks are walked and released only while held
  assert property (sb_start_o |-> src_valid_i && cand_valid_i);
  assert property (src_done_o |-> src_valid_i && cand_valid_i);

  // Line buffers are written only after the walk of the SB
  assert property (sb_start_o |-> !lb_pix_we_o && !lb_ctx_we_o);
  assert property (walk_done_i |-> !lb_pix_we_o);

endmodule : wv_md_seq_chk

bind wv_md_seq wv_md_seq_chk u_wv_md_seq_chk (.*);
