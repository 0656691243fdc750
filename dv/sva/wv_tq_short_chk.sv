// =============================================================================
// wv_tq_short_chk.sv : short transform path assertions
// =============================================================================

module wv_tq_short_chk
  import wv_pkg::*;
  import wv_tq_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input wv_tq_meta_t        in_meta_i,
    input logic               advance,
    input logic               load,
    input logic               merge_quant_small,
    input logic               merge_col_small,
    input logic               merge_rec_small,
    input logic        [ 4:0] since_large_q,
    input logic        [44:0] valid_q,
    input logic               rec_in_valid,
    input logic               sample_valid
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || clear_i);

  // Only 4x4 and 8x8 blocks reach the engine
  a_small_sizes :
  assert property (in_valid_i |-> in_meta_i.tx_size == TX_4X4 || in_meta_i.tx_size == TX_8X8);

  // A short exit never meets an 8x8 block where the paths merge
  a_quant_merge :
  assert property (merge_quant_small |-> !valid_q[13]);
  a_column_merge :
  assert property (merge_col_small |-> !valid_q[29]);
  a_recon_merge :
  assert property (merge_rec_small |-> !valid_q[41]);

  // A 4x4 block enters only after the gap behind an 8x8 block
  a_small_gap :
  assert property (load && in_meta_i.tx_size == TX_4X4 |-> since_large_q >= 5'd27);

  // The kept source and prediction are there when a block reaches them
  a_sample_ready :
  assert property (rec_in_valid && advance |-> sample_valid);

  // A block is loaded only on an advance
  a_load_advance :
  assert property (load |-> advance && in_ready_o);

endmodule : wv_tq_short_chk

bind wv_tq_short wv_tq_short_chk u_wv_tq_short_chk (.*);
