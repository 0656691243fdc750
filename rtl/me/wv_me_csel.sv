// =============================================================================
// wv_me_csel.sv : quadrant sums and best vectors of the coarse level
// =============================================================================

module wv_me_csel
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    input  logic                                        start_i,
    input  wv_me_vec_t                                  p0_i,
    input  logic        [        10:0][           10:0] rate_i,
    // closed block rows
    input  logic                                        sad_sel_valid_i,
    input  logic                                        sad_sel_coarse_i,
    input  logic                                        sad_sel_group_i,
    input  logic        [         2:0]                  sad_sel_block_row_i,
    input  wv_me_pass_t                                 sad_sel_pass_i,
    input  logic        [GROUPS/2-1:0][BLOCK_SAD_W-1:0] sad_sel_sad_i,
    // best vectors in full pels: the 64x64, then quadrants 0 to 3
    output logic                                        busy_o,
    output wv_me_vec_t  [         4:0]                  best_vec_o
);

  localparam int unsigned STEP_LANES = 8;
  localparam int unsigned SHAPES = 3;  // left and right quadrant, 64x64
  localparam int unsigned QUAD_W = BLOCK_SAD_W;
  localparam int unsigned FULL_W = BLOCK_SAD_W + 2;

  // No search difference reaches class 11. Classes 11 to 15 repeat the last
  // rate, so that no select leaves the table.
  logic [15:0][10:0] rate_by_class;

  assign rate_by_class = {{5{rate_i[10]}}, rate_i};

  function automatic logic [3:0] mv_class(input logic signed [9:0] diff);
    logic [8:0] mag;
    logic [3:0] bits;
    mag  = (diff < 0) ? 9'(-diff) : 9'(diff);
    bits = '0;
    for (int bit_idx = 0; bit_idx < 9; bit_idx++) begin
      if (mag[bit_idx]) bits = 4'(bit_idx + 1);
    end
    return (bits == '0) ? '0 : bits + 4'd2;
  endfunction

  // ===========================================================================
  // Block-row buffers and the schedule of eight lanes a cycle
  // ===========================================================================
  logic                                        step_group;
  logic        [         1:0]                  step_part;
  /* verilator lint_off UNUSEDSIGNAL */  // coarse passes close block rows 0 and 1
  logic        [         2:0]                  step_row;
  /* verilator lint_on UNUSEDSIGNAL */
  wv_me_pass_t                                 step_pass;
  logic        [GROUPS/2-1:0][BLOCK_SAD_W-1:0] step_sad;
  logic                                        go;
  logic                                        pending;

  wv_me_sel_step u_step (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || start_i),
      .capture_i  (sad_sel_valid_i && sad_sel_coarse_i),
      .group_i    (sad_sel_group_i),
      .block_row_i(sad_sel_block_row_i),
      .pass_i     (sad_sel_pass_i),
      .sad_i      (sad_sel_sad_i),
      .go_o       (go),
      .group_o    (step_group),
      .part_o     (step_part),
      .block_row_o(step_row),
      .pass_o     (step_pass),
      .sad_o      (step_sad),
      .pending_o  (pending)
  );

  // ===========================================================================
  // C1: quadrant and 64x64 SADs, MV classes
  // ===========================================================================
  logic       [2*COARSE_LANES-1:0][       1:0][QUAD_W-1:0] top_q;
  logic                                                    c1_valid_q;
  logic                                                    c1_bottom_q;
  logic       [    STEP_LANES-1:0]                         c1_lane_valid_q;
  wv_me_vec_t [    STEP_LANES-1:0]                         c1_vec_q;
  logic       [    STEP_LANES-1:0][SHAPES-1:0][FULL_W-1:0] c1_sad_q;
  logic       [    STEP_LANES-1:0][       3:0]             c1_class_row_q;
  logic       [    STEP_LANES-1:0][       3:0]             c1_class_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      c1_bottom_q <= step_row[0];
      for (int lane = 0; lane < STEP_LANES; lane++) begin
        logic [4:0] lane_idx;
        logic [5:0] state_idx;
        logic [QUAD_W-1:0] left;
        logic [QUAD_W-1:0] right;
        wv_me_vec_t vec;
        lane_idx  = {step_part, 3'(lane)};
        state_idx = {step_group, lane_idx};
        left      = step_sad[2*lane_idx];
        right     = step_sad[2*lane_idx+1];
        vec.row   = (step_pass.base.row + 8'(step_group)) <<< 2;
        vec.col   = (step_pass.base.col + 8'(lane_idx)) <<< 2;
        c1_vec_q[lane] <= vec;
        c1_lane_valid_q[lane] <= (6'(lane_idx) < step_pass.lanes);
        c1_class_row_q[lane] <= mv_class(10'(vec.row) - 10'(p0_i.row));
        c1_class_col_q[lane] <= mv_class(10'(vec.col) - 10'(p0_i.col));
        c1_sad_q[lane][0] <= FULL_W'(left);
        c1_sad_q[lane][1] <= FULL_W'(right);
        c1_sad_q[lane][2]     <= FULL_W'(top_q[state_idx][0]) + FULL_W'(top_q[state_idx][1])
                               + FULL_W'(left) + FULL_W'(right);
        if (!step_row[0]) begin
          top_q[state_idx] <= {right, left};
        end
      end
    end
  end

  // ===========================================================================
  // MV costs, a stage between C1 and C2
  // ===========================================================================
  logic                                                m_valid_q;
  logic                                                m_bottom_q;
  logic       [STEP_LANES-1:0]                         m_lane_valid_q;
  wv_me_vec_t [STEP_LANES-1:0]                         m_vec_q;
  logic       [STEP_LANES-1:0][SHAPES-1:0][FULL_W-1:0] m_sad_q;
  logic       [STEP_LANES-1:0][      10:0]             m_mv_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      m_bottom_q     <= c1_bottom_q;
      m_lane_valid_q <= c1_lane_valid_q;
      m_vec_q        <= c1_vec_q;
      m_sad_q        <= c1_sad_q;
      for (int lane = 0; lane < STEP_LANES; lane++) begin
        m_mv_cost_q[lane] <= 11'((12'(rate_by_class[c1_class_row_q[lane]])
                                + 12'(rate_by_class[c1_class_col_q[lane]])) >> 2);
      end
    end
  end

  // ===========================================================================
  // C2: costs
  // ===========================================================================
  logic                                                   c2_valid_q;
  logic                                                   c2_bottom_q;
  logic       [STEP_LANES-1:0]                            c2_lane_valid_q;
  wv_me_vec_t [STEP_LANES-1:0]                            c2_vec_q;
  logic       [STEP_LANES-1:0][SHAPES-1:0][ME_COST_W-1:0] c2_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= m_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_valid_q) begin
      c2_bottom_q     <= m_bottom_q;
      c2_lane_valid_q <= m_lane_valid_q;
      c2_vec_q        <= m_vec_q;
      for (int lane = 0; lane < STEP_LANES; lane++) begin
        for (int shape = 0; shape < SHAPES; shape++) begin
          c2_cost_q[lane][shape] <= (ME_COST_W'(m_sad_q[lane][shape]) << 4)
                                  + ME_COST_W'(m_mv_cost_q[lane]);
        end
      end
    end
  end

  // ===========================================================================
  // C3: first minimum of each half of the lanes
  // ===========================================================================
  logic                                        c3_valid_q;
  logic                                        c3_bottom_q;
  logic       [1:0][SHAPES-1:0]                c3_found_q;
  logic       [1:0][SHAPES-1:0][ME_COST_W-1:0] c3_cost_q;
  wv_me_vec_t [1:0][SHAPES-1:0]                c3_vec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      c3_valid_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      c3_bottom_q <= c2_bottom_q;
      for (int half = 0; half < 2; half++) begin
        for (int shape = 0; shape < SHAPES; shape++) begin
          logic                                      found;
          logic       [ME_COST_W-1:0]                cost;
          wv_me_vec_t                                vec;
          logic       [          1:0]                pair_found;
          logic       [          1:0][ME_COST_W-1:0] pair_cost;
          wv_me_vec_t [          1:0]                pair_vec;
          // Two levels of pairs, the earlier lane winning every tie
          for (int pair = 0; pair < 2; pair++) begin
            int   first;
            logic second;
            first = 4 * half + 2 * pair;
            second = c2_lane_valid_q[first+1]
                   && (!c2_lane_valid_q[first] || (c2_cost_q[first+1][shape] < c2_cost_q[first][shape]));
            pair_found[pair] = c2_lane_valid_q[first] || c2_lane_valid_q[first+1];
            pair_cost[pair] = second ? c2_cost_q[first+1][shape] : c2_cost_q[first][shape];
            pair_vec[pair] = second ? c2_vec_q[first+1] : c2_vec_q[first];
          end
          if (pair_found[1] && (!pair_found[0] || (pair_cost[1] < pair_cost[0]))) begin
            found = 1'b1;
            cost  = pair_cost[1];
            vec   = pair_vec[1];
          end else begin
            found = pair_found[0];
            cost  = pair_cost[0];
            vec   = pair_vec[0];
          end
          c3_found_q[half][shape] <= found;
          c3_cost_q[half][shape]  <= cost;
          c3_vec_q[half][shape]   <= vec;
        end
      end
    end
  end

  // ===========================================================================
  // C4: both halves, then the strictly lower cost replaces the best
  // ===========================================================================
  logic       [SHAPES-1:0]                cand_found;
  logic       [SHAPES-1:0][ME_COST_W-1:0] cand_cost;
  wv_me_vec_t [SHAPES-1:0]                cand_vec;
  logic       [       4:0]                best_valid_q;
  logic       [       4:0][ME_COST_W-1:0] best_cost_q;
  wv_me_vec_t [       4:0]                best_vec_q;

  always_comb begin
    for (int shape = 0; shape < SHAPES; shape++) begin
      logic second;
      second = c3_found_q[1][shape]
             && (!c3_found_q[0][shape] || (c3_cost_q[1][shape] < c3_cost_q[0][shape]));
      cand_found[shape] = c3_valid_q && (c3_found_q[0][shape] || c3_found_q[1][shape]);
      cand_cost[shape] = second ? c3_cost_q[1][shape] : c3_cost_q[0][shape];
      cand_vec[shape] = second ? c3_vec_q[1][shape] : c3_vec_q[0][shape];
    end
  end

  // Best 0 is the 64x64, bests 1 and 2 the top quadrants, 3 and 4 the bottom
  for (genvar best = 0; best < 5; best++) begin : g_best
    localparam int unsigned SHAPE = (best == 0) ? 2 : (best - 1) % 2;
    localparam bit BOTTOM = (best == 0) || (best >= 3);
    logic take;

    assign take = cand_found[SHAPE] && (c3_bottom_q == BOTTOM)
                && (!best_valid_q[best] || (cand_cost[SHAPE] < best_cost_q[best]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        best_valid_q[best] <= 1'b0;
        best_cost_q[best]  <= '0;
        best_vec_q[best]   <= '0;
      end else if (clear_i || start_i) begin
        best_valid_q[best] <= 1'b0;
      end else if (take) begin
        best_valid_q[best] <= 1'b1;
        best_cost_q[best]  <= cand_cost[SHAPE];
        best_vec_q[best]   <= cand_vec[SHAPE];
      end
    end
  end

  assign busy_o     = pending || c1_valid_q || m_valid_q || c2_valid_q || c3_valid_q;
  assign best_vec_o = best_vec_q;

endmodule : wv_me_csel
