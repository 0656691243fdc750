// =============================================================================
// wv_md_blk.sv : one block of the search through both tiers
// =============================================================================

module wv_md_blk
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         clear_i,
    // block from the walker
    input  logic                                         start_i,
    input  wv_md_shape_t                                 shape_i,
    input  logic                                         final_i,
    output logic                                         done_o,
    output logic           [              COST_J_W-1:0]  cost_o,
    output logic                                         skip_o,
    // frame
    input  logic           [                       6:0]  luma_w_i,
    input  logic           [                       6:0]  luma_h_i,
    input  logic           [              QINDEX_W-1:0]  qindex_i,
    input  logic           [              RDMULT_W-1:0]  rdmult_i,
    input  logic           [                       4:0]  satd_lambda_i,
    input  logic           [            LF_LEVEL_W-1:0]  lf_level_i,
    // candidate bank
    input  logic           [           CAND_BANK_W-1:0]  cand_bank_i,
    output logic                                         cand_en_o,
    output logic           [CAND_BANK_W+CAND_ADDR_W-1:0] cand_addr_o,
    input  logic           [                CAND_W-1:0]  cand_data_i,
    // cost table
    output logic                                         cost_en_o,
    output logic           [           COST_ADDR_W-1:0]  cost_addr_o,
    input  logic           [                COST_W-1:0]  cost_i,
    // contexts
    input  logic           [                       1:0]  skip_ctx_i,
    input  logic           [                       1:0][3:0] above_mode_i,
    input  logic           [                       1:0][3:0] left_mode_i,
    input  logic           [                       1:0]  nz_ctx_i,
    output logic                                         block_end_o,
    output logic           [                       3:1][3:0] ymode_o,
    output wv_plane_e                                    nz_plane_o,
    output logic           [                       3:0]  nz_x4_o,
    output logic           [                       3:0]  nz_y4_o,
    output logic           [                       3:0]  nz_n4_o,
    output logic                                         nz_write_o,
    output logic                                         nz_value_o,
    // transform block engine
    output logic                                         txb_valid_o,
    input  logic                                         txb_ready_i,
    output wv_md_txb_t                                   txb_o,
    input  logic                                         res_valid_i,
    input  logic           [                 SSE_W-1:0]  res_sse_i,
    input  logic           [                 EOB_W-1:0]  res_eob_i,
    input  logic           [             TQ_RATE_W-1:0]  res_rate_i,
    // items and filter information
    input  logic                                         sb_start_i,
    input  logic                                         part_wr_i,
    input  logic           [                       1:0]  part_level_i,
    input  wv_partition_e                                part_partition_i,
    input  logic                                         part_has_rows_i,
    input  logic                                         part_has_cols_i,
    input  logic                                         part_above_bit_i,
    input  logic                                         part_left_bit_i,
    input  logic           [                       2:0]  part_r_i,
    input  logic           [                       2:0]  part_c_i,
    input  logic                                         end_wr_i,
    output logic                                         item_wr_o,
    output logic           [           ITEM_ADDR_W-1:0]  item_addr_o,
    output logic           [                ITEM_W-1:0]  item_data_o,
    output logic                                         lfi_wr_o,
    output logic           [                       2:0]  lfi_row_o,
    output logic           [                       2:0]  lfi_col_o,
    output logic           [                       3:0]  lfi_span_w_o,
    output logic           [                       3:0]  lfi_span_h_o,
    output wv_lf_mi_t                                    lfi_data_o
);

  // ===========================================================================
  // States
  // ===========================================================================
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_ENTRY_A,
    ST_ENTRY_B,
    ST_ENTRY_END,
    ST_RANK,
    ST_TXB_PREP,
    ST_TXB_ISSUE,
    ST_TXB_WAIT,
    ST_SKIP_READ,
    ST_SKIP_WAIT,
    ST_RATE,
    ST_PRODUCT,
    ST_COST,
    ST_END
  } wv_md_blk_state_e;

  wv_md_blk_state_e                     state_q;
  wv_md_shape_t                         shape_q;
  logic                                 final_q;
  logic             [              2:0] step_q;
  logic                                 step_chroma_q;
  logic             [          3:0][3:0] ymode_q;
  logic             [          3:0][3:0] ctx_above_q;
  logic             [          3:0][3:0] ctx_left_q;
  logic             [              3:0] uv_mode_q;
  logic             [       RATE_W-1:0] mode_rate_q;
  logic             [       CAND_W-1:0] entry_a_q;
  logic             [       CAND_W-1:0] entry_b_q;
  logic             [              2:0] txb_idx_q;
  /* verilator lint_off UNUSEDSIGNAL */  // valid is used before the register
  wv_md_txb_pos_t                       txb_pos_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [              1:0] txb_nz_ctx_q;
  logic             [      SSE_W+1:0]   dist_q;
  logic             [       RATE_W-1:0] coef_rate_q;
  logic                                 any_nz_q;
  logic             [       COST_W-1:0] skip_rate_q;
  logic             [       RATE_W-1:0] rate_q;
  logic             [RATE_W+RDMULT_W-1:0] product_q;
  logic             [     COST_J_W-1:0] cost_q;
  logic             [      ITEM_ADDR_W-1:0] item_ptr_q;
  logic             [      ITEM_ADDR_W-1:0] block_item_q;
  logic             [              1:0] skip_wait_q;

  // ===========================================================================
  // Tier steps: coded luma positions in order, then chroma
  // ===========================================================================
  logic       sub8x8;
  logic       rect;
  logic       wide;
  logic [2:0] short_log;
  logic [2:0] luma_steps;
  logic [1:0] position;

  assign sub8x8    = shape_sub8x8(shape_q);
  assign rect      = !sub8x8 && (shape_q.width_log != shape_q.height_log);
  assign wide      = shape_q.width_log > shape_q.height_log;
  assign short_log = wide ? shape_q.height_log : shape_q.width_log;

  always_comb begin
    luma_steps = 3'd1;
    position   = 2'd0;
    if (sub8x8) begin
      unique case ({shape_q.width_log[0], shape_q.height_log[0]})
        2'b10: begin
          luma_steps = 3'd2;
          position   = {step_q[0], 1'b0};
        end
        2'b01: begin
          luma_steps = 3'd2;
          position   = {1'b0, step_q[0]};
        end
        default: begin
          luma_steps = 3'd4;
          position   = step_q[1:0];
        end
      endcase
    end
  end

  // Entries of the step
  logic [           3:0] x4;
  logic [           3:0] y4;
  logic                  two_entries;
  logic [CAND_ADDR_W-1:0] entry_a_addr;
  logic [CAND_ADDR_W-1:0] entry_b_addr;
  logic [           1:0] second_unit;

  assign x4 = {shape_q.col, 1'b0};
  assign y4 = {shape_q.row, 1'b0};

  always_comb begin
    second_unit = position;
    if (sub8x8) begin
      unique case ({shape_q.width_log[0], shape_q.height_log[0]})
        2'b10:   second_unit = position + 2'd1;
        2'b01:   second_unit = position + 2'd2;
        default: second_unit = position;
      endcase
    end
  end

  always_comb begin
    two_entries  = rect || (sub8x8 && !step_chroma_q && (luma_steps == 3'd2));
    entry_a_addr = cand_entry_addr(step_chroma_q, area_log(shape_q.width_log), x4, y4);
    entry_b_addr = entry_a_addr;
    if (rect) begin
      entry_a_addr = cand_entry_addr(step_chroma_q, short_log, x4, y4);
      entry_b_addr = wide ? cand_entry_addr(step_chroma_q, short_log, x4 + (4'd1 << short_log), y4)
                          : cand_entry_addr(step_chroma_q, short_log, x4, y4 + (4'd1 << short_log));
    end else if (sub8x8 && !step_chroma_q) begin
      entry_a_addr = cand_entry_addr(1'b0, 3'd0, x4 + 4'(position[0]), y4 + 4'(position[1]));
      entry_b_addr = cand_entry_addr(1'b0, 3'd0, x4 + 4'(second_unit[0]), y4 + 4'(second_unit[1]));
    end
  end

  assign cand_en_o   = (state_q == ST_ENTRY_A) || ((state_q == ST_ENTRY_B) && two_entries);
  assign cand_addr_o = {cand_bank_i, (state_q == ST_ENTRY_A) ? entry_a_addr : entry_b_addr};

  // Mode contexts of the position, with the earlier winners inside the block
  logic [          3:0] ctx_above;
  logic [          3:0] ctx_left;
  logic [          6:0] ymode_ctx;
  logic [COST_ADDR_W-1:0] rate_base;

  always_comb begin
    unique case (position)
      2'd0: begin
        ctx_above = above_mode_i[0];
        ctx_left  = left_mode_i[0];
      end
      2'd1: begin
        ctx_above = above_mode_i[1];
        ctx_left  = ymode_q[0];
      end
      2'd2: begin
        ctx_above = ymode_q[0];
        ctx_left  = left_mode_i[1];
      end
      default: begin
        ctx_above = ymode_q[1];
        ctx_left  = ymode_q[2];
      end
    endcase
    ymode_ctx = 7'(ctx_above) * 7'd10 + 7'(ctx_left);
    rate_base = step_chroma_q ? COST_ADDR_W'(COST_UV_MODE) + COST_ADDR_W'({ymode_q[3], 4'b0000})
                              : COST_ADDR_W'(COST_Y_MODE) + COST_ADDR_W'({ymode_ctx, 4'b0000});
  end

  logic                   tier_start;
  logic                   tier_done;
  logic [            3:0] tier_mode;
  logic [     COST_W-1:0] tier_rate;
  logic                   tier_cost_en;
  logic [COST_ADDR_W-1:0] tier_cost_addr;

  assign tier_start = (state_q == ST_ENTRY_END);

  wv_md_tier u_tier (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (tier_start),
      .entry_a_i    (entry_a_q),
      .entry_b_i    (two_entries ? cand_data_i : entry_b_q),
      .two_i        (two_entries),
      .rate_base_i  (rate_base),
      .satd_lambda_i(satd_lambda_i),
      .cost_en_o    (tier_cost_en),
      .cost_addr_o  (tier_cost_addr),
      .cost_i       (cost_i),
      .done_o       (tier_done),
      .mode_o       (tier_mode),
      .rate_o       (tier_rate)
  );

  // Every position the winner of a step covers
  logic [3:0] spread;

  always_comb begin
    spread = 4'b1111;
    if (sub8x8) begin
      unique case ({shape_q.width_log[0], shape_q.height_log[0]})
        2'b10:   spread = position[1] ? 4'b1100 : 4'b0011;
        2'b01:   spread = position[0] ? 4'b1010 : 4'b0101;
        default: spread = 4'b0001 << position;
      endcase
    end
  end

  // ===========================================================================
  // Second tier
  // ===========================================================================
  wv_md_txb_pos_t txb_pos;
  logic           txb_coded;

  assign txb_pos   = shape_txb(shape_q, txb_idx_q);
  assign txb_coded = txb_pos_inside(txb_pos, luma_w_i, luma_h_i);

  always_comb begin
    txb_o             = '0;
    txb_o.plane       = txb_pos_q.plane;
    txb_o.tx_size     = txb_pos_q.tx_size;
    txb_o.mode        = wv_pred_mode_e'((txb_pos_q.plane == PLANE_Y) ? ymode_q[txb_pos_q.sub] : uv_mode_q);
    txb_o.tx_type     = (txb_pos_q.plane == PLANE_Y && txb_pos_q.tx_size != TX_32X32)
                        ? intra_tx_type(txb_o.mode) : TX_DCT_DCT;
    txb_o.x           = txb_pos_q.x;
    txb_o.y           = txb_pos_q.y;
    txb_o.above_right = txb_pos_q.above_right;
    txb_o.edge_update = 1'b1;
    txb_o.final_pass  = final_q;
    txb_o.nz_ctx      = nz_ctx_i;
    txb_o.qindex      = qindex_i;
  end

  assign txb_valid_o = (state_q == ST_TXB_ISSUE);
  assign nz_plane_o  = txb_pos_q.plane;
  assign nz_x4_o     = 4'(txb_pos_q.x >> 2);
  assign nz_y4_o     = 4'(txb_pos_q.y >> 2);
  assign nz_n4_o     = 4'd1 << txb_pos_q.tx_size;
  assign nz_write_o  = (state_q == ST_TXB_WAIT) && res_valid_i;
  assign nz_value_o  = (res_eob_i != '0);

  // ===========================================================================
  // Block rate and cost
  // ===========================================================================
  assign cost_en_o   = tier_cost_en || (state_q == ST_SKIP_READ);
  assign cost_addr_o = (state_q == ST_SKIP_READ)
                       ? COST_ADDR_W'(COST_SKIP) + COST_ADDR_W'({skip_ctx_i, !any_nz_q})
                       : tier_cost_addr;

  assign done_o      = (state_q == ST_END);
  assign cost_o      = cost_q;
  assign skip_o      = !any_nz_q;
  assign block_end_o = (state_q == ST_END);
  assign ymode_o     = ymode_q[3:1];

  // ===========================================================================
  // Items and filter information
  // ===========================================================================
  logic txb_item_wr;
  logic block_item_wr;

  assign txb_item_wr   = final_q && nz_write_o;
  assign block_item_wr = final_q && (state_q == ST_END);

  wv_md_item u_item (
      .node_r_i     (block_item_wr ? shape_q.row : part_r_i),
      .node_c_i     (block_item_wr ? shape_q.col : part_c_i),
      .level_i      (part_level_i),
      .partition_i  (part_partition_i),
      .has_rows_i   (part_has_rows_i),
      .has_cols_i   (part_has_cols_i),
      .above_bit_i  (part_above_bit_i),
      .left_bit_i   (part_left_bit_i),
      .bsize_i      (shape_bsize(shape_q)),
      .skip_i       (!any_nz_q),
      .skip_ctx_i   (skip_ctx_i),
      .tx_size_i    (shape_luma_tx(shape_q)),
      .uv_mode_i    (uv_mode_q),
      .sub_mode_i   (ymode_q),
      .above_modes_i(ctx_above_q),
      .left_modes_i (ctx_left_q),
      .txb_row4_i   (nz_y4_o),
      .txb_col4_i   (nz_x4_o),
      .txb_plane_i  (txb_pos_q.plane),
      .txb_tx_size_i(txb_pos_q.tx_size),
      .txb_tx_type_i(txb_o.tx_type),
      .txb_nz_ctx_i (txb_nz_ctx_q),
      .txb_eob_i    (res_eob_i),
      .part_wr_i    (part_wr_i),
      .block_wr_i   (block_item_wr),
      .txb_wr_i     (txb_item_wr),
      .end_wr_i     (end_wr_i),
      .item_ptr_i   (item_ptr_q),
      .block_item_i (block_item_q),
      .item_wr_o    (item_wr_o),
      .item_addr_o  (item_addr_o),
      .item_data_o  (item_data_o)
  );

  assign lfi_wr_o            = block_item_wr;
  assign lfi_row_o           = shape_q.row;
  assign lfi_col_o           = shape_q.col;
  assign lfi_span_w_o        = 4'd1 << (area_log(shape_q.width_log) - 3'd1);
  assign lfi_span_h_o        = 4'd1 << (area_log(shape_q.height_log) - 3'd1);
  assign lfi_data_o.level      = lf_level_i;
  assign lfi_data_o.skip_inter = 1'b0;
  assign lfi_data_o.tx_size    = shape_luma_tx(shape_q);
  assign lfi_data_o.bsize      = shape_bsize(shape_q);

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      shape_q       <= '0;
      final_q       <= 1'b0;
      step_q        <= '0;
      step_chroma_q <= 1'b0;
      ymode_q       <= '0;
      ctx_above_q   <= '0;
      ctx_left_q    <= '0;
      uv_mode_q     <= '0;
      mode_rate_q   <= '0;
      entry_a_q     <= '0;
      entry_b_q     <= '0;
      txb_idx_q     <= '0;
      txb_pos_q     <= '0;
      txb_nz_ctx_q  <= '0;
      dist_q        <= '0;
      coef_rate_q   <= '0;
      any_nz_q      <= 1'b0;
      skip_rate_q   <= '0;
      rate_q        <= '0;
      product_q     <= '0;
      cost_q        <= '0;
      item_ptr_q    <= '0;
      block_item_q  <= '0;
      skip_wait_q   <= '0;
    end else if (clear_i) begin
      state_q <= ST_IDLE;
    end else begin
      if (sb_start_i) begin
        item_ptr_q <= '0;
      end
      if (part_wr_i || end_wr_i) begin
        item_ptr_q <= item_ptr_q + 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            shape_q       <= shape_i;
            final_q       <= final_i;
            step_q        <= '0;
            step_chroma_q <= 1'b0;
            ymode_q       <= '0;
            ctx_above_q   <= '0;
            ctx_left_q    <= '0;
            mode_rate_q   <= '0;
            txb_idx_q     <= '0;
            dist_q        <= '0;
            coef_rate_q   <= '0;
            any_nz_q      <= 1'b0;
            state_q       <= ST_ENTRY_A;
            if (final_i) begin
              block_item_q <= item_ptr_q;
              item_ptr_q   <= item_ptr_q + 1'b1;
            end
          end
        end

        // Entry data returns one cycle after its read
        ST_ENTRY_A: state_q <= ST_ENTRY_B;

        ST_ENTRY_B: begin
          entry_a_q <= cand_data_i;
          state_q   <= ST_ENTRY_END;
        end

        ST_ENTRY_END: begin
          entry_b_q <= cand_data_i;
          if (!step_chroma_q) begin
            ctx_above_q[position] <= ctx_above;
            ctx_left_q[position]  <= ctx_left;
          end
          state_q <= ST_RANK;
        end

        ST_RANK: begin
          if (tier_done) begin
            mode_rate_q <= mode_rate_q + RATE_W'(tier_rate);
            if (step_chroma_q) begin
              uv_mode_q <= tier_mode;
              state_q   <= ST_TXB_PREP;
            end else begin
              for (int pos = 0; pos < 4; pos++) begin
                if (spread[pos]) begin
                  ymode_q[pos] <= tier_mode;
                end
              end
              if (step_q + 3'd1 == luma_steps) begin
                step_chroma_q <= 1'b1;
              end else begin
                step_q <= step_q + 3'd1;
              end
              state_q <= ST_ENTRY_A;
            end
          end
        end

        // Transform blocks outside the frame are passed over
        ST_TXB_PREP: begin
          txb_pos_q <= txb_pos;
          if (!txb_pos.valid) begin
            state_q <= ST_SKIP_READ;
          end else if (txb_coded) begin
            state_q <= ST_TXB_ISSUE;
          end else begin
            txb_idx_q <= txb_idx_q + 3'd1;
          end
        end

        ST_TXB_ISSUE: begin
          txb_nz_ctx_q <= nz_ctx_i;
          if (txb_ready_i) begin
            state_q <= ST_TXB_WAIT;
          end
        end

        ST_TXB_WAIT: begin
          if (res_valid_i) begin
            dist_q      <= dist_q + (SSE_W + 2)'(res_sse_i);
            coef_rate_q <= coef_rate_q + RATE_W'(res_rate_i);
            if (res_eob_i != '0) begin
              any_nz_q <= 1'b1;
            end
            if (txb_item_wr) begin
              item_ptr_q <= item_ptr_q + 1'b1;
            end
            txb_idx_q <= txb_idx_q + 3'd1;
            state_q   <= ST_TXB_PREP;
          end
        end

        ST_SKIP_READ: begin
          skip_wait_q <= '0;
          state_q     <= ST_SKIP_WAIT;
        end

        ST_SKIP_WAIT: begin
          skip_wait_q <= skip_wait_q + 2'd1;
          if (skip_wait_q == 2'd1) begin
            skip_rate_q <= cost_i;
            state_q     <= ST_RATE;
          end
        end

        ST_RATE: begin
          rate_q  <= mode_rate_q + RATE_W'(skip_rate_q) + (any_nz_q ? coef_rate_q : '0);
          state_q <= ST_PRODUCT;
        end

        ST_PRODUCT: begin
          product_q <= (RATE_W + RDMULT_W)'(rate_q) * (RATE_W + RDMULT_W)'(rdmult_i);
          state_q   <= ST_COST;
        end

        ST_COST: begin
          cost_q  <= COST_J_W'((product_q + (RATE_W + RDMULT_W)'(128)) >> 8) + (COST_J_W'(dist_q) << 7);
          state_q <= ST_END;
        end

        ST_END: begin
          if (final_q && !any_nz_q) begin
            item_ptr_q <= block_item_q + 1'b1;
          end
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule : wv_md_blk
