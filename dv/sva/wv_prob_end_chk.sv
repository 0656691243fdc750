// =============================================================================
// wv_prob_end_chk.sv : frame-end pass order and write rules
// =============================================================================

module wv_prob_end_chk
  import wv_pkg::*;
  import wv_prob_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   stop_i,
    input logic                   start_i,
    input logic                   done_o,
    input logic                   prob_tok_cnt_en_o,
    input logic                   end_word_we_o,
    input logic [CTX_WADDR_W-1:0] end_word_addr_o,
    input logic                   end_upd_we_o,
    input logic [PROB_ADDR_W-1:0] end_upd_waddr_o,
    input logic                   pass_q
);

  logic                   busy_q;
  logic                   word_seen_q;
  logic [CTX_WADDR_W-1:0] word_last_q;
  logic                   upd_seen_q;
  logic [PROB_ADDR_W-1:0] upd_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      word_seen_q <= 1'b0;
      word_last_q <= '0;
      upd_seen_q  <= 1'b0;
      upd_last_q  <= '0;
    end else if (stop_i || done_o) begin
      busy_q      <= 1'b0;
      word_seen_q <= 1'b0;
      upd_seen_q  <= 1'b0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
      end
      if (end_word_we_o) begin
        word_seen_q <= 1'b1;
        word_last_q <= end_word_addr_o;
      end
      if (end_upd_we_o) begin
        upd_seen_q <= 1'b1;
        upd_last_q <= end_upd_waddr_o;
      end
    end
  end

  // Counts are read and results written only inside a frame end
  assert property (@(posedge clk_i) disable iff (!rst_ni) prob_tok_cnt_en_o |-> busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_word_we_o |-> busy_q && pass_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_upd_we_o |-> busy_q && pass_q);

  // The second pass writes every word and every update entry once, in order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_word_we_o |-> (word_seen_q ? (end_word_addr_o == word_last_q + 1'b1) :
                                                    (end_word_addr_o == '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   end_upd_we_o |-> (upd_seen_q ? (end_upd_waddr_o == upd_last_q + 1'b1) :
                                                  (end_upd_waddr_o == '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o |-> word_seen_q && (word_last_q == CTX_WADDR_W'(CTX_WORDS - 2)) &&
                              end_word_we_o && (end_word_addr_o == CTX_WADDR_W'(CTX_WORDS - 1)));

  // No request reaches the engine while it runs
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !start_i);


endmodule : wv_prob_end_chk

bind wv_prob_end wv_prob_end_chk u_wv_prob_end_chk (.*);
