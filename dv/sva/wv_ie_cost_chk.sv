// =============================================================================
// wv_ie_cost_chk.sv : cost unit selection slot assertions
// =============================================================================

module wv_ie_cost_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic pending64_q,
    input logic luma_select,
    input logic chroma_select,
    input logic start_i,
    input logic read_busy_q,
    input logic [1:0] capture_valid_q,
    input logic sel_valid_d,
    input logic ie_prob_cost_en_o
);

  // Every rate is held before the first cost of the frame is formed
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (read_busy_q || (capture_valid_q != '0)) |-> !sel_valid_d);

  // Twenty reads follow every frame start
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   start_i |=> ie_prob_cost_en_o [* 20] ##1 !ie_prob_cost_en_o);

  // The 64x64 selection owns the cycle after the last 32x32 result
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   pending64_q |-> !luma_select && !chroma_select);

  cover property (@(posedge clk_i) disable iff (!rst_ni) pending64_q);

endmodule : wv_ie_cost_chk

bind wv_ie_cost wv_ie_cost_chk u_wv_ie_cost_chk (.*);
