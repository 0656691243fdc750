// =============================================================================
// wv_md_ctrl.sv : partition walk and block decisions
// =============================================================================

module wv_md_ctrl
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         stop_i,
    // SB from the sequencer
    input  logic                                         sb_start_i,
    output logic                                         walk_done_o,
    input  logic           [               SB_COL_W-1:0] sb_col_i,
    input  logic           [               SB_ROW_W-1:0] sb_row_i,
    input  logic           [               MI_COL_W-1:0] mi_cols_i,
    input  logic           [               MI_ROW_W-1:0] mi_rows_i,
    input  logic           [                        2:0] fixed_level_i,
    input  logic           [               QINDEX_W-1:0] qindex_i,
    input  logic           [               RDMULT_W-1:0] rdmult_i,
    // segments of the node
    output logic           [                        2:0] node_level_o,
    output logic           [                        5:0] node_z_o,
    output logic           [                        2:0] node_r_o,
    output logic           [                        2:0] node_c_o,
    input  logic                                         none_ok_i,
    input  logic           [             LF_LEVEL_W-1:0] lf_level_i,
    input  logic           [                        6:0] luma_w_i,
    input  logic           [                        6:0] luma_h_i,
    input  logic                                         have_top_sb_i,
    input  logic                                         have_left_sb_i,
    // candidate bank
    input  logic           [            CAND_BANK_W-1:0] cand_bank_i,
    output logic                                         cand_en_o,
    output logic           [CAND_BANK_W+CAND_ADDR_W-1:0] cand_addr_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the estimation costs are not used
    input  logic           [                 CAND_W-1:0] cand_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // output bank
    output logic                                         item_wr_o,
    output logic           [            ITEM_ADDR_W-1:0] item_addr_o,
    output logic           [                 ITEM_W-1:0] item_data_o,
    output logic                                         lfi_wr_o,
    output logic           [                        2:0] lfi_row_o,
    output logic           [                        2:0] lfi_col_o,
    output logic           [                        3:0] lfi_span_o,
    output wv_lf_mi_t                                    lfi_data_o,
    // context line buffer
    input  logic                                         ctx_capture_i,
    output wv_md_ctx_row_t                               lb_ctx_wdata_o,
    input  wv_md_ctx_row_t                               lb_ctx_rdata_i,
    // transform block engine
    output logic                                         txb_valid_o,
    input  logic                                         txb_ready_i,
    output wv_md_txb_t                                   txb_o,
    input  logic                                         res_valid_i,
    input  logic           [                  SSE_W-1:0] res_sse_i,
    input  logic           [                  EOB_W-1:0] res_eob_i,
    input  logic           [              TQ_RATE_W-1:0] res_rate_i,
    output logic                                         restore_o,
    output logic                                         commit_o,
    // cost table
    output logic                                         cost_en_o,
    output logic           [            COST_ADDR_W-1:0] cost_addr_o,
    input  logic           [                 COST_W-1:0] cost_i
);

  // ===========================================================================
  // States
  // ===========================================================================
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_NODE,
    ST_CAND,
    ST_ISSUE,
    ST_WAIT_RES,
    ST_PASS_END,
    ST_ROUND,
    ST_DECIDE,
    ST_COMMIT,
    ST_BLOCK_END,
    ST_ADVANCE,
    ST_END
  } wv_md_state_e;

  wv_md_state_e       state_q;

  // ===========================================================================
  // Walker state
  // ===========================================================================
  logic         [5:0] z_q;  // 8x8 Morton index inside the SB
  logic         [2:0] level_q;  // 0 for 64x64 .. 3 for 8x8
  logic         [2:0] node_r;
  logic         [2:0] node_c;
  logic               node_inside;
  logic               has_rows;
  logic               has_cols;
  logic               node_none;
  logic               node_split4;
  logic         [6:0] next_z;
  logic         [2:0] next_level;
  logic               block_is4x4_q;
  logic         [2:0] block_level_q;

  wv_md_walk u_walk (
      .sb_col_i     (sb_col_i),
      .sb_row_i     (sb_row_i),
      .mi_cols_i    (mi_cols_i),
      .mi_rows_i    (mi_rows_i),
      .z_i          (z_q),
      .level_i      (level_q),
      .node_r_o     (node_r),
      .node_c_o     (node_c),
      .node_inside_o(node_inside),
      .has_rows_o   (has_rows),
      .has_cols_o   (has_cols),
      .next_z_o     (next_z),
      .next_level_o (next_level)
  );

  assign node_none    = (level_q >= fixed_level_i) && has_rows && has_cols && none_ok_i;
  assign node_split4  = (level_q == 3'd3) && !node_none;

  assign node_level_o = level_q;
  assign node_z_o     = z_q;
  assign node_r_o     = node_r;
  assign node_c_o     = node_c;

  // ===========================================================================
  // Block state
  // ===========================================================================
  logic [3:0][3:0][3:0] ycand_q;  // [sub][candidate], entry 3 takes the winner
  logic [3:0][3:0] uvcand_q;
  logic [3:0][3:0] ywin_q;
  logic [3:0][1:0] ybest_q;  // winning candidate index of each sub-block
  logic [1:0] uvbest_q;
  logic [3:0] uvwin_q;
  logic [1:0] pass_q;  // candidate 0..2, 3 for the final pass
  logic chroma_q;  // passes over U and V
  logic [1:0] sub_q;  // 4x4 sub-block of a BLOCK_4X4
  logic [1:0] txb_idx_q;
  logic [SSE_W+1:0] sse_acc_q;
  logic [RATE_W-1:0] rate_acc_q;
  logic decide_chroma_q;  // the next choice is the UV mode's
  logic [3:0] pass_nz_q;
  logic any_nz_q;
  logic [ITEM_ADDR_W-1:0] item_ptr_q;
  logic [ITEM_ADDR_W-1:0] block_item_q;
  logic [2:0] cand_cnt_q;

  wv_tx_size_e luma_tx;
  wv_bsize_e bsize;
  logic [3:0] block_span;
  logic [2:0] txb_last;
  wv_md_txb_t txb;  // command being issued
  /* verilator lint_off UNUSEDSIGNAL */  // only position, size, type and plane of a result are used
  wv_md_txb_t res_txb;  // command of the result being taken
  /* verilator lint_on UNUSEDSIGNAL */
  logic txb_inside;

  // ===========================================================================
  // Rounds
  // ===========================================================================
  // Blocks below 64x64 have one transform block per plane and candidate, so
  // every candidate of a round is independent. An evaluation round issues
  // the three luma candidates (and, with the first sub-block, the three U
  // and V pairs) back to back. The final round issues the winners. Only the
  // final round writes the working edges, which therefore equal the
  // committed ones during evaluation.
  logic pass_first_q;
  logic round_final_q;
  logic [3:0] issue_idx_q;
  logic [3:0] collect_idx_q;
  logic [3:0] round_count;
  logic [1:0] last_sub;
  /* verilator lint_off UNUSEDSIGNAL */  // entry 3 pads the index range
  logic [3:0][SSE_W+1:0] dist_y_q;
  logic [3:0][SSE_W+1:0] dist_uv_q;
  logic [3:0][RATE_W-1:0] rate_y_q;
  logic [3:0][RATE_W-1:0] rate_uv_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic round_flow;

  wv_md_cmd u_cmd (
      .node_r_i     (node_r),
      .node_c_i     (node_c),
      .is4x4_i      (block_is4x4_q),
      .level_i      (block_level_q),
      .chroma_i     (chroma_q),
      .pass_i       (pass_q),
      .sub_i        (sub_q),
      .txb_idx_i    (txb_idx_q),
      .round_i      (state_q == ST_ROUND),
      .round_final_i(round_final_q),
      .issue_idx_i  (issue_idx_q),
      .collect_idx_i(collect_idx_q),
      .ycand_i      (ycand_q),
      .uvcand_i     (uvcand_q),
      .qindex_i     (qindex_i),
      .ybest_i      (ybest_q),
      .uvbest_i     (uvbest_q),
      .luma_w_i     (luma_w_i),
      .luma_h_i     (luma_h_i),
      .luma_tx_o    (luma_tx),
      .bsize_o      (bsize),
      .block_span_o (block_span),
      .txb_last_o   (txb_last),
      .last_sub_o   (last_sub),
      .round_flow_o (round_flow),
      .round_count_o(round_count),
      .txb_o        (txb),
      .res_txb_o    (res_txb),
      .txb_inside_o (txb_inside)
  );

  // The first transform block of a 64x64 pass sees the committed nonzero
  // flags, and the others see those of the earlier blocks of the same pass.
  logic cmd_nz_above;
  logic cmd_nz_left;
  logic cmd_internal;
  logic nz_above_bit;
  logic nz_left_bit;

  assign cmd_internal = !round_flow && !chroma_q;
  assign nz_above_bit = (cmd_internal && txb_idx_q[1]) ? pass_nz_q[{1'b0, txb_idx_q[0]}] : cmd_nz_above;
  assign nz_left_bit  = (cmd_internal && txb_idx_q[0]) ? pass_nz_q[{txb_idx_q[1], 1'b0}] : cmd_nz_left;

  always_comb begin
    txb_o        = txb;
    txb_o.nz_ctx = 2'(nz_above_bit) + 2'(nz_left_bit);
  end
  assign txb_valid_o = ((state_q == ST_ISSUE) && !pass_first_q && txb_inside)
                       || ((state_q == ST_ROUND) && (issue_idx_q < round_count)
                           && !(round_final_q && decide_chroma_q && (issue_idx_q != '0)));

  // ===========================================================================
  // Contexts
  // ===========================================================================
  logic            above_bit;
  logic            left_bit;
  logic [1:0]      skip_ctx;
  logic [3:0][3:0] above_modes;
  logic [3:0][3:0] left_modes;
  logic [1:0]      nz_ctx;
  logic            nz_write;
  logic [3:0]      txb_x4;
  logic [3:0]      txb_y4;

  assign txb_x4 = 4'(res_txb.x >> 2);
  assign txb_y4 = 4'(res_txb.y >> 2);
  assign nz_write  = res_valid_i && (((state_q == ST_WAIT_RES) && (pass_q == 2'd3))
                                     || ((state_q == ST_ROUND) && round_final_q));

  wv_md_ctx u_ctx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .capture_i     (ctx_capture_i),
      .row_i         (lb_ctx_rdata_i),
      .load_i        (sb_start_i),
      .have_top_sb_i (have_top_sb_i),
      .have_left_sb_i(have_left_sb_i),
      .row_o         (lb_ctx_wdata_o),
      .node_r_i      (node_r),
      .node_c_i      (node_c),
      .level_i       (level_q[1:0]),
      .above_bit_o   (above_bit),
      .left_bit_o    (left_bit),
      .block_end_i   (state_q == ST_BLOCK_END),
      .block_span_i  (block_span),
      .part_value_i  (part_ctx_value(block_is4x4_q ? 3'd4 : block_level_q)),
      .skip_i        (!any_nz_q),
      .is4x4_i       (block_is4x4_q),
      .ywin_i        (ywin_q),
      .skip_ctx_o    (skip_ctx),
      .above_modes_o (above_modes),
      .left_modes_o  (left_modes),
      .nz_write_i    (nz_write),
      .nz_value_i    (res_eob_i != '0),
      .plane_i       (res_txb.plane),
      .x4_i          (txb_x4),
      .y4_i          (txb_y4),
      .n4_i          (4'd1 << res_txb.tx_size),
      .luma_w_i      (luma_w_i),
      .luma_h_i      (luma_h_i),
      .nz_ctx_o      (nz_ctx),
      .cmd_plane_i   (txb.plane),
      .cmd_x4_i      (4'(txb.x >> 2)),
      .cmd_y4_i      (4'(txb.y >> 2)),
      .cmd_n4_i      (4'd1 << txb.tx_size),
      .cmd_nz_above_o(cmd_nz_above),
      .cmd_nz_left_o (cmd_nz_left)
  );

  // ===========================================================================
  // Items
  // ===========================================================================
  wv_md_item u_item (
      .node_r_i     (node_r),
      .node_c_i     (node_c),
      .level_i      (level_q[1:0]),
      .partition_i  (node_none ? PARTITION_NONE : PARTITION_SPLIT),
      .has_rows_i   (has_rows),
      .has_cols_i   (has_cols),
      .above_bit_i  (above_bit),
      .left_bit_i   (left_bit),
      .bsize_i      (bsize),
      .skip_i       (!any_nz_q),
      .skip_ctx_i   (skip_ctx),
      .tx_size_i    (luma_tx),
      .uv_mode_i    (uvwin_q),
      .sub_mode_i   (block_is4x4_q ? ywin_q : {4{ywin_q[0]}}),
      .above_modes_i(above_modes),
      .left_modes_i (left_modes),
      .txb_row4_i   (txb_y4),
      .txb_col4_i   (txb_x4),
      .txb_plane_i  (res_txb.plane),
      .txb_tx_size_i(res_txb.tx_size),
      .txb_tx_type_i(res_txb.tx_type),
      .txb_nz_ctx_i (nz_ctx),
      .txb_eob_i    (res_eob_i),
      .part_wr_i    ((state_q == ST_NODE) && node_inside),
      .block_wr_i   (state_q == ST_BLOCK_END),
      .txb_wr_i     (nz_write),
      .end_wr_i     (state_q == ST_END),
      .item_ptr_i   (item_ptr_q),
      .block_item_i (block_item_q),
      .item_wr_o    (item_wr_o),
      .item_addr_o  (item_addr_o),
      .item_data_o  (item_data_o)
  );

  // ===========================================================================
  // Candidate reads
  // ===========================================================================
  // The last read of a BLOCK_4X4 (and the second of any other block) takes
  // the chroma entry of the block, which for BLOCK_4X4 is the 8x8 entry.
  assign cand_en_o = (state_q == ST_CAND) && (cand_cnt_q <= (block_is4x4_q ? 3'd4 : 3'd1));
  assign cand_addr_o = {
    cand_bank_i, cand_read_addr(block_level_q, block_is4x4_q, node_r, node_c, cand_cnt_q)
  };

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  logic              last_txb;
  logic              pass_done;
  logic [ SSE_W+1:0] sse_total;
  logic [RATE_W-1:0] rate_total;

  // A pass ends on its last result, or on its last transform block when
  // that one lies outside the frame.
  assign last_txb = (3'(txb_idx_q) == txb_last);
  assign pass_done   = last_txb && (((state_q == ST_WAIT_RES) && res_valid_i)
                                    || ((state_q == ST_ISSUE) && !pass_first_q && !txb_inside));
  assign sse_total   = sse_acc_q + (((state_q == ST_WAIT_RES) && res_valid_i) ? (SSE_W + 2)'(res_sse_i) : '0);
  assign rate_total  = rate_acc_q + (((state_q == ST_WAIT_RES) && res_valid_i) ? RATE_W'(res_rate_i) : '0);

  // ===========================================================================
  // Rate-distortion choice
  // ===========================================================================
  // Mode costs are fetched while a round or the first pass runs. The UV
  // costs are fetched for every Y candidate, because the UV mode is coded
  // after the Y mode of position 3.
  logic                   fetch_pending_q;
  logic                   decide_issued_q;
  logic                   fetch;
  logic                   fetch_busy;
  logic                   decide;
  logic                   decide_done;
  logic [            1:0] decide_best;
  logic [            6:0] ymode_ctx;
  logic [COST_ADDR_W-1:0] ymode_base;

  assign fetch = ((state_q == ST_ROUND) && fetch_pending_q && !round_final_q)
                 || ((state_q == ST_ISSUE) && pass_first_q && (pass_q == 2'd0) && !chroma_q && !round_flow);
  assign ymode_ctx = 7'(above_modes[sub_q]) * 7'd10 + 7'(left_modes[sub_q]);
  assign ymode_base = COST_ADDR_W'(COST_Y_MODE) + COST_ADDR_W'({ymode_ctx, 4'b0000});
  // The Y choice of a round starts with the round's last result, which is
  // forwarded when it is Y candidate 2.
  logic                   round_last;
  logic                   decide_early;
  logic [2:0][ SSE_W+1:0] decide_dist;
  logic [2:0][RATE_W-1:0] decide_rate;

  assign round_last = (state_q == ST_ROUND) && !round_final_q && res_valid_i
                      && (collect_idx_q + 1'b1 == round_count);
  assign decide_early = round_last && !decide_chroma_q;
  assign decide = (decide_early || (state_q == ST_DECIDE)
                   || ((state_q == ST_ROUND) && round_final_q && decide_chroma_q))
                  && !decide_issued_q && !fetch_busy;

  always_comb begin
    decide_dist = decide_chroma_q ? dist_uv_q[2:0] : dist_y_q[2:0];
    decide_rate = decide_chroma_q ? rate_uv_q[2:0] : rate_y_q[2:0];
    if (decide_early && (collect_idx_q == 4'd2)) begin
      decide_dist[2] = (SSE_W + 2)'(res_sse_i);
      decide_rate[2] = RATE_W'(res_rate_i);
    end
  end

  wv_md_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (stop_i),
      .rdmult_i       (rdmult_i),
      .fetch_i        (fetch),
      .fetch_ybase_i  (ymode_base),
      .fetch_ymodes_i (ycand_q[sub_q][2:0]),
      .fetch_uv_i     (sub_q == last_sub),
      .fetch_uvmodes_i(uvcand_q[2:0]),
      .fetch_busy_o   (fetch_busy),
      .cost_en_o      (cost_en_o),
      .cost_addr_o    (cost_addr_o),
      .cost_i         (cost_i),
      .decide_i       (decide),
      .decide_chroma_i(decide_chroma_q),
      .decide_row_i   (ybest_q[sub_q]),
      .dist_i         (decide_dist),
      .rate_i         (decide_rate),
      .done_o         (decide_done),
      .best_o         (decide_best)
  );

  assign restore_o = (state_q == ST_ISSUE) && pass_first_q;
  assign commit_o = (state_q == ST_PASS_END) || (state_q == ST_COMMIT);
  assign walk_done_o = (state_q == ST_END);

  assign lfi_wr_o = (state_q == ST_BLOCK_END);
  assign lfi_row_o = node_r;
  assign lfi_col_o = node_c;
  assign lfi_span_o = block_span;
  assign lfi_data_o.level = lf_level_i;
  assign lfi_data_o.skip_inter = 1'b0;
  assign lfi_data_o.tx_size = luma_tx;
  assign lfi_data_o.bsize = bsize;
  assign lfi_data_o.ref_frame = REF_INTRA;
  assign lfi_data_o.mv = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      z_q             <= '0;
      level_q         <= '0;
      block_is4x4_q   <= 1'b0;
      block_level_q   <= '0;
      pass_q          <= '0;
      chroma_q        <= 1'b0;
      sub_q           <= '0;
      txb_idx_q       <= '0;
      sse_acc_q       <= '0;
      rate_acc_q      <= '0;
      pass_nz_q       <= '0;
      rate_y_q        <= '0;
      rate_uv_q       <= '0;
      fetch_pending_q <= 1'b0;
      decide_issued_q <= 1'b0;
      decide_chroma_q <= 1'b0;
      any_nz_q        <= 1'b0;
      pass_first_q    <= 1'b0;
      round_final_q   <= 1'b0;
      issue_idx_q     <= '0;
      collect_idx_q   <= '0;
      dist_y_q        <= '0;
      dist_uv_q       <= '0;
      item_ptr_q      <= '0;
      block_item_q    <= '0;
      cand_cnt_q      <= '0;
      ycand_q         <= '0;
      uvcand_q        <= '0;
      ywin_q          <= '0;
      ybest_q         <= '0;
      uvbest_q        <= '0;
      uvwin_q         <= '0;
    end else if (stop_i) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (sb_start_i) begin
            z_q        <= '0;
            level_q    <= '0;
            item_ptr_q <= '0;
            state_q    <= ST_NODE;
          end
        end

        ST_NODE: begin
          if (!node_inside) begin
            state_q <= ST_ADVANCE;
          end else begin
            item_ptr_q <= item_ptr_q + 1'b1;
            if (node_none || node_split4) begin
              block_is4x4_q <= node_split4;
              block_level_q <= level_q;
              cand_cnt_q    <= '0;
              state_q       <= ST_CAND;
            end else begin
              level_q <= level_q + 1'b1;
            end
          end
        end

        ST_CAND: begin
          cand_cnt_q <= cand_cnt_q + 1'b1;
          if (cand_cnt_q != '0) begin
            if (block_is4x4_q ? (cand_cnt_q == 3'd5) : (cand_cnt_q == 3'd2)) begin
              uvcand_q[2:0] <= cand_modes(cand_data_i);
            end else begin
              ycand_q[2'(cand_cnt_q-1'b1)][2:0] <= cand_modes(cand_data_i);
            end
          end
          if (block_is4x4_q ? (cand_cnt_q == 3'd5) : (cand_cnt_q == 3'd2)) begin
            block_item_q    <= item_ptr_q;
            item_ptr_q      <= item_ptr_q + 1'b1;
            pass_q          <= '0;
            chroma_q        <= 1'b0;
            sub_q           <= '0;
            any_nz_q        <= 1'b0;
            txb_idx_q       <= '0;
            sse_acc_q       <= '0;
            rate_acc_q      <= '0;
            pass_nz_q       <= '0;
            pass_first_q    <= 1'b1;
            round_final_q   <= 1'b0;
            issue_idx_q     <= '0;
            collect_idx_q   <= '0;
            fetch_pending_q <= round_flow;
            decide_chroma_q <= 1'b0;
            decide_issued_q <= 1'b0;
            state_q         <= round_flow ? ST_ROUND : ST_ISSUE;
          end
        end

        ST_ROUND: begin
          if (fetch) begin
            fetch_pending_q <= 1'b0;
          end
          if (txb_valid_o && txb_ready_i) begin
            issue_idx_q <= issue_idx_q + 1'b1;
          end
          if (res_valid_i) begin
            collect_idx_q <= collect_idx_q + 1'b1;
            if (round_final_q) begin
              item_ptr_q <= item_ptr_q + 1'b1;
              if (res_eob_i != '0) begin
                any_nz_q <= 1'b1;
              end
            end else if (collect_idx_q < 4'd3) begin
              dist_y_q[2'(collect_idx_q)] <= (SSE_W + 2)'(res_sse_i);
              rate_y_q[2'(collect_idx_q)] <= RATE_W'(res_rate_i);
            end else if (collect_idx_q < 4'd6) begin
              dist_uv_q[2'(collect_idx_q-4'd3)] <= (SSE_W + 2)'(res_sse_i);
              rate_uv_q[2'(collect_idx_q-4'd3)] <= RATE_W'(res_rate_i);
            end else begin
              dist_uv_q[2'(collect_idx_q-4'd6)] <= dist_uv_q[2'(collect_idx_q-4'd6)] + (SSE_W + 2)'(res_sse_i);
              rate_uv_q[2'(collect_idx_q-4'd6)] <= rate_uv_q[2'(collect_idx_q-4'd6)] + RATE_W'(res_rate_i);
            end
            if (collect_idx_q + 1'b1 == round_count) begin
              state_q <= round_final_q ? ST_COMMIT : ST_DECIDE;
            end
          end
        end

        // Y first, then UV after the last sub-block of a round, or the plane
        // of the passes just finished
        ST_DECIDE: begin
          if (decide_done) begin
            if (!round_flow) begin
              pass_q  <= 2'd3;
              state_q <= ST_ISSUE;
            end else begin
              round_final_q <= 1'b1;
              issue_idx_q   <= '0;
              collect_idx_q <= '0;
              state_q       <= ST_ROUND;
            end
          end
        end

        ST_COMMIT: begin
          round_final_q <= 1'b0;
          issue_idx_q   <= '0;
          collect_idx_q <= '0;
          if (sub_q == last_sub) begin
            state_q <= ST_BLOCK_END;
          end else begin
            sub_q           <= sub_q + 1'b1;
            fetch_pending_q <= 1'b1;
            state_q         <= ST_ROUND;
          end
        end

        // The first cycle of a pass restores the working edges, which the
        // next command gathers from.
        ST_ISSUE: begin
          if (pass_first_q) begin
            pass_first_q <= 1'b0;
          end else if (txb_inside && txb_ready_i) begin
            state_q <= ST_WAIT_RES;
          end else if (!txb_inside && !last_txb) begin
            txb_idx_q <= txb_idx_q + 1'b1;
          end
        end

        ST_WAIT_RES: begin
          if (res_valid_i) begin
            sse_acc_q <= sse_total;
            rate_acc_q <= rate_total;
            pass_nz_q[txb_idx_q] <= (res_eob_i != '0);
            if (pass_q == 2'd3) begin
              item_ptr_q <= item_ptr_q + 1'b1;
              if (res_eob_i != '0) begin
                any_nz_q <= 1'b1;
              end
            end
            if (!last_txb) begin
              txb_idx_q <= txb_idx_q + 1'b1;
              state_q   <= ST_ISSUE;
            end
          end
        end

        // Commit of the final pass
        ST_PASS_END: begin
          pass_q       <= '0;
          txb_idx_q    <= '0;
          sse_acc_q    <= '0;
          rate_acc_q   <= '0;
          pass_nz_q    <= '0;
          pass_first_q <= 1'b1;
          state_q      <= ST_ISSUE;
          if (chroma_q) begin
            state_q <= ST_BLOCK_END;
          end else if (block_is4x4_q && sub_q != 2'd3) begin
            sub_q <= sub_q + 1'b1;
          end else begin
            chroma_q <= 1'b1;
          end
        end

        ST_BLOCK_END: begin
          if (!any_nz_q) begin
            item_ptr_q <= block_item_q + 1'b1;
          end
          state_q <= ST_ADVANCE;
        end

        ST_ADVANCE: begin
          if (next_z == 7'd64) begin
            state_q <= ST_END;
          end else begin
            z_q     <= 6'(next_z);
            level_q <= next_level;
            state_q <= ST_NODE;
          end
        end

        // The SB's end item is written here
        ST_END: state_q <= ST_IDLE;

        default: state_q <= ST_IDLE;
      endcase

      // Choices, Y then UV. The UV choice of a round runs while the final
      // round issues its Y winner, so only its UV commands wait for it.
      if (decide) begin
        decide_issued_q <= 1'b1;
      end
      if (decide_done) begin
        decide_issued_q <= 1'b0;
        if (decide_chroma_q) begin
          uvbest_q        <= decide_best;
          uvwin_q         <= uvcand_q[decide_best];
          uvcand_q[3]     <= uvcand_q[decide_best];
          decide_chroma_q <= 1'b0;
        end else begin
          ybest_q[sub_q]    <= decide_best;
          ywin_q[sub_q]     <= ycand_q[sub_q][decide_best];
          ycand_q[sub_q][3] <= ycand_q[sub_q][decide_best];
          if (round_flow && (sub_q == last_sub)) begin
            decide_chroma_q <= 1'b1;
          end
        end
      end

      // Pass end, in the cycle of the last result
      if (pass_done) begin
        txb_idx_q    <= '0;
        sse_acc_q    <= '0;
        rate_acc_q   <= '0;
        pass_nz_q    <= '0;
        pass_first_q <= 1'b1;
        if (pass_q == 2'd3) begin
          state_q <= ST_PASS_END;
        end else begin
          if (chroma_q) begin
            dist_uv_q[pass_q] <= sse_total;
            rate_uv_q[pass_q] <= rate_total;
          end else begin
            dist_y_q[pass_q] <= sse_total;
            rate_y_q[pass_q] <= rate_total;
          end
          if (pass_q == 2'd2) begin
            decide_chroma_q <= chroma_q;
            state_q         <= ST_DECIDE;
          end else begin
            pass_q  <= pass_q + 1'b1;
            state_q <= ST_ISSUE;
          end
        end
      end
    end
  end

endmodule : wv_md_ctrl
