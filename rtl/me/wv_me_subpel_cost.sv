// =============================================================================
// wv_me_subpel_cost.sv : neighbour SADs, MV cost and step decision
// =============================================================================

module wv_me_subpel_cost
  import wv_pkg::*;
  import wv_me_pkg::*;
  import wv_me_subpel_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  clear_i,
    input  logic             [           10:0][        10:0]      rate_i,
    input  wv_me_sp_stream_t [            1:0]                    stream_i,
    // predicted rows of the block with their source row
    input  logic                                                  pred_valid_i,
    input  logic                                                  pred_parity_i,
    input  logic                                                  pred_first_i,
    input  logic                                                  pred_last_i,
    input  logic             [   SP_CANDS-1:0][SP_LANES-1:0][7:0] pred_i,
    input  logic             [   SP_LANES-1:0][         7:0]      src_i,
    // decision in progress
    output logic                                                  acc_done_o,
    output logic                                                  decide_busy_o,
    output logic                                                  decide_parity_o,
    output logic                                                  decide_end_o,
    // results of the square blocks
    input  logic             [SP_SQUARE_W-1:0]                    start_square_i,
    output wv_me_qvec_t                                           start_vec_o,
    output logic             [  ME_COST_W-1:0]                    start_cost_o,
    input  logic             [SP_SQUARE_W-1:0]                    rd_square_i,
    output wv_me_qvec_t                                           rd_vec_o,
    output logic             [  ME_COST_W-1:0]                    rd_cost_o
);

  // ===========================================================================
  // SADs of the eight neighbours
  // ===========================================================================
  // Each parity has its own sums, so a stream's decision reads them while
  // the next stream accumulates.
  logic                                              g_valid_q;
  logic                                              g_parity_q;
  logic                                              g_first_q;
  logic                                              g_last_q;
  logic [SP_CANDS-1:0][         7:0][SP_GROUP_W-1:0] group_q;
  logic [         1:0][SP_CANDS-1:0][  SP_SAD_W-1:0] sad_q;
  logic                                              acc_done_q;
  logic                                              acc_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q  <= 1'b0;
      acc_done_q <= 1'b0;
    end else if (clear_i) begin
      g_valid_q  <= 1'b0;
      acc_done_q <= 1'b0;
    end else begin
      g_valid_q  <= pred_valid_i;
      acc_done_q <= g_valid_q && g_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_valid_i) begin
      g_parity_q <= pred_parity_i;
      g_first_q  <= pred_first_i;
      g_last_q   <= pred_last_i;
      for (int cand = 0; cand < SP_CANDS; cand++) begin
        for (int group = 0; group < 8; group++) begin
          logic [SP_GROUP_W-1:0] sum;
          sum = '0;
          for (int lane = 8 * group; lane < 8 * group + 8; lane++) begin
            logic [7:0] diff;
            diff = (src_i[lane] > pred_i[cand][lane]) ? src_i[lane] - pred_i[cand][lane]
                                                      : pred_i[cand][lane] - src_i[lane];
            sum = sum + (stream_i[pred_parity_i].lane_mask[lane] ? SP_GROUP_W'(diff) : '0);
          end
          group_q[cand][group] <= sum;
        end
      end
    end

    if (g_valid_q) begin
      acc_parity_q <= g_parity_q;
      for (int cand = 0; cand < SP_CANDS; cand++) begin
        logic [SP_SAD_W-1:0] sum;
        sum = g_first_q ? '0 : sad_q[g_parity_q][cand];
        for (int group = 0; group < 8; group++) begin
          sum = sum + SP_SAD_W'(group_q[cand][group]);
        end
        sad_q[g_parity_q][cand] <= sum;
      end
    end
  end

  assign acc_done_o = acc_done_q;

  // ===========================================================================
  // Decision: MV cost, then the strictly lower cost in neighbour order
  // ===========================================================================
  function automatic logic [3:0] mv_class(input logic [SP_DIFF_W-1:0] magnitude);
    logic [3:0] bits;
    bits = '0;
    for (int bit_idx = 0; bit_idx < SP_DIFF_W; bit_idx++) begin
      if (magnitude[bit_idx]) bits = 4'(bit_idx + 1);
    end
    // No difference of the search reaches 1,024 quarter pels
    return (bits > 4'd10) ? 4'd10 : bits;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the vector and decision fields only
  wv_me_sp_stream_t                 decide_stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             decide_busy_q;
  logic                             decide_parity_q;
  logic             [          3:0] decide_q;
  logic                             decide_end;
  logic                             cost_valid_q;
  logic             [          2:0] cost_cand_q;
  wv_me_qvec_t                      cost_vec_q;
  logic             [SP_DIFF_W-1:0] abs_row_q;
  logic             [SP_DIFF_W-1:0] abs_col_q;
  logic                             total_valid_q;
  wv_me_qvec_t                      total_vec_q;
  logic             [ME_COST_W-1:0] total_q;
  wv_me_qvec_t                      best_q;
  logic             [ME_COST_W-1:0] best_cost_q;

  assign decide_stream   = stream_i[decide_parity_q];
  assign decide_end      = decide_busy_q && (decide_q == 4'(SP_CANDS + 2));
  assign decide_busy_o   = decide_busy_q;
  assign decide_parity_o = decide_parity_q;
  assign decide_end_o    = decide_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_busy_q   <= 1'b0;
      decide_parity_q <= 1'b0;
      decide_q        <= '0;
      cost_valid_q    <= 1'b0;
      total_valid_q   <= 1'b0;
    end else if (clear_i) begin
      decide_busy_q <= 1'b0;
      cost_valid_q  <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      if (acc_done_q) begin
        decide_busy_q   <= 1'b1;
        decide_parity_q <= acc_parity_q;
        decide_q        <= '0;
      end else if (decide_end) begin
        decide_busy_q <= 1'b0;
      end else if (decide_busy_q) begin
        decide_q <= decide_q + 1'b1;
      end
      cost_valid_q  <= decide_busy_q && (decide_q < 4'(SP_CANDS));
      total_valid_q <= cost_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide_busy_q && decide_q < 4'(SP_CANDS)) begin
      logic signed [SP_OFFSET_W-1:0] step;
      logic signed [      QMV_W-1:0] q_row;
      logic signed [      QMV_W-1:0] q_col;
      logic signed [  SP_DIFF_W-1:0] d_row;
      logic signed [  SP_DIFF_W-1:0] d_col;
      step = decide_stream.quarter ? 4'sd1 : 4'sd2;
      q_row = QMV_W'($signed(QMV_W'(decide_stream.vec.row)) * 4 + int'(decide_stream.center_row) +
                     int'(step) * SP_STEP_ROW[decide_q[2:0]]);
      q_col = QMV_W'($signed(QMV_W'(decide_stream.vec.col)) * 4 + int'(decide_stream.center_col) +
                     int'(step) * SP_STEP_COL[decide_q[2:0]]);
      d_row = SP_DIFF_W'(q_row) - $signed(SP_DIFF_W'(decide_stream.p0.row)) * 4;
      d_col = SP_DIFF_W'(q_col) - $signed(SP_DIFF_W'(decide_stream.p0.col)) * 4;
      cost_cand_q    <= decide_q[2:0];
      cost_vec_q.row <= q_row;
      cost_vec_q.col <= q_col;
      abs_row_q      <= (d_row < 0) ? SP_DIFF_W'(-d_row) : SP_DIFF_W'(d_row);
      abs_col_q      <= (d_col < 0) ? SP_DIFF_W'(-d_col) : SP_DIFF_W'(d_col);
    end

    if (cost_valid_q) begin
      logic [11:0] rate;
      rate = 12'(rate_i[mv_class(abs_row_q)]) + 12'(rate_i[mv_class(abs_col_q)]);
      total_vec_q <= cost_vec_q;
      total_q     <= ME_COST_W'(sad_q[decide_parity_q][cost_cand_q]) + ME_COST_W'(rate >> 2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_done_q) begin
      best_q      <= stream_i[acc_parity_q].best;
      best_cost_q <= stream_i[acc_parity_q].cost;
    end else if (total_valid_q && total_q < best_cost_q) begin
      best_q      <= total_vec_q;
      best_cost_q <= total_q;
    end
  end

  // ===========================================================================
  // Results of the square blocks
  // ===========================================================================
  wv_me_qvec_t                 result_vec_q [SP_SQUARES];
  logic        [ME_COST_W-1:0] result_cost_q[SP_SQUARES];

  always_ff @(posedge clk_i) begin
    if (decide_end) begin
      result_vec_q[decide_stream.square]  <= best_q;
      result_cost_q[decide_stream.square] <= best_cost_q;
    end
  end

  // Reads take a copy padded to the index range, so that none leaves the array
  wv_me_qvec_t                 result_vec_padded [128];
  logic        [ME_COST_W-1:0] result_cost_padded[128];

  always_comb begin
    for (int square = 0; square < 128; square++) begin
      result_vec_padded[square]  = (square < SP_SQUARES) ? result_vec_q[square] : '0;
      result_cost_padded[square] = (square < SP_SQUARES) ? result_cost_q[square] : '0;
    end
  end

  assign start_vec_o  = result_vec_padded[start_square_i];
  assign start_cost_o = result_cost_padded[start_square_i];
  assign rd_vec_o     = result_vec_padded[rd_square_i];
  assign rd_cost_o    = result_cost_padded[rd_square_i];

endmodule : wv_me_subpel_cost
