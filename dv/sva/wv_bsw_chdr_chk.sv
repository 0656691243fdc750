// =============================================================================
// wv_bsw_chdr_chk.sv : compressed header fetch credits and bins
// =============================================================================

module wv_bsw_chdr_chk
  import wv_bsw_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         clear_i,
    input logic         data_valid_q,
    input logic         queue_push_ready,
    input logic         cmd_valid_o,
    input logic         cmd_ready_i,
    input wv_bool_cmd_t cmd_o
);

  // The credits keep room in the queue for every read in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   data_valid_q |-> queue_push_ready);

  // A bin offered to the coder stays until it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_o
  ));

endmodule : wv_bsw_chdr_chk

bind wv_bsw_chdr wv_bsw_chdr_chk u_wv_bsw_chdr_chk (.*);
