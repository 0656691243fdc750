// =============================================================================
// wv_me_subpel.sv : half and quarter pel refinement of the square blocks
// =============================================================================

module wv_me_subpel
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      clear_i,
    input  logic        [           1:0]                              phase_i,
    // frame and SB
    input  logic        [   ME_REFS-1:0][    DIM_W-1:0]               width_i,
    input  logic        [   ME_REFS-1:0][    DIM_W-1:0]               height_i,
    input  logic        [    SB_COL_W:0]                              strips_i,
    input  logic        [          10:0][         10:0]               rate_i,
    input  logic        [  SB_COL_W-1:0]                              sb_col_i,
    input  logic        [  SB_ROW_W-1:0]                              sb_row_i,
    // integer results of a reference whose search has ended
    input  logic                                                      snap_i,
    input  logic        [           1:0]                              snap_ref_i,
    input  logic        [    SLOT_W-1:0]                              snap_slot_i,
    input  wv_me_vec_t                                                snap_p0_i,
    input  logic        [ME_SQUARES-1:0][ME_COST_W-1:0]               snap_cost_i,
    input  wv_me_vec_t  [ME_SQUARES-1:0]                              snap_vec_i,
    output logic        [   ME_REFS-1:0]                              refined_o,
    output logic        [           1:0]                              sp_ref_o,
    // window of the refined reference
    output logic                                                      sp_win_luma_en_o,
    output logic        [           2:0][   SLOT_W-1:0]               sp_win_luma_slot_o,
    output logic        [SLOT_ROW_W-1:0]                              sp_win_luma_row_o,
    input  logic        [   ME_REFS-1:0][          2:0][ROW_BITS-1:0] win_sp_luma_data_i,
    // source rows, one cycle after the enable
    output logic                                                      sp_src_en_o,
    output logic        [           5:0]                              sp_src_row_o,
    input  logic        [ STRIP_PIX-1:0][          7:0]               src_sp_row_i,
    // results
    input  logic        [           1:0]                              rd_ref_i,
    input  logic        [           6:0]                              rd_square_i,
    output logic        [ ME_COST_W-1:0]                              rd_cost_o,
    output wv_me_qvec_t                                               rd_vec_o
);

  localparam int unsigned LANE_W = 9;
  localparam int unsigned LANES = STRIP_PIX;
  localparam int unsigned VARIANTS = 3;
  localparam int unsigned CANDS = 8;
  localparam int unsigned TAPS = 8;
  localparam int unsigned HALF_TAPS = TAPS / 2;
  localparam int unsigned STREAM_PIX = LANES + TAPS;
  localparam int unsigned HISTORY = TAPS + 1;
  localparam int unsigned PART_W = 17;
  localparam int unsigned GROUP_W = 11;
  localparam int unsigned SAD_W = 20;
  localparam int unsigned SQUARES = ME_SQUARES + 2 * 5;  // LAST, then five each
  localparam int unsigned SQUARE_W = 7;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned DIFF_W = QMV_W + 1;
  localparam int unsigned TAP_W = 9;

  // VP9 regular filter at quarter-pel phases 0 to 3
  localparam logic signed [TAP_W-1:0] FILTER[4][TAPS] = '{
      '{9'sd0, 9'sd0, 9'sd0, 9'sd128, 9'sd0, 9'sd0, 9'sd0, 9'sd0},
      '{-9'sd1, 9'sd4, -9'sd16, 9'sd112, 9'sd37, -9'sd11, 9'sd4, -9'sd1},
      '{-9'sd1, 9'sd6, -9'sd19, 9'sd78, 9'sd78, -9'sd19, 9'sd6, -9'sd1},
      '{-9'sd1, 9'sd4, -9'sd11, 9'sd37, 9'sd112, -9'sd16, 9'sd4, -9'sd1}
  };

  // Steps of the eight neighbours
  localparam int STEP_ROW[CANDS] = '{-1, -1, -1, 0, 0, 1, 1, 1};
  localparam int STEP_COL[CANDS] = '{-1, 0, 1, -1, 1, -1, 0, 1};

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FETCH,
    ST_SETUP,
    ST_PASS,
    ST_ROWS
  } state_e;

  typedef struct packed {
    logic [5:0]               shift;
    logic [LANE_W-1:0]        left_lanes;
    logic signed [LANE_W-1:0] right_lane;
    logic [1:0]               left_pos;
    logic [1:0]               right_pos;
    logic [5:0]               right_byte;
  } span_ctl_t;

  // One step of one block, held from its setup to the end of its decision
  typedef struct packed {
    logic [VARIANTS-1:0][TAPS-1:0][TAP_W-1:0] col_taps;
    logic [VARIANTS-1:0]                      col_early;
    logic [VARIANTS-1:0][TAPS-1:0][TAP_W-1:0] row_taps;
    logic [VARIANTS-1:0]                      row_early;
    logic [LANES-1:0]                         lane_mask;
    logic [5:0]                               src_x;
    logic [5:0]                               src_y;
    logic [6:0]                               size;
    wv_me_vec_t                               vec;
    logic signed [OFFSET_W-1:0]               center_row;
    logic signed [OFFSET_W-1:0]               center_col;
    logic                                     quarter;
    logic [SQUARE_W-1:0]                      square;
    wv_me_qvec_t                              best;
    logic [ME_COST_W-1:0]                     cost;
    logic                                     final_step;
    logic [1:0]                               job_ref;
    wv_me_vec_t                               p0;
  } stream_t;

  // ===========================================================================
  // Block sequence
  // ===========================================================================
  // Every block takes its half-pel step first, then on LAST every block its
  // quarter-pel step, so consecutive streams never wait for each other and
  // the decision of one overlaps the rows of the next.
  logic        [   ME_REFS-1:0]             pending_q;
  logic        [   ME_REFS-1:0]             refined_q;
  logic        [   ME_REFS-1:0][SLOT_W-1:0] snap_slot_q;
  wv_me_vec_t  [   ME_REFS-1:0]             snap_p0_q;
  wv_me_vec_t                               snap_vec_q    [SQUARES];
  logic        [ ME_COST_W-1:0]             snap_cost_q   [SQUARES];
  logic                                     job_start;
  logic        [           1:0]             job_ref;
  state_e                                   state_q;
  logic        [           1:0]             job_ref_q;
  logic                                     last_q;
  logic        [  SB_COL_W-1:0]             k_q;
  logic        [  SB_ROW_W-1:0]             r_q;
  logic        [    SLOT_W-1:0]             slot_k_q;
  wv_me_vec_t                               p0_q;
  logic                                     quarter_q;
  logic        [           1:0]             level_q;
  logic        [           5:0]             pos_q;
  logic        [  SQUARE_W-1:0]             square_q;
  logic                                     parity_q;
  logic        [PASS_ROW_W-1:0]             t_q;
  wv_me_vec_t                               vec_q;
  wv_me_qvec_t                              start_best_q;
  logic        [ ME_COST_W-1:0]             start_cost_q;
  stream_t     [           1:0]             stream_q;
  logic                                     final_done;
  logic        [           1:0]             req_ref_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the vector and decision fields only
  stream_t                                  decide_stream;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [           6:0]             size;
  logic        [           5:0]             block_x;
  logic        [           5:0]             block_y;
  logic                                     level_end;
  logic                                     sequence_end;
  logic                                     row_issue;
  logic                                     stream_setup;
  logic                                     rows_end;

  assign size         = 7'd64 >> level_q;
  assign block_x      = 6'((pos_q & ((6'd1 << level_q) - 1'b1)) << (3'd6 - 3'(level_q)));
  assign block_y      = 6'((pos_q >> level_q) << (3'd6 - 3'(level_q)));
  assign level_end    = pos_q == 6'((7'd1 << (2 * level_q)) - 1'b1);
  assign sequence_end = level_end && (level_q == (last_q ? 2'd3 : 2'd1));

  logic [SQUARE_W-1:0] job_square;

  assign job_square = result_base(job_ref_q) + square_q;

  // Rows reach the luma RAMs in the next cycle, which must not be mode
  // decision's cycle of the port schedule
  assign stream_setup = state_q == ST_PASS;
  assign row_issue = (state_q == ST_ROWS) && (phase_i != PHASE_MD - 2'd1);
  assign rows_end = row_issue && (t_q == PASS_ROW_W'(size + 7'd7));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      job_ref_q <= '0;
      last_q    <= 1'b0;
      quarter_q <= 1'b0;
      level_q   <= '0;
      pos_q     <= '0;
      square_q  <= '0;
      parity_q  <= 1'b0;
      t_q       <= '0;
    end else if (clear_i) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (job_start) begin
            state_q   <= ST_FETCH;
            last_q    <= job_ref == 2'd0;
            job_ref_q <= job_ref;
            quarter_q <= 1'b0;
            level_q   <= '0;
            pos_q     <= '0;
            square_q  <= '0;
          end
        end
        ST_FETCH: begin
          state_q <= ST_SETUP;
        end
        ST_SETUP: begin
          state_q <= ST_PASS;
        end
        ST_PASS: begin
          state_q <= ST_ROWS;
          t_q     <= '0;
        end
        ST_ROWS: begin
          if (row_issue) begin
            t_q <= t_q + 1'b1;
          end
          if (rows_end) begin
            parity_q <= !parity_q;
            if (!level_end) begin
              state_q  <= ST_FETCH;
              pos_q    <= pos_q + 1'b1;
              square_q <= square_q + 1'b1;
            end else if (!sequence_end) begin
              state_q  <= ST_FETCH;
              level_q  <= level_q + 1'b1;
              pos_q    <= '0;
              square_q <= square_q + 1'b1;
            end else if (last_q && !quarter_q) begin
              state_q   <= ST_FETCH;
              quarter_q <= 1'b1;
              level_q   <= '0;
              pos_q     <= '0;
              square_q  <= '0;
            end else begin
              state_q <= ST_IDLE;
            end
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Jobs: the integer results of each searched reference, refined in order
  // ===========================================================================
  assign job_start = (state_q == ST_IDLE) && (pending_q != '0);
  assign job_ref   = pending_q[0] ? 2'd0 : pending_q[1] ? 2'd1 : 2'd2;
  assign refined_o = refined_q;
  assign sp_ref_o  = req_ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      refined_q <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
      refined_q <= '0;
    end else begin
      for (int ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin
        if (snap_i && snap_ref_i == 2'(ref_idx)) begin
          refined_q[ref_idx] <= 1'b0;
        end else if (final_done && decide_stream.job_ref == 2'(ref_idx)) begin
          refined_q[ref_idx] <= 1'b1;
        end
        if (snap_i && snap_ref_i == 2'(ref_idx)) begin
          pending_q[ref_idx] <= 1'b1;
        end else if (job_start && job_ref == 2'(ref_idx)) begin
          pending_q[ref_idx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap_i) begin
      snap_slot_q[snap_ref_i] <= snap_slot_i;
      snap_p0_q[snap_ref_i]   <= snap_p0_i;
      if (snap_ref_i == 2'd0) begin
        for (int square = 0; square < ME_SQUARES; square++) begin
          snap_vec_q[square]  <= snap_vec_i[square];
          snap_cost_q[square] <= snap_cost_i[square];
        end
      end else begin
        for (int square = 0; square < 5; square++) begin
          snap_vec_q[result_base(snap_ref_i)+SQUARE_W'(square)]  <= snap_vec_i[square];
          snap_cost_q[result_base(snap_ref_i)+SQUARE_W'(square)] <= snap_cost_i[square];
        end
      end
    end
    if (job_start) begin
      k_q      <= sb_col_i;
      r_q      <= sb_row_i;
      slot_k_q <= snap_slot_q[job_ref];
      p0_q     <= snap_p0_q[job_ref];
    end
  end

  function automatic logic [SQUARE_W-1:0] result_base(input logic [1:0] ref_idx);
    return (ref_idx == 2'd0) ? '0 : SQUARE_W'(ME_SQUARES) + ((ref_idx == 2'd2) ? SQUARE_W'(5) : '0);
  endfunction

  // ===========================================================================
  // Block origin and the clamp of its rows
  // ===========================================================================
  wv_me_qvec_t                 result_vec_q [SQUARES];
  logic        [ME_COST_W-1:0] result_cost_q[SQUARES];
  logic signed [  COORD_W-1:0] x_origin_q;
  logic signed [  COORD_W-1:0] y_origin_q;
  logic        [   SLOT_W-1:0] luma_slot_q  [      3];
  span_ctl_t                   span_ctl_q;

  // The half-pel step starts from the integer result, the quarter-pel step
  // from the half-pel result
  always_ff @(posedge clk_i) begin
    if (state_q == ST_FETCH) begin
      wv_me_vec_t integer_vec;
      integer_vec = snap_vec_q[job_square];
      vec_q <= integer_vec;
      if (quarter_q) begin
        start_best_q <= result_vec_q[job_square];
        start_cost_q <= result_cost_q[job_square];
      end else begin
        start_best_q.row <= $signed(QMV_W'(integer_vec.row)) * 4;
        start_best_q.col <= $signed(QMV_W'(integer_vec.col)) * 4;
        start_cost_q     <= snap_cost_q[job_square];
      end
    end
    if (state_q == ST_SETUP) begin
      x_origin_q <= $signed(COORD_W'({k_q, 6'b0})) + COORD_W'(block_x) + COORD_W'(vec_q.col) - 4;
      y_origin_q <= $signed(COORD_W'({r_q, 6'b0})) + COORD_W'(block_y) + COORD_W'(vec_q.row) - 4;
    end
  end

  // Strips past the reach of the SB are never met by an unclamped lane, so
  // their positions repeat the nearest strip of the reach
  always_ff @(posedge clk_i) begin
    if (state_q == ST_PASS) begin
      logic signed [COORD_W-1:0] first_strip;
      logic signed [COORD_W-1:0] reach_lo;
      logic signed [COORD_W-1:0] reach_hi;
      logic signed [COORD_W-1:0] right;
      logic signed [COORD_W-1:0] edge_col;
      logic signed [COORD_W-1:0] right_pos;
      logic signed [COORD_W-1:0] slots;
      slots       = last_q ? COORD_W'(LAST_SLOTS) : COORD_W'(ALT_SLOTS);
      first_strip = x_origin_q >>> 6;
      reach_lo    = $signed(COORD_W'(k_q)) - (last_q ? COORD_W'(LAST_REACH) : COORD_W'(ALT_REACH));
      reach_hi    = $signed(COORD_W'(k_q)) + (last_q ? COORD_W'(LAST_REACH) : COORD_W'(ALT_REACH));
      if (reach_lo < 0) reach_lo = 0;
      if (reach_hi > $signed(COORD_W'(strips_i)) - 1) reach_hi = $signed(COORD_W'(strips_i)) - 1;
      for (int pos = 0; pos < 3; pos++) begin
        logic signed [COORD_W-1:0] strip;
        logic signed [COORD_W-1:0] slot;
        strip = first_strip + COORD_W'(pos);
        if (strip < reach_lo) strip = reach_lo;
        if (strip > reach_hi) strip = reach_hi;
        slot = $signed(COORD_W'(slot_k_q)) + strip - $signed(COORD_W'(k_q));
        if (slot < 0) slot = slot + slots;
        if (slot >= slots) slot = slot - slots;
        luma_slot_q[pos] <= SLOT_W'(slot);
      end
      edge_col  = $signed(COORD_W'(width_i[job_ref_q])) - 1;
      right     = edge_col - x_origin_q;
      right_pos = $signed(COORD_W'(strips_i)) - 1 - first_strip;
      if (right_pos < 0) right_pos = 0;
      if (right_pos > 2) right_pos = 2;
      span_ctl_q.shift <= x_origin_q[5:0];
      span_ctl_q.left_lanes <= (x_origin_q < 0) ? LANE_W'(-x_origin_q) : '0;
      span_ctl_q.right_lane  <= (right > 255) ? LANE_W'(255) : (right < -256) ? LANE_W'(-256)
                                                                              : LANE_W'(right);
      span_ctl_q.left_pos <= (first_strip < 0) ? 2'(-first_strip) : 2'd0;
      span_ctl_q.right_pos <= 2'(right_pos);
      span_ctl_q.right_byte <= 6'(edge_col);
    end
  end

  // ===========================================================================
  // Step of the stream
  // ===========================================================================
  // Variant 0, 1 and 2 sit one step left of, on, and right of the center.
  // An offset below zero takes the integer pixel to its left, so its window
  // starts one pixel, or one row, earlier.
  always_ff @(posedge clk_i) begin
    if (stream_setup) begin
      stream_t                    stream;
      logic signed [OFFSET_W-1:0] center_row;
      logic signed [OFFSET_W-1:0] center_col;
      center_row = quarter_q ? OFFSET_W'(start_best_q.row - $signed(QMV_W'(vec_q.row)) * 4) : '0;
      center_col = quarter_q ? OFFSET_W'(start_best_q.col - $signed(QMV_W'(vec_q.col)) * 4) : '0;
      for (int variant = 0; variant < VARIANTS; variant++) begin
        logic signed [OFFSET_W-1:0] col_offset;
        logic signed [OFFSET_W-1:0] row_offset;
        col_offset = center_col + OFFSET_W'((quarter_q ? 1 : 2) * (variant - 1));
        row_offset = center_row + OFFSET_W'((quarter_q ? 1 : 2) * (variant - 1));
        for (int tap = 0; tap < TAPS; tap++) begin
          stream.col_taps[variant][tap] = FILTER[col_offset[1:0]][tap];
          stream.row_taps[variant][tap] = FILTER[row_offset[1:0]][tap];
        end
        stream.col_early[variant] = col_offset[OFFSET_W-1];
        stream.row_early[variant] = row_offset[OFFSET_W-1];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        stream.lane_mask[lane] = 7'(lane) < size;
      end
      stream.src_x      = block_x;
      stream.src_y      = block_y;
      stream.size       = size;
      stream.vec        = vec_q;
      stream.center_row = center_row;
      stream.center_col = center_col;
      stream.quarter    = quarter_q;
      stream.square     = job_square;
      stream.best       = start_best_q;
      stream.cost       = start_cost_q;
      stream.final_step = sequence_end && (quarter_q || !last_q);
      stream.job_ref    = job_ref_q;
      stream.p0         = p0_q;
      stream_q[parity_q] <= stream;
    end
  end

  // ===========================================================================
  // Row requests and span
  // ===========================================================================
  logic                       req_valid_q;
  logic                       req_parity_q;
  logic      [PASS_ROW_W-1:0] req_t_q;
  logic      [SLOT_ROW_W-1:0] req_row_q;
  span_ctl_t                  req_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (clear_i) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= row_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_issue) begin
      logic signed [COORD_W-1:0] y;
      logic signed [COORD_W-1:0] top;
      y = y_origin_q + $signed(COORD_W'(t_q));
      if (y > $signed(COORD_W'(height_i[job_ref_q])) - 1)
        y = $signed(COORD_W'(height_i[job_ref_q])) - 1;
      if (y < 0) y = 0;
      top = $signed(COORD_W'({r_q, 6'b0})) -
          (last_q ? COORD_W'(LAST_MARGIN) : COORD_W'(ALT_MARGIN));
      req_parity_q <= parity_q;
      req_ref_q    <= job_ref_q;
      req_t_q      <= t_q;
      req_row_q    <= SLOT_ROW_W'(y - top);
      req_span_q   <= span_ctl_q;
    end
  end

  // The slots change at the next block's setup, which comes after the last
  // request of a stream has reached the RAMs
  assign sp_win_luma_en_o   = req_valid_q;
  assign sp_win_luma_slot_o = {luma_slot_q[2], luma_slot_q[1], luma_slot_q[0]};
  assign sp_win_luma_row_o  = req_row_q;

  logic                             c_valid_q;
  logic                             c_parity_q;
  logic      [            1:0]      c_ref_q;
  logic      [ PASS_ROW_W-1:0]      c_t_q;
  span_ctl_t                        c_span_q;
  logic      [3*STRIP_PIX-1:0][7:0] c_luma_q;
  logic                             d_valid_q;
  logic                             d_parity_q;
  logic      [ PASS_ROW_W-1:0]      d_t_q;
  span_ctl_t                        d_span_q;
  logic                             e_valid_q;
  logic                             e_parity_q;
  logic      [ PASS_ROW_W-1:0]      e_t_q;
  logic      [ STREAM_PIX-1:0][7:0] span;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
    end else if (clear_i) begin
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
    end else begin
      c_valid_q <= req_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      c_parity_q <= req_parity_q;
      c_ref_q    <= req_ref_q;
      c_t_q      <= req_t_q;
      c_span_q   <= req_span_q;
    end
    if (c_valid_q) begin
      d_parity_q <= c_parity_q;
      d_t_q      <= c_t_q;
      d_span_q   <= c_span_q;
      c_luma_q   <= win_sp_luma_data_i[c_ref_q];
    end
    if (d_valid_q) begin
      e_parity_q <= d_parity_q;
      e_t_q      <= d_t_q;
    end
  end

  wv_me_span #(
      .POSITIONS(3),
      .STRIP    (STRIP_PIX),
      .OUT      (STREAM_PIX),
      .LANE_W   (LANE_W)
  ) u_span (
      .clk_i       (clk_i),
      .valid_i     (d_valid_q),
      .strips_i    (c_luma_q),
      .shift_i     (d_span_q.shift),
      .left_lanes_i(d_span_q.left_lanes),
      .left_pos_i  (d_span_q.left_pos),
      .right_lane_i(d_span_q.right_lane),
      .right_pos_i (d_span_q.right_pos),
      .right_byte_i(d_span_q.right_byte),
      .pairs_i     (1'b0),
      .span_o      (span)
  );

  // ===========================================================================
  // Horizontal pass: two half sums, then round, clip and shift into history
  // ===========================================================================
  logic                                                             h_valid_q;
  logic                                                             h_parity_q;
  logic        [PASS_ROW_W-1:0]                                     h_t_q;
  logic signed [  VARIANTS-1:0][  LANES-1:0][      1:0][PART_W-1:0] h_part_q;
  logic                                                             hist_valid_q;
  logic                                                             hist_parity_q;
  logic        [PASS_ROW_W-1:0]                                     hist_t_q;
  logic        [  VARIANTS-1:0][HISTORY-1:0][LANES-1:0][       7:0] hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q    <= 1'b0;
      hist_valid_q <= 1'b0;
    end else if (clear_i) begin
      h_valid_q    <= 1'b0;
      hist_valid_q <= 1'b0;
    end else begin
      h_valid_q    <= e_valid_q;
      hist_valid_q <= h_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_valid_q) begin
      h_parity_q <= e_parity_q;
      h_t_q      <= e_t_q;
      for (int variant = 0; variant < VARIANTS; variant++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [PART_W-1:0] sum;
            logic signed [PART_W-1:0] product;
            sum = '0;
            for (int tap = 0; tap < HALF_TAPS; tap++) begin
              int unsigned index;
              index = lane + (stream_q[e_parity_q].col_early[variant] ? 0 : 1)
                    + part * HALF_TAPS + tap;
              product = $signed(stream_q[e_parity_q].col_taps[variant][part*HALF_TAPS+tap]) *
                  $signed({1'b0, span[index]});
              sum = sum + product;
            end
            h_part_q[variant][lane][part] <= sum;
          end
        end
      end
    end
    if (h_valid_q) begin
      hist_parity_q <= h_parity_q;
      hist_t_q      <= h_t_q;
      for (int variant = 0; variant < VARIANTS; variant++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          hist_q[variant][0][lane] <=
              clip_pixel(h_part_q[variant][lane][0] + h_part_q[variant][lane][1]);
        end
        for (int row = 1; row < HISTORY; row++) begin
          hist_q[variant][row] <= hist_q[variant][row-1];
        end
      end
    end
  end

  function automatic logic [7:0] clip_pixel(input logic signed [PART_W-1:0] sum);
    logic signed [PART_W-1:0] value;
    value = (sum + $signed(PART_W'(64))) >>> 7;
    if (value < 0) return 8'd0;
    if (value > 255) return 8'd255;
    return value[7:0];
  endfunction

  // ===========================================================================
  // Vertical pass of the eight neighbours
  // ===========================================================================
  // History row 0 is the newest. Output row m of the block is formed when
  // row m + 8 of the stream arrives.
  /* verilator lint_off UNUSEDSIGNAL */  // the row filters and the source fields only
  stream_t                                                  out_stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                     v_valid_q;
  logic                                                     v_parity_q;
  logic                                                     v_first_q;
  logic                                                     v_last_q;
  logic signed [     CANDS-1:0][LANES-1:0][1:0][PART_W-1:0] v_part_q;
  logic                                                     out_valid;
  logic        [PASS_ROW_W-1:0]                             out_row;

  assign out_stream   = stream_q[hist_parity_q];
  assign out_valid    = hist_valid_q && (hist_t_q >= PASS_ROW_W'(TAPS));
  assign out_row      = hist_t_q - PASS_ROW_W'(TAPS);
  assign sp_src_en_o  = out_valid;
  assign sp_src_row_o = out_stream.src_y + 6'(out_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_valid_q <= 1'b0;
    end else if (clear_i) begin
      v_valid_q <= 1'b0;
    end else begin
      v_valid_q <= out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      v_parity_q <= hist_parity_q;
      v_first_q  <= out_row == '0;
      v_last_q   <= hist_t_q == PASS_ROW_W'(out_stream.size + 7'd7);
      for (int cand = 0; cand < CANDS; cand++) begin
        int unsigned row_variant;
        int unsigned col_variant;
        row_variant = 32'(STEP_ROW[cand] + 1);
        col_variant = 32'(STEP_COL[cand] + 1);
        for (int lane = 0; lane < LANES; lane++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [PART_W-1:0] sum;
            logic signed [PART_W-1:0] product;
            sum = '0;
            for (int tap = 0; tap < HALF_TAPS; tap++) begin
              int unsigned row;
              row = (out_stream.row_early[row_variant] ? 8 : 7) - (part * HALF_TAPS + tap);
              product = $signed(out_stream.row_taps[row_variant][part*HALF_TAPS+tap]) *
                  $signed({1'b0, hist_q[col_variant][row][lane]});
              sum = sum + product;
            end
            v_part_q[cand][lane][part] <= sum;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Prediction, source and SADs
  // ===========================================================================
  // Each parity has its own sums, so a stream's decision reads them while
  // the next stream accumulates.
  logic                                     p_valid_q;
  logic                                     p_parity_q;
  logic                                     p_first_q;
  logic                                     p_last_q;
  logic [CANDS-1:0][LANES-1:0][        7:0] pred_q;
  logic [LANES-1:0][      7:0]              src_q;
  logic                                     g_valid_q;
  logic                                     g_parity_q;
  logic                                     g_first_q;
  logic                                     g_last_q;
  logic [CANDS-1:0][      7:0][GROUP_W-1:0] group_q;
  logic [      1:0][CANDS-1:0][  SAD_W-1:0] sad_q;
  logic                                     acc_done;
  logic                                     acc_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
      g_valid_q <= 1'b0;
      acc_done  <= 1'b0;
    end else if (clear_i) begin
      p_valid_q <= 1'b0;
      g_valid_q <= 1'b0;
      acc_done  <= 1'b0;
    end else begin
      p_valid_q <= v_valid_q;
      g_valid_q <= p_valid_q;
      acc_done  <= g_valid_q && g_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v_valid_q) begin
      p_parity_q <= v_parity_q;
      p_first_q  <= v_first_q;
      p_last_q   <= v_last_q;
      for (int cand = 0; cand < CANDS; cand++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          pred_q[cand][lane] <= clip_pixel(v_part_q[cand][lane][0] + v_part_q[cand][lane][1]);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        src_q[lane] <= src_sp_row_i[6'(lane)+stream_q[v_parity_q].src_x];
      end
    end
    if (p_valid_q) begin
      g_parity_q <= p_parity_q;
      g_first_q  <= p_first_q;
      g_last_q   <= p_last_q;
      for (int cand = 0; cand < CANDS; cand++) begin
        for (int group = 0; group < 8; group++) begin
          logic [GROUP_W-1:0] sum;
          sum = '0;
          for (int lane = 8 * group; lane < 8 * group + 8; lane++) begin
            logic [7:0] diff;
            diff = (src_q[lane] > pred_q[cand][lane]) ? src_q[lane] - pred_q[cand][lane]
                                                       : pred_q[cand][lane] - src_q[lane];
            sum = sum + (stream_q[p_parity_q].lane_mask[lane] ? GROUP_W'(diff) : '0);
          end
          group_q[cand][group] <= sum;
        end
      end
    end
    if (g_valid_q) begin
      acc_parity_q <= g_parity_q;
      for (int cand = 0; cand < CANDS; cand++) begin
        logic [SAD_W-1:0] sum;
        sum = g_first_q ? '0 : sad_q[g_parity_q][cand];
        for (int group = 0; group < 8; group++) begin
          sum = sum + SAD_W'(group_q[cand][group]);
        end
        sad_q[g_parity_q][cand] <= sum;
      end
    end
  end

  // ===========================================================================
  // Decision: MV cost, then the strictly lower cost in neighbour order
  // ===========================================================================
  function automatic logic [3:0] mv_class(input logic [DIFF_W-1:0] magnitude);
    logic [3:0] bits;
    bits = '0;
    for (int bit_idx = 0; bit_idx < DIFF_W; bit_idx++) begin
      if (magnitude[bit_idx]) bits = 4'(bit_idx + 1);
    end
    // No difference of the search reaches 1,024 quarter pels
    return (bits > 4'd10) ? 4'd10 : bits;
  endfunction

  logic                        decide_busy_q;
  logic                        decide_parity_q;
  logic        [          3:0] decide_q;
  logic                        cost_valid_q;
  logic        [          2:0] cost_cand_q;
  wv_me_qvec_t                 cost_vec_q;
  logic        [   DIFF_W-1:0] abs_row_q;
  logic        [   DIFF_W-1:0] abs_col_q;
  logic                        total_valid_q;
  wv_me_qvec_t                 total_vec_q;
  logic        [ME_COST_W-1:0] total_q;
  wv_me_qvec_t                 best_q;
  logic        [ME_COST_W-1:0] best_cost_q;
  logic                        decide_end;

  assign decide_stream = stream_q[decide_parity_q];
  assign decide_end    = decide_busy_q && (decide_q == 4'(CANDS + 2));
  assign final_done    = decide_end && decide_stream.final_step;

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
      if (acc_done) begin
        decide_busy_q   <= 1'b1;
        decide_parity_q <= acc_parity_q;
        decide_q        <= '0;
      end else if (decide_end) begin
        decide_busy_q <= 1'b0;
      end else if (decide_busy_q) begin
        decide_q <= decide_q + 1'b1;
      end
      cost_valid_q  <= decide_busy_q && (decide_q < 4'(CANDS));
      total_valid_q <= cost_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide_busy_q && decide_q < 4'(CANDS)) begin
      logic signed [OFFSET_W-1:0] step;
      logic signed [   QMV_W-1:0] q_row;
      logic signed [   QMV_W-1:0] q_col;
      logic signed [  DIFF_W-1:0] d_row;
      logic signed [  DIFF_W-1:0] d_col;
      step = decide_stream.quarter ? 4'sd1 : 4'sd2;
      q_row = QMV_W'($signed(QMV_W'(decide_stream.vec.row)) * 4 + int'(decide_stream.center_row) +
                     int'(step) * STEP_ROW[decide_q[2:0]]);
      q_col = QMV_W'($signed(QMV_W'(decide_stream.vec.col)) * 4 + int'(decide_stream.center_col) +
                     int'(step) * STEP_COL[decide_q[2:0]]);
      d_row = DIFF_W'(q_row) - $signed(DIFF_W'(decide_stream.p0.row)) * 4;
      d_col = DIFF_W'(q_col) - $signed(DIFF_W'(decide_stream.p0.col)) * 4;
      cost_cand_q    <= decide_q[2:0];
      cost_vec_q.row <= q_row;
      cost_vec_q.col <= q_col;
      abs_row_q      <= (d_row < 0) ? DIFF_W'(-d_row) : DIFF_W'(d_row);
      abs_col_q      <= (d_col < 0) ? DIFF_W'(-d_col) : DIFF_W'(d_col);
    end
    if (cost_valid_q) begin
      logic [11:0] rate;
      rate = 12'(rate_i[mv_class(abs_row_q)]) + 12'(rate_i[mv_class(abs_col_q)]);
      total_vec_q <= cost_vec_q;
      total_q     <= ME_COST_W'(sad_q[decide_parity_q][cost_cand_q]) + ME_COST_W'(rate >> 2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_done) begin
      best_q      <= stream_q[acc_parity_q].best;
      best_cost_q <= stream_q[acc_parity_q].cost;
    end else if (total_valid_q && total_q < best_cost_q) begin
      best_q      <= total_vec_q;
      best_cost_q <= total_q;
    end
  end

  // ===========================================================================
  // Results of the square blocks
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (decide_end) begin
      result_vec_q[decide_stream.square]  <= best_q;
      result_cost_q[decide_stream.square] <= best_cost_q;
    end
  end

  assign rd_vec_o  = result_vec_q[result_base(rd_ref_i)+rd_square_i];
  assign rd_cost_o = result_cost_q[result_base(rd_ref_i)+rd_square_i];

endmodule : wv_me_subpel
