// =============================================================================
// wv_me_csel.sv : quadrant sums and best vectors of the coarse level
// =============================================================================

module wv_me_csel
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                                     start_i,
    input  wv_me_vec_t                               p0_i,
    input  logic        [           10:0][10:0]      rate_i,
    // closed block rows
    input  logic                                     sad_sel_valid_i,
    input  logic                                     sad_sel_coarse_i,
    input  logic                                     sad_sel_group_i,
    /* verilator lint_off UNUSEDSIGNAL */  // coarse passes close block rows 0 and 1
    input  logic        [            2:0]            sad_sel_block_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wv_me_pass_t                              sad_sel_pass_i,
    input  logic        [GROUPS/2-1:0][BLOCK_SAD_W-1:0] sad_sel_sad_i,
    // best vectors in full pels: the 64x64, then quadrants 0 to 3
    output logic                                     busy_o,
    output wv_me_vec_t  [            4:0]            best_vec_o
);

  localparam int unsigned STEP_LANES = 8;
  localparam int unsigned SHAPES = 3;  // left and right quadrant, 64x64
  localparam int unsigned QUAD_W = BLOCK_SAD_W;
  localparam int unsigned FULL_W = BLOCK_SAD_W + 2;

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
  // Event buffers and the schedule of eight lanes a cycle
  // ===========================================================================
  logic        [1:0][GROUPS/2-1:0][BLOCK_SAD_W-1:0] buf_sad_q;
  logic        [1:0]                                buf_bottom_q;
  wv_me_pass_t [1:0]                                buf_pass_q;
  logic        [1:0]                                pending_q;
  logic        [2:0]                                step_q;
  logic                                             step_group;
  logic        [1:0]                                step_part;
  logic                                             go;
  logic                                             capture;

  assign capture    = sad_sel_valid_i && sad_sel_coarse_i;
  assign step_group = step_q[2];
  assign step_part  = step_q[1:0];
  assign go         = pending_q[step_group];

  always_ff @(posedge clk_i) begin
    if (capture) begin
      buf_sad_q[sad_sel_group_i]    <= sad_sel_sad_i;
      buf_bottom_q[sad_sel_group_i] <= sad_sel_block_row_i[0];
      buf_pass_q[sad_sel_group_i]   <= sad_sel_pass_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      step_q    <= '0;
    end else if (clear_i || start_i) begin
      pending_q <= '0;
      step_q    <= '0;
    end else begin
      for (int group = 0; group < 2; group++) begin
        if (capture && (sad_sel_group_i == 1'(group))) begin
          pending_q[group] <= 1'b1;
        end else if (go && (step_group == 1'(group)) && (step_part == 2'd3)) begin
          pending_q[group] <= 1'b0;
        end
      end
      if (go) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // C1: quadrant and 64x64 SADs, MV classes
  // ===========================================================================
  logic [2*COARSE_LANES-1:0][1:0][QUAD_W-1:0] top_q;
  logic                                        c1_valid_q;
  logic                                        c1_bottom_q;
  logic [STEP_LANES-1:0]                       c1_lane_valid_q;
  wv_me_vec_t [STEP_LANES-1:0]                 c1_vec_q;
  logic [STEP_LANES-1:0][SHAPES-1:0][FULL_W-1:0] c1_sad_q;
  logic [STEP_LANES-1:0][3:0]                  c1_class_row_q;
  logic [STEP_LANES-1:0][3:0]                  c1_class_col_q;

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
      c1_bottom_q <= buf_bottom_q[step_group];
      for (int lane = 0; lane < STEP_LANES; lane++) begin
        logic [4:0] lane_idx;
        logic [5:0] state_idx;
        logic [QUAD_W-1:0] left;
        logic [QUAD_W-1:0] right;
        wv_me_vec_t vec;
        lane_idx  = {step_part, 3'(lane)};
        state_idx = {step_group, lane_idx};
        left      = buf_sad_q[step_group][2*lane_idx];
        right     = buf_sad_q[step_group][2*lane_idx+1];
        vec.row   = (buf_pass_q[step_group].base.row + 8'(step_group)) <<< 2;
        vec.col   = (buf_pass_q[step_group].base.col + 8'(lane_idx)) <<< 2;
        c1_vec_q[lane]        <= vec;
        c1_lane_valid_q[lane] <= (6'(lane_idx) < buf_pass_q[step_group].lanes);
        c1_class_row_q[lane]  <= mv_class(10'(vec.row) - 10'(p0_i.row));
        c1_class_col_q[lane]  <= mv_class(10'(vec.col) - 10'(p0_i.col));
        c1_sad_q[lane][0]     <= FULL_W'(left);
        c1_sad_q[lane][1]     <= FULL_W'(right);
        c1_sad_q[lane][2]     <= FULL_W'(top_q[state_idx][0]) + FULL_W'(top_q[state_idx][1])
                               + FULL_W'(left) + FULL_W'(right);
        if (!buf_bottom_q[step_group]) begin
          top_q[state_idx] <= {right, left};
        end
      end
    end
  end

  // ===========================================================================
  // C2: costs
  // ===========================================================================
  logic                                           c2_valid_q;
  logic                                           c2_bottom_q;
  logic [STEP_LANES-1:0]                          c2_lane_valid_q;
  wv_me_vec_t [STEP_LANES-1:0]                    c2_vec_q;
  logic [STEP_LANES-1:0][SHAPES-1:0][ME_COST_W-1:0] c2_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_bottom_q     <= c1_bottom_q;
      c2_lane_valid_q <= c1_lane_valid_q;
      c2_vec_q        <= c1_vec_q;
      for (int lane = 0; lane < STEP_LANES; lane++) begin
        logic [10:0] mv_cost;
        mv_cost = 11'((12'(rate_i[c1_class_row_q[lane]]) + 12'(rate_i[c1_class_col_q[lane]])) >> 2);
        for (int shape = 0; shape < SHAPES; shape++) begin
          c2_cost_q[lane][shape] <= (ME_COST_W'(c1_sad_q[lane][shape]) << 4) + ME_COST_W'(mv_cost);
        end
      end
    end
  end

  // ===========================================================================
  // C3: first minimum of each half of the lanes
  // ===========================================================================
  logic                                  c3_valid_q;
  logic                                  c3_bottom_q;
  logic [1:0][SHAPES-1:0]                c3_found_q;
  logic [1:0][SHAPES-1:0][ME_COST_W-1:0] c3_cost_q;
  wv_me_vec_t [1:0][SHAPES-1:0]          c3_vec_q;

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
          logic found;
          logic [ME_COST_W-1:0] cost;
          wv_me_vec_t vec;
          found = 1'b0;
          cost  = '0;
          vec   = '0;
          for (int lane = 4 * half; lane < 4 * half + 4; lane++) begin
            if (c2_lane_valid_q[lane] && (!found || (c2_cost_q[lane][shape] < cost))) begin
              found = 1'b1;
              cost  = c2_cost_q[lane][shape];
              vec   = c2_vec_q[lane];
            end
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
  logic [SHAPES-1:0]                cand_found;
  logic [SHAPES-1:0][ME_COST_W-1:0] cand_cost;
  wv_me_vec_t [SHAPES-1:0]          cand_vec;
  logic [4:0]                       best_valid_q;
  logic [4:0][ME_COST_W-1:0]        best_cost_q;
  wv_me_vec_t [4:0]                 best_vec_q;

  always_comb begin
    for (int shape = 0; shape < SHAPES; shape++) begin
      logic second;
      second = c3_found_q[1][shape]
             && (!c3_found_q[0][shape] || (c3_cost_q[1][shape] < c3_cost_q[0][shape]));
      cand_found[shape] = c3_valid_q && (c3_found_q[0][shape] || c3_found_q[1][shape]);
      cand_cost[shape]  = second ? c3_cost_q[1][shape] : c3_cost_q[0][shape];
      cand_vec[shape]   = second ? c3_vec_q[1][shape] : c3_vec_q[0][shape];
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

  assign busy_o       = (pending_q != '0) || c1_valid_q || c2_valid_q || c3_valid_q;
  assign best_vec_o   = best_vec_q;

endmodule : wv_me_csel
