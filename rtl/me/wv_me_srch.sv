// =============================================================================
// wv_me_srch.sv : integer search of one reference for one SB
// =============================================================================

module wv_me_srch
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    input  logic       [           1:0]                phase_i,
    // frame
    input  logic       [     DIM_W-1:0]                width_i,
    input  logic       [     DIM_W-1:0]                height_i,
    input  logic       [    SB_COL_W:0]                strips_i,
    input  logic       [          10:0][         10:0] rate_i,
    // one search
    input  logic                                       start_i,
    input  logic                                       last_ref_i,
    input  logic       [  SB_COL_W-1:0]                sb_col_i,
    input  logic       [  SB_ROW_W-1:0]                sb_row_i,
    input  logic       [    SLOT_W-1:0]                slot_i,
    input  wv_me_vec_t [           2:0]                pred_i,
    input  logic       [           1:0]                preds_i,
    output logic                                       done_o,
    // window of the searched reference
    output logic                                       srch_win_luma_en_o,
    output logic       [           2:0][   SLOT_W-1:0] srch_win_luma_slot_o,
    output logic       [SLOT_ROW_W-1:0]                srch_win_luma_row_o,
    input  logic       [           2:0][ ROW_BITS-1:0] win_srch_luma_data_i,
    output logic                                       srch_win_dec_en_o,
    output logic       [           3:0][   SLOT_W-1:0] srch_win_dec_slot_o,
    output logic       [SLOT_ROW_W-3:0]                srch_win_dec_row_o,
    input  logic       [           3:0][ DEC_BITS-1:0] win_srch_dec_data_i,
    // source rows
    output logic                                       srch_src_en_o,
    output logic                                       srch_src_coarse_o,
    output logic       [PASS_ROW_W-1:0]                srch_src_row_o,
    input  logic       [ STRIP_PIX-1:0][          7:0] src_srch_a_i,
    input  logic       [ STRIP_PIX-1:0][          7:0] src_srch_b_i,
    // results
    input  logic       [  ME_IDX_W-1:0]                rd_idx_i,
    output logic                                       rd_valid_o,
    output logic       [ ME_COST_W-1:0]                rd_cost_o,
    output wv_me_vec_t                                 rd_vec_o,
    output logic       [ME_SQUARES-1:0][ME_COST_W-1:0] square_cost_o,
    output wv_me_vec_t [ME_SQUARES-1:0]                square_vec_o
);

  localparam int unsigned LANE_W = 9;
  localparam int unsigned DRAIN = 10;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_PASS,
    ST_ROWS,
    ST_DRAIN,
    ST_DONE
  } state_e;

  // ===========================================================================
  // Search state
  // ===========================================================================
  state_e                       state_q;
  logic                         fine_q;
  logic                         last_q;
  logic        [  SB_COL_W-1:0] k_q;
  logic        [  SB_ROW_W-1:0] r_q;
  logic        [    SLOT_W-1:0] slot_k_q;
  wv_me_vec_t  [           4:0] center_q;
  logic        [           2:0] centers_q;
  logic        [           2:0] center_idx_q;
  logic        [           2:0] pass_idx_q;
  logic        [PASS_ROW_W-1:0] t_q;
  logic        [           3:0] drain_q;
  wv_me_vec_t                   p0_q;
  wv_me_vec_t  [           2:0] pred_q;
  logic                         csel_busy;
  logic                         fsel_busy;
  wv_me_vec_t  [           4:0] coarse_vec;

  logic        [           2:0] pass_last;
  logic        [PASS_ROW_W-1:0] rows;
  logic signed [           7:0] dy_first;
  logic signed [           7:0] dx_first;
  logic        [           5:0] lanes;
  logic                         row_issue;

  always_comb begin
    if (fine_q) begin
      pass_last = last_q ? 3'd3 : 3'd1;
      rows      = PASS_ROW_W'(65);
      dy_first  = last_q ? -8'sd4 : -8'sd2;
      dx_first  = last_q ? -8'sd4 : -8'sd2;
      lanes     = last_q ? 6'd8 : 6'd4;
    end else begin
      pass_last = last_q ? 3'd7 : 3'd3;
      rows      = PASS_ROW_W'(17);
      dy_first  = last_q ? -8'sd8 : -8'sd4;
      dx_first  = last_q ? -8'sd16 : -8'sd4;
      lanes     = last_q ? 6'd32 : 6'd8;
    end
  end

  // Fine rows reach the luma RAMs in the next cycle, which must not be mode
  // decision's cycle of the port schedule
  assign row_issue = (state_q == ST_ROWS) && (!fine_q || (phase_i != PHASE_MD - 2'd1));

  // ===========================================================================
  // Pass setup, first cycle: origin of the pass
  // ===========================================================================
  wv_me_vec_t                center;
  wv_me_vec_t                pass_base;
  logic signed [COORD_W-1:0] x_origin_q;
  logic signed [COORD_W-1:0] y_origin_q;
  wv_me_pass_t               pass_q;

  // The center index never passes the last predictor or coarse vector. The
  // unused selects repeat the last entry, so that none leaves its array.
  wv_me_vec_t  [        3:0] pred_by_idx;
  wv_me_vec_t  [        7:0] center_by_idx;

  assign pred_by_idx   = {pred_q[2], pred_q};
  assign center_by_idx = {{3{center_q[4]}}, center_q};

  always_comb begin
    wv_me_vec_t coarse_center;
    coarse_center.row = (pred_by_idx[center_idx_q[1:0]].row + 8'sd2) >>> 2;
    coarse_center.col = (pred_by_idx[center_idx_q[1:0]].col + 8'sd2) >>> 2;
    center            = fine_q ? center_by_idx[center_idx_q] : coarse_center;
    pass_base.row     = center.row + dy_first + 8'(pass_idx_q << 1);
    pass_base.col     = center.col + dx_first;
  end


  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      pass_q.base  <= pass_base;
      pass_q.lanes <= lanes;
      if (fine_q) begin
        x_origin_q <= $signed(COORD_W'({k_q, 6'b0})) + COORD_W'(pass_base.col);
        y_origin_q <= $signed(COORD_W'({r_q, 6'b0})) + COORD_W'(pass_base.row);
      end else begin
        x_origin_q <= $signed(COORD_W'({k_q, 4'b0})) + COORD_W'(pass_base.col);
        y_origin_q <= $signed(COORD_W'({r_q, 4'b0})) + COORD_W'(pass_base.row);
      end
    end
  end

  // ===========================================================================
  // Pass setup, second cycle: strips, slots and clamp lanes
  // ===========================================================================
  // Fine spans cover three 64-pixel strips, coarse spans four 16-pixel ones.
  // Strips past the reach of the SB are never met by an unclamped lane, so
  // their positions repeat the nearest strip of the reach.
  typedef struct packed {
    logic [5:0]               shift;
    logic [LANE_W-1:0]        left_lanes;
    logic signed [LANE_W-1:0] right_lane;
    logic [1:0]               left_pos;
    logic [1:0]               right_pos;
    logic [5:0]               right_byte;
  } span_ctl_t;

  logic      [      2:0][SLOT_W-1:0] luma_slot_q;
  logic      [      3:0][SLOT_W-1:0] dec_slot_q;
  span_ctl_t                         span_ctl_q;

  logic      [DIM_W-1:0]             dec_width;
  logic      [DIM_W-1:0]             dec_height;
  assign dec_width  = (width_i + DIM_W'(3)) >> 2;
  assign dec_height = (height_i + DIM_W'(3)) >> 2;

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
      first_strip = fine_q ? (x_origin_q >>> 6) : (x_origin_q >>> 4);
      reach_lo    = $signed(COORD_W'(k_q)) - (last_q ? COORD_W'(LAST_REACH) : COORD_W'(ALT_REACH));
      reach_hi    = $signed(COORD_W'(k_q)) + (last_q ? COORD_W'(LAST_REACH) : COORD_W'(ALT_REACH));
      if (reach_lo < 0) reach_lo = 0;
      if (reach_hi > $signed(COORD_W'(strips_i)) - 1) reach_hi = $signed(COORD_W'(strips_i)) - 1;
      for (int pos = 0; pos < 4; pos++) begin
        logic signed [COORD_W-1:0] strip;
        logic signed [COORD_W-1:0] slot;
        strip = first_strip + COORD_W'(pos);
        if (strip < reach_lo) strip = reach_lo;
        if (strip > reach_hi) strip = reach_hi;
        slot = $signed(COORD_W'(slot_k_q)) + strip - $signed(COORD_W'(k_q));
        if (slot < 0) slot = slot + slots;
        if (slot >= slots) slot = slot - slots;
        if (pos < 3) luma_slot_q[pos] <= SLOT_W'(slot);
        dec_slot_q[pos] <= SLOT_W'(slot);
      end
      edge_col  = fine_q ? $signed(COORD_W'(width_i)) - 1 : $signed(COORD_W'(dec_width)) - 1;
      right     = edge_col - x_origin_q;
      right_pos = $signed(COORD_W'(strips_i)) - 1 - first_strip;
      if (right_pos < 0) right_pos = 0;
      if (right_pos > (fine_q ? 2 : 3)) right_pos = fine_q ? 2 : 3;
      span_ctl_q.shift <= fine_q ? x_origin_q[5:0] : {2'b0, x_origin_q[3:0]};
      span_ctl_q.left_lanes <= (x_origin_q < 0) ? LANE_W'(-x_origin_q) : '0;
      span_ctl_q.right_lane  <= (right > 255) ? LANE_W'(255) : (right < -256) ? LANE_W'(-256)
                                                                              : LANE_W'(right);
      span_ctl_q.left_pos <= (first_strip < 0) ? 2'(-first_strip) : 2'd0;
      span_ctl_q.right_pos <= 2'(right_pos);
      span_ctl_q.right_byte <= fine_q ? 6'(edge_col) : {2'b0, 4'(edge_col)};
    end
  end

  // ===========================================================================
  // Row requests
  // ===========================================================================
  logic                         req_valid_q;
  logic                         req_coarse_q;
  logic        [PASS_ROW_W-1:0] req_t_q;
  logic        [SLOT_ROW_W-1:0] req_row_q;
  wv_me_pass_t                  req_pass_q;
  span_ctl_t                    req_span_q;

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
      if (fine_q) begin
        top = $signed(COORD_W'({r_q, 6'b0})) -
            (last_q ? COORD_W'(LAST_MARGIN) : COORD_W'(ALT_MARGIN));
      end else begin
        top = $signed(COORD_W'({r_q, 4'b0})) -
            (last_q ? COORD_W'(LAST_MARGIN / 4) : COORD_W'(ALT_MARGIN / 4));
      end
      req_coarse_q <= !fine_q;
      req_t_q      <= t_q;
      req_row_q    <= slot_row(y, fine_q ? height_i : DIM_W'(dec_height), top);
      req_pass_q   <= pass_q;
      req_span_q   <= span_ctl_q;
    end
  end

  assign srch_win_luma_en_o   = req_valid_q && !req_coarse_q;
  assign srch_win_luma_slot_o = luma_slot_q;
  assign srch_win_luma_row_o  = req_row_q;
  assign srch_win_dec_en_o    = req_valid_q && req_coarse_q;
  assign srch_win_dec_slot_o  = dec_slot_q;
  assign srch_win_dec_row_o   = (SLOT_ROW_W - 2)'(req_row_q);

  // ===========================================================================
  // Span stages
  // ===========================================================================
  logic                                c_valid_q;
  logic                                c_coarse_q;
  logic        [  PASS_ROW_W-1:0]      c_t_q;
  wv_me_pass_t                         c_pass_q;
  span_ctl_t                           c_span_q;
  logic        [ 3*STRIP_PIX-1:0][7:0] c_luma_q;
  logic        [   4*DEC_PIX-1:0][7:0] c_dec_q;
  logic                                d_valid_q;
  logic                                d_coarse_q;
  logic        [  PASS_ROW_W-1:0]      d_t_q;
  wv_me_pass_t                         d_pass_q;
  span_ctl_t                           d_span_q;
  logic        [    SPAN_PIX-1:0][7:0] luma_span;
  logic        [DEC_SPAN_PIX-1:0][7:0] dec_span;
  logic        [    SPAN_PIX-1:0][7:0] span;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else if (clear_i) begin
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else begin
      c_valid_q <= req_valid_q;
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      c_coarse_q <= req_coarse_q;
      c_t_q      <= req_t_q;
      c_pass_q   <= req_pass_q;
      c_span_q   <= req_span_q;
    end
    if (c_valid_q) begin
      d_coarse_q <= c_coarse_q;
      d_t_q      <= c_t_q;
      d_pass_q   <= c_pass_q;
      d_span_q   <= c_span_q;
      if (c_coarse_q) begin
        c_dec_q <= win_srch_dec_data_i;
      end else begin
        c_luma_q <= win_srch_luma_data_i;
      end
    end
  end

  // c_luma_q and c_dec_q hold the strips of the row in stage D
  wv_me_span #(
      .POSITIONS(3),
      .STRIP    (STRIP_PIX),
      .OUT      (SPAN_PIX),
      .LANE_W   (LANE_W)
  ) u_luma_span (
      .clk_i       (clk_i),
      .valid_i     (d_valid_q && !d_coarse_q),
      .strips_i    (c_luma_q),
      .shift_i     (d_span_q.shift),
      .left_lanes_i(d_span_q.left_lanes),
      .left_pos_i  (d_span_q.left_pos),
      .right_lane_i(d_span_q.right_lane),
      .right_pos_i (d_span_q.right_pos),
      .right_byte_i(d_span_q.right_byte),
      .pairs_i     (1'b0),
      .span_o      (luma_span)
  );

  wv_me_span #(
      .POSITIONS(4),
      .STRIP    (DEC_PIX),
      .OUT      (DEC_SPAN_PIX),
      .LANE_W   (LANE_W)
  ) u_dec_span (
      .clk_i       (clk_i),
      .valid_i     (d_valid_q && d_coarse_q),
      .strips_i    (c_dec_q),
      .shift_i     (d_span_q.shift[3:0]),
      .left_lanes_i(d_span_q.left_lanes),
      .left_pos_i  (d_span_q.left_pos),
      .right_lane_i(d_span_q.right_lane),
      .right_pos_i (d_span_q.right_pos),
      .right_byte_i(d_span_q.right_byte[3:0]),
      .pairs_i     (1'b0),
      .span_o      (dec_span)
  );

  logic                         e_valid_q;
  logic                         e_coarse_q;
  logic        [PASS_ROW_W-1:0] e_t_q;
  wv_me_pass_t                  e_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else if (clear_i) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      e_coarse_q <= d_coarse_q;
      e_t_q      <= d_t_q;
      e_pass_q   <= d_pass_q;
    end
  end

  assign srch_src_en_o     = d_valid_q;
  assign srch_src_coarse_o = d_coarse_q;
  assign srch_src_row_o    = d_t_q;

  always_comb begin
    span = luma_span;
    if (e_coarse_q) begin
      span = '0;
      span[DEC_SPAN_PIX-1:0] = dec_span;
    end
  end

  // ===========================================================================
  // Differences and selection
  // ===========================================================================
  logic                                        ev_valid;
  logic                                        ev_coarse;
  logic                                        ev_group;
  logic        [         2:0]                  ev_block_row;
  wv_me_pass_t                                 ev_pass;
  logic        [GROUPS/2-1:0][BLOCK_SAD_W-1:0] ev_sad;
  logic                                        sel_start;

  assign sel_start = start_i && ((state_q == ST_IDLE) || (state_q == ST_DONE));

  wv_me_sad u_sad (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .srch_sad_valid_i   (e_valid_q),
      .srch_sad_coarse_i  (e_coarse_q),
      .srch_sad_row_i     (e_t_q),
      .srch_sad_pass_i    (e_pass_q),
      .srch_sad_span_i    (span),
      .srch_sad_src_a_i   (src_srch_a_i),
      .srch_sad_src_b_i   (src_srch_b_i),
      .sad_sel_valid_o    (ev_valid),
      .sad_sel_coarse_o   (ev_coarse),
      .sad_sel_group_o    (ev_group),
      .sad_sel_block_row_o(ev_block_row),
      .sad_sel_pass_o     (ev_pass),
      .sad_sel_sad_o      (ev_sad)
  );

  wv_me_csel u_csel (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .start_i            (sel_start),
      .p0_i               (p0_q),
      .rate_i             (rate_i),
      .sad_sel_valid_i    (ev_valid),
      .sad_sel_coarse_i   (ev_coarse),
      .sad_sel_group_i    (ev_group),
      .sad_sel_block_row_i(ev_block_row),
      .sad_sel_pass_i     (ev_pass),
      .sad_sel_sad_i      (ev_sad),
      .busy_o             (csel_busy),
      .best_vec_o         (coarse_vec)
  );

  wv_me_fsel u_fsel (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .start_i            (sel_start),
      .p0_i               (p0_q),
      .rate_i             (rate_i),
      .sad_sel_valid_i    (ev_valid),
      .sad_sel_coarse_i   (ev_coarse),
      .sad_sel_group_i    (ev_group),
      .sad_sel_block_row_i(ev_block_row),
      .sad_sel_pass_i     (ev_pass),
      .sad_sel_sad_i      (ev_sad),
      .busy_o             (fsel_busy),
      .rd_idx_i           (rd_idx_i),
      .rd_valid_o         (rd_valid_o),
      .rd_cost_o          (rd_cost_o),
      .rd_vec_o           (rd_vec_o),
      .square_cost_o      (square_cost_o),
      .square_vec_o       (square_vec_o)
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================
  logic last_row;
  logic last_pass;
  logic last_center;

  assign last_row    = (t_q == rows - 1'b1);
  assign last_pass   = (pass_idx_q == pass_last);
  assign last_center = (center_idx_q == centers_q - 1'b1);
  assign done_o      = (state_q == ST_DONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      fine_q       <= 1'b0;
      last_q       <= 1'b0;
      k_q          <= '0;
      r_q          <= '0;
      slot_k_q     <= '0;
      pred_q       <= '0;
      p0_q         <= '0;
      center_q     <= '0;
      centers_q    <= '0;
      center_idx_q <= '0;
      pass_idx_q   <= '0;
      t_q          <= '0;
      drain_q      <= '0;
    end else if (clear_i) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q      <= ST_SETUP;
            fine_q       <= 1'b0;
            last_q       <= last_ref_i;
            k_q          <= sb_col_i;
            r_q          <= sb_row_i;
            slot_k_q     <= slot_i;
            pred_q       <= pred_i;
            p0_q         <= pred_i[0];
            centers_q    <= last_ref_i ? 3'(preds_i) : 3'd1;
            center_idx_q <= '0;
            pass_idx_q   <= '0;
          end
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
            if (last_row) begin
              state_q <= ST_SETUP;
              if (!last_pass) begin
                pass_idx_q <= pass_idx_q + 1'b1;
              end else begin
                pass_idx_q <= '0;
                if (!last_center) begin
                  center_idx_q <= center_idx_q + 1'b1;
                end else begin
                  state_q <= ST_DRAIN;
                  drain_q <= '0;
                end
              end
            end
          end
        end
        ST_DRAIN: begin
          if (drain_q != 4'(DRAIN)) begin
            drain_q <= drain_q + 1'b1;
          end else if (!csel_busy && !fsel_busy) begin
            if (!fine_q) begin
              state_q      <= ST_SETUP;
              fine_q       <= 1'b1;
              center_q     <= coarse_vec;
              centers_q    <= 3'd5;
              center_idx_q <= '0;
            end else begin
              state_q <= ST_DONE;
            end
          end
        end
        ST_DONE: begin
          if (start_i) begin
            state_q      <= ST_SETUP;
            fine_q       <= 1'b0;
            last_q       <= last_ref_i;
            k_q          <= sb_col_i;
            r_q          <= sb_row_i;
            slot_k_q     <= slot_i;
            pred_q       <= pred_i;
            p0_q         <= pred_i[0];
            centers_q    <= last_ref_i ? 3'(preds_i) : 3'd1;
            center_idx_q <= '0;
            pass_idx_q   <= '0;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule : wv_me_srch
