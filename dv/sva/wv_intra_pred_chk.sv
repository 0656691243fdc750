// =============================================================================
// wv_intra_pred_chk.sv : intra predictor handshake and beat count assertions
// =============================================================================

module wv_intra_pred_chk
  import wv_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic                      req_valid_i,
    input logic                      req_ready_o,
    input wv_pred_mode_e             req_mode_i,
    input wv_tx_size_e               req_tx_size_i,
    input logic          [63:0][7:0] req_above_i,
    input logic          [ 6:0]      req_above_avail_i,
    input logic          [31:0][7:0] req_left_i,
    input logic          [ 5:0]      req_left_avail_i,
    input logic          [ 7:0]      req_above_left_i,
    input logic                      pred_valid_o,
    input logic                      pred_ready_i,
    input logic          [31:0][7:0] pred_o,
    input logic                      pred_last_o
);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  // Intra modes only
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_mode_i <= TM_PRED);

  // Caller holds a request until it is taken. A clear is sampled, not taken
  // from disable iff, because disable iff sees the value after the edge.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o && !clear_i |=> clear_i || req_valid_i && $stable(
      {req_mode_i, req_tx_size_i, req_above_i, req_above_avail_i, req_left_i, req_left_avail_i,
       req_above_left_i}
  ));

  // Output beat held while stalled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pred_valid_o && !pred_ready_i && !clear_i |=> clear_i || pred_valid_o && $stable(
      {pred_o, pred_last_o}
  ));

  // No ready into reset
  assert property (@(posedge clk_i) !rst_ni |-> !pred_valid_o);

  // ===========================================================================
  // Beats per block
  // ===========================================================================
  // Sizes of accepted requests in order, at most five in flight
  wv_tx_size_e       size_fifo_q   [8];
  logic        [3:0] size_count_q;
  logic        [2:0] size_head_q;
  logic        [2:0] size_tail_q;
  logic        [4:0] beat_count_q;
  logic              take;
  logic              give;
  logic        [4:0] expected_last;

  assign take = req_valid_i && req_ready_o;
  assign give = pred_valid_o && pred_ready_i && pred_last_o;

  always_comb begin
    unique case (size_fifo_q[size_head_q])
      TX_4X4:   expected_last = 5'd0;
      TX_8X8:   expected_last = 5'd1;
      TX_16X16: expected_last = 5'd7;
      default:  expected_last = 5'd31;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_count_q <= '0;
      size_head_q  <= '0;
      size_tail_q  <= '0;
      beat_count_q <= '0;
    end else if (clear_i) begin
      size_count_q <= '0;
      size_head_q  <= '0;
      size_tail_q  <= '0;
      beat_count_q <= '0;
    end else begin
      if (take) begin
        size_fifo_q[size_tail_q] <= req_tx_size_i;
        size_tail_q              <= size_tail_q + 1'b1;
      end
      if (give) begin
        size_head_q <= size_head_q + 1'b1;
      end
      size_count_q <= size_count_q + 4'(take) - 4'(give);
      if (pred_valid_o && pred_ready_i) begin
        beat_count_q <= pred_last_o ? '0 : beat_count_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) size_count_q <= 4'd5);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   pred_valid_o |-> size_count_q != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   pred_valid_o |-> pred_last_o == (beat_count_q == expected_last));

  // ===========================================================================
  // Coverage
  // ===========================================================================
  for (genvar mode = 0; mode < INTRA_MODES; mode++) begin : g_cover_mode
    for (genvar size = 0; size < 4; size++) begin : g_cover_size
      cover property (@(posedge clk_i) disable iff (!rst_ni)
                      take && req_mode_i == wv_pred_mode_e'(mode) &&
                      req_tx_size_i == wv_tx_size_e'(size));
    end
  end

  cover property (@(posedge clk_i) disable iff (!rst_ni) take && req_above_avail_i == '0);
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && req_left_avail_i == '0);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  take && req_tx_size_i == TX_4X4 && req_above_avail_i == 7'd8);

endmodule : wv_intra_pred_chk

bind wv_intra_pred wv_intra_pred_chk u_wv_intra_pred_chk (.*);
