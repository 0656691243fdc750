// =============================================================================
// wv_md_srch.sv : search and coding walks of the partition tree
// =============================================================================

module wv_md_srch
  import wv_pkg::*;
  import wv_quant_pkg::*;
  import wv_md_pkg::*;
  import wv_md_inter_pkg::*;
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
    input  logic           [               QINDEX_W-1:0] qindex_i,
    input  logic           [             LF_LEVEL_W-1:0] lf_level_i,
    input  logic           [                        6:0] luma_w_i,
    input  logic           [                        6:0] luma_h_i,
    input  logic                                         have_top_sb_i,
    input  logic                                         have_left_sb_i,
    input  logic                                         prune_en_i,
    input  logic                                         guard_en_i,
    input  logic           [                       15:0] guard_limit_i,
    // segments of the node and the block
    output logic           [                        2:0] node_level_o,
    output logic           [                        5:0] node_z_o,
    output logic           [                        2:0] node_r_o,
    output logic           [                        2:0] node_c_o,
    output logic           [                        2:0] block_r_o,
    output logic           [                        2:0] block_c_o,
    input  logic                                         none_ok_i,
    input  logic                                         horz_ok_i,
    input  logic                                         vert_ok_i,
    input  logic           [               RDMULT_W-1:0] part_rdmult_i,
    input  logic           [               RDMULT_W-1:0] rdmult_i,
    input  logic           [                        4:0] satd_lambda_i,
    // candidate bank
    input  logic           [            CAND_BANK_W-1:0] cand_bank_i,
    output logic                                         cand_en_o,
    output logic           [CAND_BANK_W+CAND_ADDR_W-1:0] cand_addr_o,
    input  logic           [                 CAND_W-1:0] cand_data_i,
    // output bank
    output logic                                         item_wr_o,
    output logic           [            ITEM_ADDR_W-1:0] item_addr_o,
    output logic           [                 ITEM_W-1:0] item_data_o,
    output logic                                         lfi_wr_o,
    output logic           [                        2:0] lfi_row_o,
    output logic           [                        2:0] lfi_col_o,
    output logic           [                        3:0] lfi_span_w_o,
    output logic           [                        3:0] lfi_span_h_o,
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
    output logic                                         commit_o,
    output wv_md_copy_t                                  copy_o,
    // cost table
    output logic                                         cost_en_o,
    output logic           [            COST_ADDR_W-1:0] cost_addr_o,
    input  logic           [                 COST_W-1:0] cost_i,
    // inter first tier of the block engine
    input  wv_md_inter_rsp_t                             md_blk_inter_i,
    output wv_md_inter_req_t                             blk_md_inter_o
);

  // ===========================================================================
  // States
  // ===========================================================================
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_NODE,
    ST_SELECT,
    ST_RESTORE,
    ST_PUSH,
    ST_BLOCK,
    ST_BLOCK_WAIT,
    ST_OPT_END,
    ST_NODE_END,
    ST_NEXT,
    ST_CODE_START,
    ST_COMMIT,
    ST_END
  } wv_md_srch_state_e;

  wv_md_srch_state_e                               state_q;
  logic                                            code_q;  // coding walk of the chosen tree

  // ===========================================================================
  // Node stack, one entry a level
  // ===========================================================================
  logic          [          2:0]               level_q;
  logic          [          5:0]               z_q;  // Morton index of the node's first 8x8
  logic          [          1:0]               block_idx_q;
  logic          [   LEVELS-1:0][         1:0] step_q;
  wv_partition_e [   LEVELS-1:0]               opt_q;
  logic          [   LEVELS-1:0]               tried_q;
  logic          [   LEVELS-1:0]               best_valid_q;
  logic          [   LEVELS-1:0]               best_last_q;
  wv_partition_e [   LEVELS-1:0]               best_opt_q;
  logic          [   LEVELS-1:0][COST_J_W-1:0] best_cost_q;
  logic          [   LEVELS-1:0][COST_J_W-1:0] cur_cost_q;
  logic          [   LEVELS-1:0][ UNITS_W-1:0] cur_units_q;
  logic          [   LEVELS-1:0][COST_J_W-1:0] none_cost_q;
  logic          [   LEVELS-1:0][COST_J_W-1:0] split_cost_q;
  logic          [   LEVELS-1:0]               split_valid_q;
  logic          [   LEVELS-1:0]               none_skip_q;
  logic          [   LEVELS-1:0]               none_below_q;  // scaled NONE cost below SPLIT's
  logic          [   LEVELS-1:0][ UNITS_W-1:0] allow_q;
  logic          [   LEVELS-1:0][ UNITS_W-1:0] spent_q;
  logic          [   LEVELS-1:0]               closed_q;
  logic          [   LEVELS-1:0][ UNITS_W-1:0] split_allow_q;
  logic          [   LEVELS-1:0][ UNITS_W-1:0] child_spent_q;
  logic          [   LEVELS-1:0][         2:0] child_left_q;
  logic          [   LEVELS-1:0]               part_above_q;
  logic          [   LEVELS-1:0]               part_left_q;
  wv_partition_e [DECISIONS-1:0]               decision_q;

  // ===========================================================================
  // Node geometry
  // ===========================================================================
  logic          [          2:0]               node_r;
  logic          [          2:0]               node_c;
  logic                                        node_inside;
  logic                                        has_rows;
  logic                                        has_cols;
  logic          [          2:0]               next_level;
  logic          [          6:0]               next_z;
  logic          [          1:0]               level;
  logic          [          1:0]               parent;
  logic          [          6:0]               decision_index;
  wv_partition_e                               decided;

  assign level  = level_q[1:0];
  assign parent = level - 2'd1;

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

  always_comb begin
    unique case (level)
      2'd0:    decision_index = 7'd0;
      2'd1:    decision_index = 7'd1 + 7'(z_q[5:4]);
      2'd2:    decision_index = 7'd5 + 7'(z_q[5:2]);
      default: decision_index = 7'd21 + 7'(z_q);
    endcase
  end

  // The read takes each level's decisions apart, so that no index sum
  // precedes the select.
  wv_partition_e [ 3:0] decision_32;
  wv_partition_e [15:0] decision_16;
  wv_partition_e [63:0] decision_8;

  assign decision_32 = decision_q[4:1];
  assign decision_16 = decision_q[20:5];
  assign decision_8  = decision_q[84:21];

  always_comb begin
    unique case (level)
      2'd0:    decided = decision_q[0];
      2'd1:    decided = decision_32[z_q[5:4]];
      2'd2:    decided = decision_16[z_q[5:2]];
      default: decided = decision_8[z_q];
    endcase
  end

  // ===========================================================================
  // Options of the node
  // ===========================================================================
  wv_partition_e                                option;
  logic                                         legal;
  logic                                         leaf;
  logic                                         second;
  logic          [    UNITS_W-1:0]              first_units;
  logic          [            3:0][UNITS_W-1:0] option_units;
  wv_md_shape_t                                 shape;
  logic          [BLK_UNITS_W-1:0]              block_units;

  wv_md_node u_node (
      .level_i       (level_q),
      .node_r_i      (node_r),
      .node_c_i      (node_c),
      .has_rows_i    (has_rows),
      .has_cols_i    (has_cols),
      .luma_w_i      (luma_w_i),
      .luma_h_i      (luma_h_i),
      .none_ok_i     (none_ok_i),
      .horz_ok_i     (horz_ok_i),
      .vert_ok_i     (vert_ok_i),
      .step_i        (step_q[level]),
      .code_i        (code_q),
      .decided_i     (decided),
      .option_o      (option),
      .legal_o       (legal),
      .leaf_o        (leaf),
      .second_o      (second),
      .first_units_o (first_units),
      .option_units_o(option_units),
      .run_option_i  (opt_q[level]),
      .block_index_i (block_idx_q[0]),
      .shape_o       (shape),
      .shape_units_o (block_units)
  );

  assign node_level_o = level_q;
  assign node_z_o     = z_q;
  assign node_r_o     = node_r;
  assign node_c_o     = node_c;
  assign block_r_o    = shape.row;
  assign block_c_o    = shape.col;

  // Pruning and guard at the option of the current step
  logic                full;
  logic                prune;
  logic                guard_open;
  logic [COST_J_W-1:0] none_cost_next;
  logic [COST_J_W-1:0] split_cost_next;
  logic [COST_J_W+3:0] none_scaled;
  logic [COST_J_W+3:0] split_scaled;
  logic [         3:0] guard_over;
  logic                prune_end;
  logic                prune_skip;
  logic                guard_skip;
  logic                closed_end;
  logic                run_option;

  assign full = has_rows && has_cols;
  assign prune = prune_en_i && full && none_ok_i && !closed_q[level] && !code_q;
  assign guard_open = guard_en_i && !closed_q[level] && !code_q;

  // The comparison of NONE and SPLIT is made as either cost is written and
  // kept in none_below_q, which always equals it for the costs held.
  assign none_cost_next = (opt_q[level] == PARTITION_NONE) ? cur_cost_q[level] : none_cost_q[level];
  assign split_cost_next = (opt_q[level] == PARTITION_SPLIT) ? cur_cost_q[level] : split_cost_q[level];
  assign none_scaled = (COST_J_W + 4)'(none_cost_next) << 4;
  assign split_scaled = ((COST_J_W + 4)'(split_cost_next) << 4) - ((COST_J_W + 4)'(split_cost_next) << 1);

  // Guard test of every option, ahead of the option's select. The units are
  // taken a cycle late, which holds in ST_SELECT, the only state that reads
  // the test, because the node position never changes in the cycle before.
  logic [3:0][UNITS_W-1:0] option_units_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      option_units_q <= '0;
    end else begin
      option_units_q <= option_units;
    end
  end

  always_comb begin
    for (int index = 0; index < 4; index++) begin
      guard_over[index] = allow_q[level] < spent_q[level] + option_units_q[index];
    end
  end

  assign prune_end = prune && (option != PARTITION_NONE) && none_skip_q[level];
  assign prune_skip   = prune && (option == PARTITION_HORZ || option == PARTITION_VERT)
                        && split_valid_q[level] && none_below_q[level];
  assign guard_skip = guard_open && (step_q[level] != 2'd0) && leaf && guard_over[option];
  assign closed_end = closed_q[level] && (step_q[level] != 2'd0);
  assign run_option = legal && !prune_skip && !guard_skip;

  // The block's units are taken a cycle late, which holds in ST_BLOCK_WAIT,
  // the only state that reads them, because the block is fixed in ST_BLOCK.
  logic [BLK_UNITS_W-1:0] block_units_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_units_q <= '0;
    end else begin
      block_units_q <= block_units;
    end
  end

  // ===========================================================================
  // Partition rate
  // ===========================================================================
  logic                                 above_bit;
  logic                                 left_bit;
  logic          [            3:0]      part_ctx;
  wv_part_code_e                        part_code;
  logic          [COST_ADDR_W-1:0]      part_addr;
  logic                                 part_issue;
  logic          [            3:0]      part_token_q;
  logic          [            3:0][1:0] part_level_q;
  logic          [            1:0]      part_none_q;
  logic          [     COST_W-1:0]      part_rate_q;
  logic          [   COST_J_W-1:0]      part_cost_q;
  logic          [   COST_J_W-1:0]      part_product;

  // The context bits are taken as the node is entered, because an earlier
  // option has changed the arrays by the time a later one starts.
  assign part_ctx = {level, part_left_q[level], part_above_q[level]};

  always_comb begin
    unique case ({
      has_rows, has_cols
    })
      2'b11:   part_code = PART_CODE_FULL;
      2'b01:   part_code = PART_CODE_HORZ;
      2'b10:   part_code = PART_CODE_VERT;
      default: part_code = PART_CODE_NONE;
    endcase
    unique case (part_code)
      PART_CODE_FULL: part_addr = COST_ADDR_W'(COST_PART) + COST_ADDR_W'({part_ctx, option});
      PART_CODE_HORZ:
      part_addr = COST_ADDR_W'(COST_PART_EDGE) + COST_ADDR_W'({part_ctx, 1'b0, option == PARTITION_SPLIT});
      default:
      part_addr = COST_ADDR_W'(COST_PART_EDGE) + COST_ADDR_W'({part_ctx, 1'b1, option == PARTITION_SPLIT});
    endcase
  end

  assign part_product = COST_J_W'(part_rate_q) * COST_J_W'(part_rdmult_i);

  // The partition rate of an option is read as the option starts and its
  // cost is added four cycles later, long before its first block ends. No
  // other write to the same level's cost can fall in that cycle, because a
  // SPLIT's first child is inside the frame and its step 0 is still open.
  assign part_issue = (state_q == ST_SELECT) && !(closed_end || prune_end || (code_q && step_q[level] != 2'd0))
                      && run_option;

  // ===========================================================================
  // Block engine and contexts
  // ===========================================================================
  logic                             blk_start;
  logic                             blk_done;
  logic      [   COST_J_W-1:0]      blk_cost;
  logic                             blk_skip;
  logic                             blk_cost_en;
  logic      [COST_ADDR_W-1:0]      blk_cost_addr;
  logic      [            1:0]      skip_ctx;
  logic      [            1:0][3:0] above_mode;
  logic      [            1:0][3:0] left_mode;
  wv_plane_e                        cmd_plane;
  logic      [            3:0]      cmd_x4;
  logic      [            3:0]      cmd_y4;
  logic      [            3:0]      cmd_n4;
  logic      [            1:0]      cmd_nz_ctx;
  logic                             block_end;
  logic      [            3:1][3:0] ymode;
  wv_plane_e                        nz_plane;
  logic      [            3:0]      nz_x4;
  logic      [            3:0]      nz_y4;
  logic      [            3:0]      nz_n4;
  logic                             nz_write;
  logic                             nz_value;
  logic                             part_wr;
  logic                             end_wr;

  assign blk_start = (state_q == ST_BLOCK);
  assign part_wr   = code_q && part_issue;
  assign end_wr    = (state_q == ST_END);

  /* verilator lint_off UNUSEDSIGNAL */  // for option lanes of the 8x8 nodes
  logic blk_rank_done;
  /* verilator lint_on UNUSEDSIGNAL */

  wv_md_blk u_blk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (stop_i),
      .start_i         (blk_start),
      .shape_i         (shape),
      .final_i         (code_q),
      .done_o          (blk_done),
      .cost_o          (blk_cost),
      .skip_o          (blk_skip),
      .luma_w_i        (luma_w_i),
      .luma_h_i        (luma_h_i),
      .qindex_i        (qindex_i),
      .rdmult_i        (rdmult_i),
      .satd_lambda_i   (satd_lambda_i),
      .lf_level_i      (lf_level_i),
      .cand_bank_i     (cand_bank_i),
      .cand_en_o       (cand_en_o),
      .cand_addr_o     (cand_addr_o),
      .cand_data_i     (cand_data_i),
      .cost_en_o       (blk_cost_en),
      .cost_addr_o     (blk_cost_addr),
      .cost_i          (cost_i),
      .skip_ctx_i      (skip_ctx),
      .above_mode_i    (above_mode),
      .left_mode_i     (left_mode),
      .cmd_plane_o     (cmd_plane),
      .cmd_x4_o        (cmd_x4),
      .cmd_y4_o        (cmd_y4),
      .cmd_n4_o        (cmd_n4),
      .cmd_nz_ctx_i    (cmd_nz_ctx),
      .block_end_o     (block_end),
      .ymode_o         (ymode),
      .nz_plane_o      (nz_plane),
      .nz_x4_o         (nz_x4),
      .nz_y4_o         (nz_y4),
      .nz_n4_o         (nz_n4),
      .nz_write_o      (nz_write),
      .nz_value_o      (nz_value),
      .txb_valid_o     (txb_valid_o),
      .txb_ready_i     (txb_ready_i),
      .txb_o           (txb_o),
      .res_valid_i     (res_valid_i),
      .res_sse_i       (res_sse_i),
      .res_eob_i       (res_eob_i),
      .res_rate_i      (res_rate_i),
      .sb_start_i      (sb_start_i),
      .part_wr_i       (part_wr),
      .part_level_i    (level),
      .part_partition_i(option),
      .part_has_rows_i (has_rows),
      .part_has_cols_i (has_cols),
      .part_above_bit_i(part_above_q[level]),
      .part_left_bit_i (part_left_q[level]),
      .part_r_i        (node_r),
      .part_c_i        (node_c),
      .end_wr_i        (end_wr),
      .item_wr_o       (item_wr_o),
      .item_addr_o     (item_addr_o),
      .item_data_o     (item_data_o),
      .lfi_wr_o        (lfi_wr_o),
      .lfi_row_o       (lfi_row_o),
      .lfi_col_o       (lfi_col_o),
      .lfi_span_w_o    (lfi_span_w_o),
      .lfi_span_h_o    (lfi_span_h_o),
      .lfi_data_o      (lfi_data_o),
      .inter_i         (md_blk_inter_i),
      .inter_o         (blk_md_inter_o),
      .rank_done_o     (blk_rank_done)
  );

  assign cost_en_o   = blk_cost_en || (part_issue && (part_code != PART_CODE_NONE));
  assign cost_addr_o = blk_cost_en ? blk_cost_addr : part_addr;

  wv_md_sctx u_sctx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .capture_i     (ctx_capture_i),
      .row_i         (lb_ctx_rdata_i),
      .load_i        (sb_start_i),
      .have_top_sb_i (have_top_sb_i),
      .have_left_sb_i(have_left_sb_i),
      .row_o         (lb_ctx_wdata_o),
      .copy_i        (copy_o),
      .node_r_i      (node_r),
      .node_c_i      (node_c),
      .level_i       (level),
      .above_bit_o   (above_bit),
      .left_bit_o    (left_bit),
      .shape_i       (shape),
      .block_end_i   (block_end),
      .skip_i        (blk_skip),
      .ymode_i       (ymode),
      .skip_ctx_o    (skip_ctx),
      .above_mode_o  (above_mode),
      .left_mode_o   (left_mode),
      .plane_i       (nz_plane),
      .x4_i          (nz_x4),
      .y4_i          (nz_y4),
      .n4_i          (nz_n4),
      .luma_w_i      (luma_w_i),
      .luma_h_i      (luma_h_i),
      .nz_write_i    (nz_write),
      .nz_value_i    (nz_value),
      .cmd_plane_i   (cmd_plane),
      .cmd_x4_i      (cmd_x4),
      .cmd_y4_i      (cmd_y4),
      .cmd_n4_i      (cmd_n4),
      .cmd_nz_ctx_o  (cmd_nz_ctx)
  );

  // ===========================================================================
  // Copies of edges and contexts
  // ===========================================================================
  // Level 0 starts from the SB's committed edges and needs no best copy,
  // because the coding walk restores the SB's start.
  logic node_better;

  assign node_better = !best_valid_q[level] || (cur_cost_q[level] < best_cost_q[level])
                       || ((cur_cost_q[level] == best_cost_q[level]) && (opt_q[level] < best_opt_q[level]));

  always_comb begin
    copy_o            = '0;
    copy_o.level      = level;
    copy_o.row        = node_r;
    copy_o.col        = node_c;
    copy_o.start_save = (state_q == ST_NODE) && node_inside && !code_q;
    copy_o.start_load = (state_q == ST_RESTORE) || (state_q == ST_CODE_START);
    copy_o.best_save  = (state_q == ST_OPT_END) && !code_q && node_better;
    copy_o.best_load  = (state_q == ST_NODE_END) && !code_q && !best_last_q[level];
    if (state_q == ST_CODE_START) begin
      copy_o.level = 2'd0;
    end
  end

  assign commit_o    = (state_q == ST_COMMIT);
  assign walk_done_o = (state_q == ST_END);

  // ===========================================================================
  // Walk
  // ===========================================================================
  // Allowance of the child entered with m visited children left
  logic [UNITS_W-1:0] child_base;
  logic [UNITS_W+4:0] child_scaled;
  logic [UNITS_W-1:0] child_allow;
  logic [        2:0] visited;

  assign child_base = (split_allow_q[parent] > child_spent_q[parent])
                      ? split_allow_q[parent] - child_spent_q[parent] : '0;
  always_comb begin
    unique case (child_left_q[parent])
      3'd4:    child_scaled = (UNITS_W + 5)'(child_base) << 2;
      3'd3:    child_scaled = ((UNITS_W + 5)'(child_base) << 2) + (UNITS_W + 5)'(child_base);
      3'd2:    child_scaled = (UNITS_W + 5)'(child_base) << 3;
      default: child_scaled = (UNITS_W + 5)'(child_base) << 4;
    endcase
  end
  assign child_allow = UNITS_W'(child_scaled >> 4);
  assign visited     = 3'(1 + has_rows) * 3'(1 + has_cols);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      code_q        <= 1'b0;
      level_q       <= '0;
      z_q           <= '0;
      block_idx_q   <= '0;
      step_q        <= '0;
      opt_q         <= '{default: PARTITION_NONE};
      tried_q       <= '0;
      best_valid_q  <= '0;
      best_last_q   <= '0;
      best_opt_q    <= '{default: PARTITION_NONE};
      best_cost_q   <= '0;
      cur_cost_q    <= '0;
      cur_units_q   <= '0;
      none_cost_q   <= '0;
      split_cost_q  <= '0;
      split_valid_q <= '0;
      none_skip_q   <= '0;
      none_below_q  <= '0;
      allow_q       <= '0;
      spent_q       <= '0;
      closed_q      <= '0;
      split_allow_q <= '0;
      child_spent_q <= '0;
      child_left_q  <= '0;
      part_above_q  <= '0;
      part_left_q   <= '0;
      decision_q    <= '{default: PARTITION_SPLIT};
      part_token_q  <= '0;
      part_level_q  <= '0;
      part_none_q   <= '0;
      part_rate_q   <= '0;
      part_cost_q   <= '0;
    end else if (stop_i) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (sb_start_i) begin
            code_q     <= 1'b0;
            level_q    <= '0;
            z_q        <= '0;
            allow_q[0] <= UNITS_W'(guard_limit_i);
            closed_q   <= '0;
            state_q    <= ST_NODE;
          end
        end

        // A node outside the frame is passed over. The allowance of a node
        // below 64x64 is set here from its parent's SPLIT.
        ST_NODE: begin
          if (!node_inside) begin
            state_q <= ST_NEXT;
          end else begin
            step_q[level]        <= '0;
            part_above_q[level]  <= above_bit;
            part_left_q[level]   <= left_bit;
            tried_q[level]       <= 1'b0;
            best_valid_q[level]  <= 1'b0;
            best_last_q[level]   <= 1'b0;
            split_valid_q[level] <= 1'b0;
            none_skip_q[level]   <= 1'b0;
            spent_q[level]       <= '0;
            if (level != 2'd0) begin
              allow_q[level] <= child_allow;
              closed_q[level]       <= closed_q[parent]
                                       || (guard_en_i && !code_q && (child_allow < first_units));
              child_left_q[parent] <= child_left_q[parent] - 3'd1;
            end else begin
              closed_q[0] <= guard_en_i && !code_q && (allow_q[0] < first_units);
            end
            state_q <= ST_SELECT;
          end
        end

        ST_SELECT: begin
          if (closed_end || prune_end || (code_q && step_q[level] != 2'd0)) begin
            state_q <= ST_NODE_END;
          end else if (run_option) begin
            opt_q[level]       <= option;
            cur_cost_q[level]  <= '0;
            cur_units_q[level] <= '0;
            block_idx_q        <= '0;
            if (tried_q[level]) begin
              state_q <= ST_RESTORE;
            end else if (leaf) begin
              state_q <= ST_BLOCK;
            end else begin
              state_q <= ST_PUSH;
            end
          end else begin
            step_q[level] <= step_q[level] + 2'd1;
            if (step_q[level] == 2'd3) begin
              state_q <= ST_NODE_END;
            end
          end
        end

        ST_RESTORE: state_q <= leaf ? ST_BLOCK : ST_PUSH;

        // First child of a SPLIT
        ST_PUSH: begin
          split_allow_q[level] <= (allow_q[level] > spent_q[level]) ? allow_q[level] - spent_q[level] : '0;
          child_spent_q[level] <= '0;
          child_left_q[level] <= visited;
          level_q <= level_q + 3'd1;
          state_q <= ST_NODE;
        end

        ST_BLOCK: state_q <= ST_BLOCK_WAIT;

        ST_BLOCK_WAIT: begin
          if (blk_done) begin
            cur_cost_q[level]  <= cur_cost_q[level] + blk_cost;
            cur_units_q[level] <= cur_units_q[level] + UNITS_W'(block_units_q);
            if (opt_q[level] == PARTITION_NONE) begin
              none_skip_q[level] <= blk_skip;
            end
            if (second && block_idx_q == '0) begin
              block_idx_q <= 2'd1;
              state_q     <= ST_BLOCK;
            end else begin
              state_q <= ST_OPT_END;
            end
          end
        end

        // Least cost, a tie to the earlier of NONE, HORZ, VERT, SPLIT
        ST_OPT_END: begin
          tried_q[level] <= 1'b1;
          spent_q[level] <= spent_q[level] + cur_units_q[level];
          if (opt_q[level] == PARTITION_NONE) begin
            none_cost_q[level] <= cur_cost_q[level];
          end
          if (opt_q[level] == PARTITION_SPLIT) begin
            split_cost_q[level]  <= cur_cost_q[level];
            split_valid_q[level] <= 1'b1;
          end
          none_below_q[level] <= none_scaled < split_scaled;
          best_last_q[level]  <= node_better;
          if (node_better) begin
            best_valid_q[level] <= 1'b1;
            best_cost_q[level]  <= cur_cost_q[level];
            best_opt_q[level]   <= opt_q[level];
          end
          if (code_q) begin
            state_q <= ST_NODE_END;
          end else begin
            if (step_q[level] == 2'd3) begin
              state_q <= ST_NODE_END;
            end else begin
              step_q[level] <= step_q[level] + 2'd1;
              state_q       <= ST_SELECT;
            end
          end
        end

        // The winner's state is loaded here unless it was the last tried
        ST_NODE_END: begin
          if (!code_q) begin
            decision_q[decision_index] <= best_opt_q[level];
          end
          if (level == 2'd0) begin
            state_q <= code_q ? ST_COMMIT : ST_CODE_START;
          end else begin
            cur_cost_q[parent]    <= cur_cost_q[parent] + best_cost_q[level];
            cur_units_q[parent]   <= cur_units_q[parent] + spent_q[level];
            child_spent_q[parent] <= child_spent_q[parent] + spent_q[level];
            state_q               <= ST_NEXT;
          end
        end

        // Next sibling, or the end of the parent's SPLIT
        ST_NEXT: begin
          if (next_level < level_q) begin
            level_q <= level_q - 3'd1;
            z_q     <= 6'(next_z - (7'd64 >> {level - 2'd1, 1'b0}));
            state_q <= ST_OPT_END;
          end else begin
            z_q     <= 6'(next_z);
            state_q <= ST_NODE;
          end
        end

        ST_CODE_START: begin
          code_q  <= 1'b1;
          state_q <= ST_NODE;
        end

        ST_COMMIT: state_q <= ST_END;

        // The SB's end item is written here
        ST_END: state_q <= ST_IDLE;

        default: state_q <= ST_IDLE;
      endcase

      part_token_q <= {part_token_q[2:0], part_issue};
      part_level_q <= {part_level_q[2:0], level};
      part_none_q  <= {part_none_q[0], part_code == PART_CODE_NONE};
      if (part_token_q[1]) begin
        part_rate_q <= part_none_q[1] ? '0 : cost_i;
      end
      if (part_token_q[2]) begin
        part_cost_q <= (part_product + COST_J_W'(128)) >> 8;
      end
      if (part_token_q[3]) begin
        cur_cost_q[part_level_q[3]] <= cur_cost_q[part_level_q[3]] + part_cost_q;
      end
    end
  end

endmodule : wv_md_srch
