// =============================================================================
// wv_md_mi_chk.sv : mode-info store assertions
// =============================================================================

module wv_md_mi_chk
  import wv_pkg::*;
  import wv_md_pkg::*;
  import wv_md_mi_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         sb_start_i,
    input logic         sb_end_i,
    input logic         ready_o,
    input wv_md_copy_t  copy_i,
    input logic         write_i,
    input wv_md_shape_t write_shape_i,
    input logic         start_pend_q,
    input logic [3:0]   span_cols,
    input logic [3:0]   span_rows
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Nothing changes the SB area while the line buffer is busy
  assert property (write_i |-> ready_o && !sb_start_i);
  assert property (copy_i.best_save || copy_i.best_load |-> ready_o && !sb_start_i);
  assert property (sb_end_i |-> ready_o && !sb_start_i);

  // One start at a time
  assert property (sb_start_i |-> !start_pend_q);

  // A load and a write never meet, and a save sees the write of the cycle before
  assert property (copy_i.best_load |-> !write_i);
  assert property (!(copy_i.best_save && copy_i.best_load));

  // A block lies inside the SB
  assert property (write_i |-> 5'(write_shape_i.row) + 5'(span_rows) <= 5'd8
                               && 5'(write_shape_i.col) + 5'(span_cols) <= 5'd8);

  // A start is served within the end writes and its own reads
  assert property (sb_start_i |-> ##[1:8] ready_o);

endmodule : wv_md_mi_chk

bind wv_md_mi wv_md_mi_chk u_wv_md_mi_chk (.*);
