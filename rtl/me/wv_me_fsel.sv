// =============================================================================
// wv_me_fsel.sv : block shape sums and best vectors of the refinement
// =============================================================================

module wv_me_fsel
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          clear_i,
    input  logic                                          start_i,
    input  wv_me_vec_t                                    p0_i,
    input  logic        [          10:0][           10:0] rate_i,
    // closed block rows
    input  logic                                          sad_sel_valid_i,
    input  logic                                          sad_sel_coarse_i,
    input  logic                                          sad_sel_group_i,
    input  logic        [           2:0]                  sad_sel_block_row_i,
    input  wv_me_pass_t                                   sad_sel_pass_i,
    input  logic        [  GROUPS/2-1:0][BLOCK_SAD_W-1:0] sad_sel_sad_i,
    // results
    output logic                                          busy_o,
    input  logic        [  ME_IDX_W-1:0]                  rd_idx_i,
    output logic                                          rd_valid_o,
    output logic        [ ME_COST_W-1:0]                  rd_cost_o,
    output wv_me_vec_t                                    rd_vec_o,
    // results of the square blocks, read together by the sub-pel engine
    output logic        [ME_SQUARES-1:0][  ME_COST_W-1:0] square_cost_o,
    output wv_me_vec_t  [ME_SQUARES-1:0]                  square_vec_o
);

  localparam int unsigned SLOTS = 36;
  localparam int unsigned LANES = 2 * FINE_LANES;
  localparam int unsigned SAD_W = ME_COST_W;

  // Slots of the shapes a block row can close
  localparam int unsigned S_8X8 = 0;
  localparam int unsigned S_16X8 = 8;
  localparam int unsigned S_8X16 = 12;
  localparam int unsigned S_16X16 = 20;
  localparam int unsigned S_32X16 = 24;
  localparam int unsigned S_16X32 = 26;
  localparam int unsigned S_32X32 = 30;
  localparam int unsigned S_64X32 = 32;
  localparam int unsigned S_32X64 = 33;
  localparam int unsigned S_64X64 = 35;

  typedef struct packed {
    logic [7:0][BLOCK_SAD_W-1:0] prev_s;
    logic [3:0][BLOCK_SAD_W:0]   prev_p;
    logic [1:0][BLOCK_SAD_W+1:0] prev_q;
    logic [3:0][BLOCK_SAD_W+3:0] acc4_p;
    logic [1:0][BLOCK_SAD_W+4:0] acc4_q;
    logic [BLOCK_SAD_W+5:0]      acc4_f;
    logic [1:0][BLOCK_SAD_W+5:0] acc8_q;
    logic [SAD_W-1:0]            acc8_f;
  } lane_state_t;

  // No search difference reaches class 11. Classes 11 to 15 repeat the last
  // rate, so that no select leaves the table.
  logic [15:0][10:0] rate_by_class;

  assign rate_by_class = {{5{rate_i[10]}}, rate_i};

  function automatic logic [3:0] mv_class(input logic signed [8:0] diff);
    logic [7:0] mag;
    logic [3:0] bits;
    mag  = (diff < 0) ? 8'(-diff) : 8'(diff);
    bits = '0;
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      if (mag[bit_idx]) bits = 4'(bit_idx + 1);
    end
    // Quarter pels: four times the full-pel magnitude
    return (bits == '0) ? '0 : bits + 4'd2;
  endfunction

  // ===========================================================================
  // Block-row buffers and the lane pair schedule
  // ===========================================================================
  logic                                        step_group;
  logic        [         1:0]                  step_pair;
  logic        [         2:0]                  step_row;
  wv_me_pass_t                                 step_pass;
  logic        [GROUPS/2-1:0][BLOCK_SAD_W-1:0] step_sad;
  logic                                        go;
  logic                                        pending;

  wv_me_sel_step u_step (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i || start_i),
      .capture_i  (sad_sel_valid_i && !sad_sel_coarse_i),
      .group_i    (sad_sel_group_i),
      .block_row_i(sad_sel_block_row_i),
      .pass_i     (sad_sel_pass_i),
      .sad_i      (sad_sel_sad_i),
      .go_o       (go),
      .group_o    (step_group),
      .part_o     (step_pair),
      .block_row_o(step_row),
      .pass_o     (step_pass),
      .sad_o      (step_sad),
      .pending_o  (pending)
  );

  // ===========================================================================
  // P1: row sums of two lanes and their vectors
  // ===========================================================================
  logic                                   p1_valid_q;
  logic       [2:0]                       p1_row_q;
  logic       [1:0]                       p1_lane_valid_q;
  logic       [1:0][3:0]                  p1_state_idx_q;
  logic       [1:0][7:0][BLOCK_SAD_W-1:0] p1_s_q;
  logic       [1:0][3:0][  BLOCK_SAD_W:0] p1_p_q;
  logic       [1:0][1:0][BLOCK_SAD_W+1:0] p1_q_q;
  wv_me_vec_t [1:0]                       p1_vec_q;
  logic       [1:0][3:0]                  p1_class_row_q;
  logic       [1:0][3:0]                  p1_class_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      p1_row_q <= step_row;
      for (int lane = 0; lane < 2; lane++) begin
        logic [2:0] lane_idx;
        wv_me_vec_t vec;
        lane_idx = {step_pair, 1'(lane)};
        vec.row  = step_pass.base.row + 8'(step_group);
        vec.col  = step_pass.base.col + 8'(lane_idx);
        p1_vec_q[lane]        <= vec;
        p1_lane_valid_q[lane] <= (6'(lane_idx) < step_pass.lanes);
        p1_state_idx_q[lane]  <= {step_group, lane_idx};
        p1_class_row_q[lane]  <= mv_class(9'(vec.row) - 9'(p0_i.row));
        p1_class_col_q[lane]  <= mv_class(9'(vec.col) - 9'(p0_i.col));
        for (int col = 0; col < 8; col++) begin
          p1_s_q[lane][col] <= step_sad[8*lane_idx+col];
        end
        for (int col = 0; col < 4; col++) begin
          p1_p_q[lane][col] <= (BLOCK_SAD_W + 1)'(step_sad[8*lane_idx+2*col])
                             + (BLOCK_SAD_W + 1)'(step_sad[8*lane_idx+2*col+1]);
        end
        for (int col = 0; col < 2; col++) begin
          p1_q_q[lane][col] <= (BLOCK_SAD_W + 2)'(step_sad[8*lane_idx+4*col])
                             + (BLOCK_SAD_W + 2)'(step_sad[8*lane_idx+4*col+1])
                             + (BLOCK_SAD_W + 2)'(step_sad[8*lane_idx+4*col+2])
                             + (BLOCK_SAD_W + 2)'(step_sad[8*lane_idx+4*col+3]);
        end
      end
    end
  end

  // ===========================================================================
  // P2: shapes closed by this block row, lane state, MV cost
  // ===========================================================================
  lane_state_t [LANES-1:0]                       state_q;
  logic                                          p2_valid_q;
  logic        [      2:0]                       p2_row_q;
  logic        [      1:0]                       p2_lane_valid_q;
  wv_me_vec_t  [      1:0]                       p2_vec_q;
  logic        [      1:0][SLOTS-1:0][SAD_W-1:0] p2_sad_q;
  logic        [      1:0][     10:0]            p2_mv_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_row_q        <= p1_row_q;
      p2_lane_valid_q <= p1_lane_valid_q;
      p2_vec_q        <= p1_vec_q;
      for (int lane = 0; lane < 2; lane++) begin
        lane_state_t old_state;
        lane_state_t new_state;
        logic [SAD_W-1:0] full;
        logic [SLOTS-1:0][SAD_W-1:0] sad;
        old_state = state_q[p1_state_idx_q[lane]];
        new_state = old_state;
        full      = SAD_W'(p1_q_q[lane][0]) + SAD_W'(p1_q_q[lane][1]);
        sad       = '0;
        for (int col = 0; col < 8; col++) begin
          sad[S_8X8+col]  = SAD_W'(p1_s_q[lane][col]);
          sad[S_8X16+col] = SAD_W'(old_state.prev_s[col]) + SAD_W'(p1_s_q[lane][col]);
        end
        for (int col = 0; col < 4; col++) begin
          sad[S_16X8+col]  = SAD_W'(p1_p_q[lane][col]);
          sad[S_16X16+col] = SAD_W'(old_state.prev_p[col]) + SAD_W'(p1_p_q[lane][col]);
          sad[S_16X32+col] = SAD_W'(old_state.acc4_p[col]) + SAD_W'(p1_p_q[lane][col]);
        end
        for (int col = 0; col < 2; col++) begin
          sad[S_32X16+col] = SAD_W'(old_state.prev_q[col]) + SAD_W'(p1_q_q[lane][col]);
          sad[S_32X32+col] = SAD_W'(old_state.acc4_q[col]) + SAD_W'(p1_q_q[lane][col]);
          sad[S_32X64+col] = SAD_W'(old_state.acc8_q[col]) + SAD_W'(p1_q_q[lane][col]);
        end
        sad[S_64X32] = SAD_W'(old_state.acc4_f) + full;
        sad[S_64X64] = old_state.acc8_f + full;

        new_state.prev_s = p1_s_q[lane];
        new_state.prev_p = p1_p_q[lane];
        new_state.prev_q = p1_q_q[lane];
        for (int col = 0; col < 4; col++) begin
          new_state.acc4_p[col] = (p1_row_q[1:0] == 2'd0) ? (BLOCK_SAD_W + 4)'(p1_p_q[lane][col])
                                                          : (BLOCK_SAD_W + 4)'(sad[S_16X32+col]);
        end
        for (int col = 0; col < 2; col++) begin
          new_state.acc4_q[col] = (p1_row_q[1:0] == 2'd0) ? (BLOCK_SAD_W + 5)'(p1_q_q[lane][col])
                                                          : (BLOCK_SAD_W + 5)'(sad[S_32X32+col]);
          new_state.acc8_q[col] = (p1_row_q == 3'd0) ? (BLOCK_SAD_W + 6)'(p1_q_q[lane][col])
                                                     : (BLOCK_SAD_W + 6)'(sad[S_32X64+col]);
        end
        new_state.acc4_f = (p1_row_q[1:0] == 2'd0) ? (BLOCK_SAD_W + 6)'(full)
                                                   : (BLOCK_SAD_W + 6)'(sad[S_64X32]);
        new_state.acc8_f = (p1_row_q == 3'd0) ? full : sad[S_64X64];

        state_q[p1_state_idx_q[lane]] <= new_state;
        p2_sad_q[lane] <= sad;
        p2_mv_cost_q[lane]            <= 11'((12'(rate_by_class[p1_class_row_q[lane]])
                                            + 12'(rate_by_class[p1_class_col_q[lane]])) >> 2);
      end
    end
  end

  // ===========================================================================
  // P3: costs
  // ===========================================================================
  logic                                       p3_valid_q;
  logic       [2:0]                           p3_row_q;
  logic       [1:0]                           p3_lane_valid_q;
  wv_me_vec_t [1:0]                           p3_vec_q;
  logic       [1:0][SLOTS-1:0][ME_COST_W-1:0] p3_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_row_q        <= p2_row_q;
      p3_lane_valid_q <= p2_lane_valid_q;
      p3_vec_q        <= p2_vec_q;
      for (int lane = 0; lane < 2; lane++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          p3_cost_q[lane][slot] <= p2_sad_q[lane][slot] + ME_COST_W'(p2_mv_cost_q[lane]);
        end
      end
    end
  end

  // ===========================================================================
  // P4: the earlier lane of a pair wins a tie, then the best is replaced only
  // by a strictly lower cost
  // ===========================================================================
  logic       [SLOTS-1:0][ME_COST_W-1:0] cand_cost;
  wv_me_vec_t [SLOTS-1:0]                cand_vec;
  logic                                  cand_valid;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic second;
      second = p3_lane_valid_q[1]
             && (!p3_lane_valid_q[0] || (p3_cost_q[1][slot] < p3_cost_q[0][slot]));
      cand_cost[slot] = second ? p3_cost_q[1][slot] : p3_cost_q[0][slot];
      cand_vec[slot] = second ? p3_vec_q[1] : p3_vec_q[0];
    end
    cand_valid = p3_valid_q && (p3_lane_valid_q != '0);
  end

  logic       [ME_SHAPES-1:0]                best_valid_q;
  logic       [ME_SHAPES-1:0][ME_COST_W-1:0] best_cost_q;
  wv_me_vec_t [ME_SHAPES-1:0]                best_vec_q;

  function automatic int unsigned shape_slot(int unsigned idx);
    if (idx == 0) return S_64X64;
    if (idx < 3) return S_64X32;
    if (idx < 5) return S_32X64 + (idx - 3);
    if (idx < 9) return S_32X32 + (idx - 5) % 2;
    if (idx < 17) return S_32X16 + (idx - 9) % 2;
    if (idx < 25) return S_16X32 + (idx - 17) % 4;
    if (idx < 41) return S_16X16 + (idx - 25) % 4;
    if (idx < 73) return S_16X8 + (idx - 41) % 4;
    if (idx < 105) return S_8X16 + (idx - 73) % 8;
    return S_8X8 + (idx - 105) % 8;
  endfunction

  function automatic int unsigned shape_row(int unsigned idx);
    if (idx == 0) return 7;
    if (idx < 3) return 4 * (idx - 1) + 3;
    if (idx < 5) return 7;
    if (idx < 9) return 4 * ((idx - 5) / 2) + 3;
    if (idx < 17) return 2 * ((idx - 9) / 2) + 1;
    if (idx < 25) return 4 * ((idx - 17) / 4) + 3;
    if (idx < 41) return 2 * ((idx - 25) / 4) + 1;
    if (idx < 73) return (idx - 41) / 4;
    if (idx < 105) return 2 * ((idx - 73) / 8) + 1;
    return (idx - 105) / 8;
  endfunction

  for (genvar idx = 0; idx < ME_SHAPES; idx++) begin : g_best
    localparam int unsigned SLOT = shape_slot(idx);
    localparam int unsigned ROW = shape_row(idx);
    logic take;

    assign take = cand_valid && (p3_row_q == 3'(ROW))
                && (!best_valid_q[idx] || (cand_cost[SLOT] < best_cost_q[idx]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        best_valid_q[idx] <= 1'b0;
        best_cost_q[idx]  <= '0;
        best_vec_q[idx]   <= '0;
      end else if (clear_i || start_i) begin
        best_valid_q[idx] <= 1'b0;
      end else if (take) begin
        best_valid_q[idx] <= 1'b1;
        best_cost_q[idx]  <= cand_cost[SLOT];
        best_vec_q[idx]   <= cand_vec[SLOT];
      end
    end
  end

  assign busy_o = pending || p1_valid_q || p2_valid_q || p3_valid_q;
  always_comb begin
    rd_valid_o = 1'b0;
    rd_cost_o  = '0;
    rd_vec_o   = '0;
    for (int idx = 0; idx < ME_SHAPES; idx++) begin
      if (rd_idx_i == ME_IDX_W'(idx)) begin
        rd_valid_o = best_valid_q[idx];
        rd_cost_o  = best_cost_q[idx];
        rd_vec_o   = best_vec_q[idx];
      end
    end
  end

  for (genvar square = 0; square < ME_SQUARES; square++) begin : g_square
    localparam int unsigned INDEX = (square == 0) ? 0 : (square < 5) ? square + 4
                                  : (square < 21) ? square + 20 : square + 84;
    assign square_cost_o[square] = best_cost_q[INDEX];
    assign square_vec_o[square]  = best_vec_q[INDEX];
  end

endmodule : wv_me_fsel
