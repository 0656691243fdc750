// =============================================================================
// wv_tq_rate_chk.sv : coefficient rate queue and slot rules
// =============================================================================

module wv_tq_rate_chk (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            clear_i,
    input logic            req_take_i,
    input logic            info_push_ready,
    input logic            slice_push_ready,
    input logic            scan_ready,
    input logic            ready_push_ready,
    input logic            scan_sum_valid,
    input logic            base_push_ready,
    input logic            base_take,
    input logic            base_valid,
    input logic            rate_push,
    input logic            rate_push_ready,
    input logic [3:0]      buf_busy_q,
    input logic [3:0]      buf_release,
    input logic            coef_take_i,
    input logic [1:0]      in_buf,
    input logic            chunk_start,
    input logic            assign_valid,
    input logic            ready_valid,
    input logic [1:0][5:0] slot_lock_q,
    input logic [1:0]      slot_release,
    input logic            load_busy_q,
    input logic            load_slot_q
);

  // No queue is pushed while full
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   req_take_i |-> info_push_ready && slice_push_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) scan_ready |-> ready_push_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   scan_sum_valid |-> base_push_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) rate_push |-> rate_push_ready);

  // A block's sign and extra-bit cost is there when its first chunk sums
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) base_take |-> base_valid);

  // A beat writes only a buffer its block owns, and a buffer is released once
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   buf_release != '0 |-> (buf_release & ~buf_busy_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   chunk_start |-> assign_valid && ready_valid);

  // A slot count never wraps, and a slot being loaded has no waiting block
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                     slot_release[slot] |-> slot_lock_q[slot] != '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                     load_busy_q && (load_slot_q == 1'(slot)) |-> slot_lock_q[slot] == '0);
  end

  cover property (@(posedge clk_i) disable iff (!rst_ni) coef_take_i && (in_buf == 2'd3));

endmodule : wv_tq_rate_chk

bind wv_tq_rate wv_tq_rate_chk u_wv_tq_rate_chk (.*);
