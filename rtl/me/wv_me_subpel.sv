// =============================================================================
// wv_me_subpel.sv : half and quarter pel refinement of the square blocks
// =============================================================================

module wv_me_subpel
  import wv_pkg::*;
  import wv_me_pkg::*;
  import wv_me_subpel_pkg::*;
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

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FETCH,
    ST_SETUP,
    ST_PASS,
    ST_ROWS
  } state_e;

  // ===========================================================================
  // Selects by reference index
  // ===========================================================================
  // Index 3 selects nothing. Every select reads a copy padded to four
  // entries, or to 128 for the square results, so that none leaves its array.
  logic [3:0][DIM_W-1:0]               width_by_ref;
  logic [3:0][DIM_W-1:0]               height_by_ref;
  logic [3:0][      2:0][ROW_BITS-1:0] luma_by_ref;

  assign width_by_ref  = {width_i[ME_REFS-1], width_i};
  assign height_by_ref = {height_i[ME_REFS-1], height_i};
  assign luma_by_ref   = {win_sp_luma_data_i[ME_REFS-1], win_sp_luma_data_i};

  // ===========================================================================
  // Block sequence
  // ===========================================================================
  // Every block takes its half-pel step first, then on LAST every block its
  // quarter-pel step, so consecutive streams never wait for each other and
  // the decision of one overlaps the rows of the next.
  logic             [    ME_REFS-1:0]             pending_q;
  logic             [    ME_REFS-1:0]             refined_q;
  logic             [    ME_REFS-1:0][SLOT_W-1:0] snap_slot_q;
  wv_me_vec_t       [    ME_REFS-1:0]             snap_p0_q;
  wv_me_vec_t                                     snap_vec_q       [SP_SQUARES];
  logic             [  ME_COST_W-1:0]             snap_cost_q      [SP_SQUARES];
  logic             [            3:0][SLOT_W-1:0] snap_slot_by_ref;
  wv_me_vec_t       [            3:0]             snap_p0_by_ref;
  wv_me_vec_t                                     snap_vec_padded  [       128];
  logic             [  ME_COST_W-1:0]             snap_cost_padded [       128];
  logic                                           job_start;
  logic             [            1:0]             job_ref;
  state_e                                         state_q;
  logic             [            1:0]             job_ref_q;
  logic                                           last_q;
  logic             [   SB_COL_W-1:0]             k_q;
  logic             [   SB_ROW_W-1:0]             r_q;
  logic             [     SLOT_W-1:0]             slot_k_q;
  wv_me_vec_t                                     p0_q;
  logic                                           quarter_q;
  logic             [            1:0]             level_q;
  logic             [            5:0]             pos_q;
  logic             [SP_SQUARE_W-1:0]             square_q;
  logic                                           parity_q;
  logic             [ PASS_ROW_W-1:0]             t_q;
  wv_me_vec_t                                     vec_q;
  wv_me_qvec_t                                    start_best_q;
  logic             [  ME_COST_W-1:0]             start_cost_q;
  wv_me_sp_stream_t [            1:0]             stream_q;
  logic             [            1:0]             req_ref_q;
  logic                                           final_done;
  logic             [            1:0]             final_ref;
  wv_me_qvec_t                                    start_vec;
  logic             [  ME_COST_W-1:0]             start_cost;
  // The decision's state keeps these names for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           acc_done;
  logic                                           decide_busy_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           decide_parity_q;
  logic                                           decide_end;

  logic             [            6:0]             size;
  logic             [            5:0]             block_x;
  logic             [            5:0]             block_y;
  logic                                           level_end;
  logic                                           sequence_end;
  logic                                           row_issue;
  logic                                           stream_setup;
  logic                                           rows_end;

  assign size         = 7'd64 >> level_q;
  assign block_x      = 6'((pos_q & ((6'd1 << level_q) - 1'b1)) << (3'd6 - 3'(level_q)));
  assign block_y      = 6'((pos_q >> level_q) << (3'd6 - 3'(level_q)));
  assign level_end    = pos_q == 6'((7'd1 << (2 * level_q)) - 1'b1);
  assign sequence_end = level_end && (level_q == (last_q ? 2'd3 : 2'd1));

  logic [SP_SQUARE_W-1:0] job_square;

  assign job_square = sp_result_base(job_ref_q) + square_q;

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
        end else if (final_done && final_ref == 2'(ref_idx)) begin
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
          snap_vec_q[sp_result_base(snap_ref_i)+SP_SQUARE_W'(square)]  <= snap_vec_i[square];
          snap_cost_q[sp_result_base(snap_ref_i)+SP_SQUARE_W'(square)] <= snap_cost_i[square];
        end
      end
    end
    if (job_start) begin
      k_q      <= sb_col_i;
      r_q      <= sb_row_i;
      slot_k_q <= snap_slot_by_ref[job_ref];
      p0_q     <= snap_p0_by_ref[job_ref];
    end
  end


  assign snap_slot_by_ref = {snap_slot_q[ME_REFS-1], snap_slot_q};
  assign snap_p0_by_ref   = {snap_p0_q[ME_REFS-1], snap_p0_q};

  always_comb begin
    for (int square = 0; square < 128; square++) begin
      snap_vec_padded[square]  = (square < SP_SQUARES) ? snap_vec_q[square] : '0;
      snap_cost_padded[square] = (square < SP_SQUARES) ? snap_cost_q[square] : '0;
    end
  end

  // ===========================================================================
  // Block origin and the clamp of its rows
  // ===========================================================================
  logic signed    [COORD_W-1:0] x_origin_q;
  logic signed    [COORD_W-1:0] y_origin_q;
  logic           [ SLOT_W-1:0] luma_slot_q[3];
  wv_me_sp_span_t               span_ctl_q;

  // The half-pel step starts from the integer result, the quarter-pel step
  // from the half-pel result
  always_ff @(posedge clk_i) begin
    if (state_q == ST_FETCH) begin
      wv_me_vec_t integer_vec;
      integer_vec = snap_vec_padded[job_square];
      vec_q <= integer_vec;
      if (quarter_q) begin
        start_best_q <= start_vec;
        start_cost_q <= start_cost;
      end else begin
        start_best_q.row <= $signed(QMV_W'(integer_vec.row)) * 4;
        start_best_q.col <= $signed(QMV_W'(integer_vec.col)) * 4;
        start_cost_q     <= snap_cost_padded[job_square];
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
      edge_col  = $signed(COORD_W'(width_by_ref[job_ref_q])) - 1;
      right     = edge_col - x_origin_q;
      right_pos = $signed(COORD_W'(strips_i)) - 1 - first_strip;
      if (right_pos < 0) right_pos = 0;
      if (right_pos > 2) right_pos = 2;
      span_ctl_q.shift <= x_origin_q[5:0];
      span_ctl_q.left_lanes <= (x_origin_q < 0) ? SP_LANE_W'(-x_origin_q) : '0;
      span_ctl_q.right_lane  <= (right > 255) ? SP_LANE_W'(255) : (right < -256) ? SP_LANE_W'(-256)
                                                                              : SP_LANE_W'(right);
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
      wv_me_sp_stream_t                   stream;
      logic signed      [SP_OFFSET_W-1:0] center_row;
      logic signed      [SP_OFFSET_W-1:0] center_col;
      center_row = quarter_q ? SP_OFFSET_W'(start_best_q.row - $signed(QMV_W'(vec_q.row)) * 4) : '0;
      center_col = quarter_q ? SP_OFFSET_W'(start_best_q.col - $signed(QMV_W'(vec_q.col)) * 4) : '0;
      for (int variant = 0; variant < SP_VARIANTS; variant++) begin
        logic signed [SP_OFFSET_W-1:0] col_offset;
        logic signed [SP_OFFSET_W-1:0] row_offset;
        col_offset = center_col + SP_OFFSET_W'((quarter_q ? 1 : 2) * (variant - 1));
        row_offset = center_row + SP_OFFSET_W'((quarter_q ? 1 : 2) * (variant - 1));
        for (int tap = 0; tap < SP_TAPS; tap++) begin
          stream.col_taps[variant][tap] = SP_FILTER[col_offset[1:0]][tap];
          stream.row_taps[variant][tap] = SP_FILTER[row_offset[1:0]][tap];
        end
        stream.col_early[variant] = col_offset[SP_OFFSET_W-1];
        stream.row_early[variant] = row_offset[SP_OFFSET_W-1];
      end
      for (int lane = 0; lane < SP_LANES; lane++) begin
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
  logic                            req_valid_q;
  logic                            req_parity_q;
  logic           [PASS_ROW_W-1:0] req_t_q;
  logic           [SLOT_ROW_W-1:0] req_row_q;
  wv_me_sp_span_t                  req_span_q;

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
      logic signed [COORD_W-1:0] top;
      top = $signed(COORD_W'({r_q, 6'b0})) -
          (last_q ? COORD_W'(LAST_MARGIN) : COORD_W'(ALT_MARGIN));
      req_parity_q <= parity_q;
      req_ref_q    <= job_ref_q;
      req_t_q      <= t_q;
      req_row_q    <= slot_row(y_origin_q + $signed(COORD_W'(t_q)), height_by_ref[job_ref_q], top);
      req_span_q   <= span_ctl_q;
    end
  end

  // The slots change at the next block's setup, which comes after the last
  // request of a stream has reached the RAMs
  assign sp_win_luma_en_o   = req_valid_q;
  assign sp_win_luma_slot_o = {luma_slot_q[2], luma_slot_q[1], luma_slot_q[0]};
  assign sp_win_luma_row_o  = req_row_q;

  logic                                    c_valid_q;
  logic                                    c_parity_q;
  logic           [              1:0]      c_ref_q;
  logic           [   PASS_ROW_W-1:0]      c_t_q;
  wv_me_sp_span_t                          c_span_q;
  logic           [  3*STRIP_PIX-1:0][7:0] c_luma_q;
  logic                                    d_valid_q;
  logic                                    d_parity_q;
  logic           [   PASS_ROW_W-1:0]      d_t_q;
  wv_me_sp_span_t                          d_span_q;
  logic                                    e_valid_q;
  logic                                    e_parity_q;
  logic           [   PASS_ROW_W-1:0]      e_t_q;
  logic           [SP_STREAM_PIX-1:0][7:0] span;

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
      c_luma_q   <= luma_by_ref[c_ref_q];
    end
    if (d_valid_q) begin
      e_parity_q <= d_parity_q;
      e_t_q      <= d_t_q;
    end
  end

  wv_me_span #(
      .POSITIONS(3),
      .STRIP    (STRIP_PIX),
      .OUT      (SP_STREAM_PIX),
      .LANE_W   (SP_LANE_W)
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
  // Filters, SADs and decision
  // ===========================================================================
  logic                                   pred_valid;
  logic                                   pred_parity;
  logic                                   pred_first;
  logic                                   pred_last;
  logic [SP_CANDS-1:0][SP_LANES-1:0][7:0] pred;
  logic [SP_LANES-1:0][         7:0]      src;

  wv_me_subpel_filter u_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .span_valid_i (e_valid_q),
      .span_parity_i(e_parity_q),
      .span_t_i     (e_t_q),
      .span_i       (span),
      .stream_i     (stream_q),
      .sp_src_en_o  (sp_src_en_o),
      .sp_src_row_o (sp_src_row_o),
      .src_sp_row_i (src_sp_row_i),
      .pred_valid_o (pred_valid),
      .pred_parity_o(pred_parity),
      .pred_first_o (pred_first),
      .pred_last_o  (pred_last),
      .pred_o       (pred),
      .src_o        (src)
  );

  wv_me_subpel_cost u_cost (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .rate_i         (rate_i),
      .stream_i       (stream_q),
      .pred_valid_i   (pred_valid),
      .pred_parity_i  (pred_parity),
      .pred_first_i   (pred_first),
      .pred_last_i    (pred_last),
      .pred_i         (pred),
      .src_i          (src),
      .acc_done_o     (acc_done),
      .decide_busy_o  (decide_busy_q),
      .decide_parity_o(decide_parity_q),
      .decide_end_o   (decide_end),
      .start_square_i (job_square),
      .start_vec_o    (start_vec),
      .start_cost_o   (start_cost),
      .rd_square_i    (sp_result_base(rd_ref_i) + rd_square_i),
      .rd_vec_o       (rd_vec_o),
      .rd_cost_o      (rd_cost_o)
  );

  assign final_ref  = stream_q[decide_parity_q].job_ref;
  assign final_done = decide_end && stream_q[decide_parity_q].final_step;

endmodule : wv_me_subpel
