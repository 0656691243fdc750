// =============================================================================
// wv_me_sp_port_chk.sv : search and sub-pel window sharing assertions
// =============================================================================

module wv_me_sp_port_chk
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               fctl_me_stop_i,
    input logic               srch_luma_en,
    input logic [        1:0] ref_q,
    input logic               sp_luma_en,
    input logic [        1:0] sp_ref,
    input logic               sp_write,
    input logic [        1:0] sp_write_ref_q,
    input logic [ME_REFS-1:0] sp_refined
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || fctl_me_stop_i);

  // The search and the sub-pel engine never read the same reference at once
  assert property (srch_luma_en && sp_luma_en |-> ref_q != sp_ref);

  // Refined entries are written only from finished jobs
  assert property (sp_write |-> sp_write_ref_q != 2'd3 && sp_refined[sp_write_ref_q]);

endmodule : wv_me_sp_port_chk

bind wv_me wv_me_sp_port_chk u_wv_me_sp_port_chk (.*);
