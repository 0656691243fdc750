// =============================================================================
// wv_tq_short.sv : low-latency engine for 4x4 and 8x8 blocks
// =============================================================================

module wv_tq_short
  import wv_pkg::*;
  import wv_quant_pkg::*;
  import wv_tq_tables_pkg::*;
  import wv_tq_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    // Beats of the block at the request head
    input  logic             in_valid_i,
    output logic             in_ready_o,
    // The chroma flag and beat index are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wv_tq_meta_t      in_meta_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wv_tq_pix_t       in_src_i,
    input  wv_tq_pix_t       in_pred_i,
    // Levels, one block an entry
    output logic             coef_valid_o,
    input  logic             coef_ready_i,
    output wv_tq_block_t     coef_o,
    // Reconstruction, one block an entry
    output logic             rec_valid_o,
    input  logic             rec_ready_i,
    output wv_tq_block_pix_t rec_o,
    // Result
    output logic             rsp_valid_o,
    input  logic             rsp_ready_i,
    output wv_tq_rsp_t       rsp_o
);

  // ===========================================================================
  // Stages
  // ===========================================================================
  localparam int unsigned ST_IN = 0;
  localparam int unsigned ST_ROW_SMALL = 2;  // 4x4 row transform result
  localparam int unsigned ST_COL_SMALL = 4;  // 4x4 column transform result
  localparam int unsigned ST_ROW = 6;  // 8x8 row transform result
  localparam int unsigned ST_COL = 13;  // 8x8 column transform result
  localparam int unsigned ST_Q1 = 14;
  localparam int unsigned ST_Q2 = 15;
  localparam int unsigned ST_Q3 = 16;
  localparam int unsigned ST_Q4 = 17;
  localparam int unsigned ST_R_SMALL = ST_Q4 + SHORT_SMALL_PIPE;
  localparam int unsigned ST_R_LARGE = ST_Q4 + SHORT_INV_PIPE;
  localparam int unsigned ST_C0 = ST_R_LARGE + 1;
  localparam int unsigned ST_C_SMALL = ST_C0 + SHORT_SMALL_PIPE - 1;
  localparam int unsigned ST_C_LARGE = ST_C0 + SHORT_INV_PIPE - 1;
  localparam int unsigned ST_X1 = ST_C_LARGE + 1;
  localparam int unsigned ST_X3 = ST_X1 + 2;
  localparam int unsigned STAGES = ST_X3 + 1;

  // A 4x4 block skips the 8x8 stages behind each of its three exits. It must
  // enter at least GAP advances after an 8x8 block, so that it neither
  // overtakes it nor meets it where the exits merge.
  localparam int unsigned GAP = (ST_COL - ST_COL_SMALL) + (ST_R_LARGE - ST_R_SMALL) +
      (ST_C_LARGE - ST_C_SMALL);
  localparam int unsigned GAP_W = 5;

  localparam int unsigned SAMPLE_DEPTH = 32;
  localparam int unsigned COEF_DEPTH = 32;
  localparam int unsigned REC_DEPTH = 8;
  localparam int unsigned RSP_DEPTH = 8;
  localparam int unsigned SCALED_W = QSTEP_W + 7;
  localparam int unsigned ROUND_W = QSTEP_W;
  localparam int unsigned RECIP_W = 15;
  localparam int unsigned VALUE_W = 17;
  localparam int unsigned PROD_W = VALUE_W + RECIP_W;
  localparam int unsigned DEQ_W = 27;
  localparam int unsigned SQUARE_W = 17;
  localparam int unsigned HALF_SSE_W = 22;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_LANES = BLOCK_LANES / GROUPS;

  typedef struct packed {
    logic                         block8;
    wv_tx_type_e                  tx_type;
    logic [TQ_TAG_W-1:0]          tag;
    wv_qstep_t                    dc_step;
    wv_qstep_t                    ac_step;
    logic [RECIP_W-1:0]           dc_recip;
    logic [RECIP_W-1:0]           ac_recip;
    logic [ROUND_W-1:0]           dc_round;
    logic [ROUND_W-1:0]           ac_round;
    logic [GROUPS-1:0][EOB_W-1:0] group_max;
    logic [EOB_W-1:0]             eob;
  } block_meta_t;

  logic                     advance;
  logic        [STAGES-1:0] valid_q;
  block_meta_t [STAGES-1:0] meta_q;
  logic        [STAGES-1:0] valid_next;
  block_meta_t [STAGES-1:0] meta_next;

  function automatic wv_tq_block_t transpose_block(logic block8, wv_tq_block_t data);
    wv_tq_block_t result;
    result = '0;
    for (int row = 0; row < 8; row++) begin
      for (int col = 0; col < 8; col++) begin
        if (block8) begin
          result[col*8+row] = data[row*8+col];
        end else if (row < 4 && col < 4) begin
          result[col*4+row] = data[row*4+col];
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Block entry
  // ===========================================================================
  logic                         in_large;
  logic                         gather_load;
  logic                         load;
  logic                         sample_push_ready;
  logic             [GAP_W-1:0] since_large_q;
  wv_tq_pix_t                   gather_src_q;
  wv_tq_pix_t                   gather_pred_q;
  wv_tq_block_pix_t             block_src;
  wv_tq_block_pix_t             block_pred;
  wv_tq_block_t                 residual;
  wv_tq_block_t                 residual_q;
  block_meta_t                  in_meta;

  assign in_large = (in_meta_i.tx_size == TX_8X8);
  assign in_ready_o = !in_meta_i.last ||
      (advance && sample_push_ready && (in_large || since_large_q == GAP_W'(GAP)));
  assign gather_load = in_valid_i && !in_meta_i.last;
  assign load = in_valid_i && in_meta_i.last && in_ready_o;

  always_ff @(posedge clk_i) begin
    if (gather_load) begin
      gather_src_q  <= in_src_i;
      gather_pred_q <= in_pred_i;
    end
  end

  always_comb begin
    wv_qstep_t dc_step;
    wv_qstep_t ac_step;
    block_src  = '0;
    block_pred = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_large) begin
        block_src[lane]        = gather_src_q[lane];
        block_pred[lane]       = gather_pred_q[lane];
        block_src[LANES+lane]  = in_src_i[lane];
        block_pred[LANES+lane] = in_pred_i[lane];
      end else if (lane < 16) begin
        block_src[lane]  = in_src_i[lane];
        block_pred[lane] = in_pred_i[lane];
      end
    end
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      residual[lane] =
          ELEM_W'($signed({1'b0, block_src[lane]}) - $signed({1'b0, block_pred[lane]}));
    end

    dc_step          = dc_q(in_meta_i.qindex);
    ac_step          = ac_q(in_meta_i.qindex);
    in_meta          = '0;
    in_meta.block8   = in_large;
    in_meta.tx_type  = in_meta_i.tx_type;
    in_meta.tag      = in_meta_i.tag;
    in_meta.dc_step  = dc_step;
    in_meta.ac_step  = ac_step;
    in_meta.dc_recip = RECIP_DC[in_meta_i.qindex];
    in_meta.ac_recip = RECIP_AC[in_meta_i.qindex];
    in_meta.dc_round = ROUND_W'((SCALED_W'(dc_step) * SCALED_W'(48)) >> 7);
    in_meta.ac_round = ROUND_W'((SCALED_W'(ac_step) * SCALED_W'(40)) >> 7);
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      residual_q <= residual;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_large_q <= GAP_W'(GAP);
    end else if (clear_i) begin
      since_large_q <= GAP_W'(GAP);
    end else if (advance) begin
      if (load && in_large) begin
        since_large_q <= '0;
      end else if (since_large_q != GAP_W'(GAP)) begin
        since_large_q <= since_large_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Source and prediction held for the reconstruction
  // ===========================================================================
  logic             sample_valid;
  logic             sample_pop;
  wv_tq_block_pix_t sample_src;
  wv_tq_block_pix_t sample_pred;

  wv_tq_ram_fifo #(
      .WIDTH(2 * $bits(wv_tq_block_pix_t)),
      .DEPTH(SAMPLE_DEPTH)
  ) u_sample_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(load && advance),
      .push_ready_o(sample_push_ready),
      .push_data_i ({block_src, block_pred}),
      .pop_valid_o (sample_valid),
      .pop_ready_i (sample_pop),
      .pop_data_o  ({sample_src, sample_pred})
  );

  // ===========================================================================
  // Forward transform
  // ===========================================================================
  wv_tq_block_t fwd_row_small;
  wv_tq_block_t fwd_row_large;
  wv_tq_block_t fwd_col_small;
  wv_tq_block_t fwd_col_large;

  // Residuals fit in 9 bits
  wv_tq_short_fwd #(
      .COLUMN(1'b0)
  ) u_row_fwd (
      .clk_i       (clk_i),
      .advance_i   (advance),
      .in_small_i  (residual_q),
      .in_large_i  (residual_q),
      .small_adst_i(horz_adst(TX_4X4, meta_q[ST_ROW_SMALL-1].tx_type)),
      .large_adst_i(horz_adst(TX_8X8, meta_q[ST_ROW].tx_type)),
      .small_data_o(fwd_row_small),
      .large_data_o(fwd_row_large)
  );

  wv_tq_short_fwd #(
      .COLUMN(1'b1)
  ) u_col_fwd (
      .clk_i       (clk_i),
      .advance_i   (advance),
      .in_small_i  (transpose_block(1'b0, fwd_row_small)),
      .in_large_i  (transpose_block(1'b1, fwd_row_large)),
      .small_adst_i(vert_adst(TX_4X4, meta_q[ST_COL_SMALL-1].tx_type)),
      .large_adst_i(vert_adst(TX_8X8, meta_q[ST_COL-1].tx_type)),
      .small_data_o(fwd_col_small),
      .large_data_o(fwd_col_large)
  );

  // ===========================================================================
  // Quantization
  // ===========================================================================
  wv_tq_block_t                                coef;
  logic         [BLOCK_LANES-1:0][VALUE_W-1:0] value1_q;
  logic         [BLOCK_LANES-1:0]              neg1_q;
  logic         [BLOCK_LANES-1:0][ PROD_W-1:0] prod2_q;
  logic         [BLOCK_LANES-1:0]              neg2_q;
  logic         [BLOCK_LANES-1:0][ ELEM_W-1:0] level3;
  logic         [BLOCK_LANES-1:0][ ELEM_W-1:0] level3_q;
  logic         [BLOCK_LANES-1:0][  DEQ_W-1:0] deq3_q;
  logic         [BLOCK_LANES-1:0]              neg3_q;
  wv_tq_block_t                                level4;
  wv_tq_block_t                                level4_q;
  wv_tq_block_t                                deq4;
  wv_tq_block_t                                deq4_q;
  logic         [BLOCK_LANES-1:0]              nonzero4;
  logic         [BLOCK_LANES-1:0]              nonzero4_q;

  // Raster position 0 always sits in lane 0, so the DC step needs no select.
  // A 4x4 block joins the 8x8 blocks here, ahead of the quantizer.
  logic                                        merge_quant_small;
  block_meta_t                                 quant_in_meta;

  assign merge_quant_small = valid_q[ST_COL_SMALL] && !meta_q[ST_COL_SMALL].block8;
  assign quant_in_meta = merge_quant_small ? meta_q[ST_COL_SMALL] : meta_q[ST_COL];
  assign coef = merge_quant_small ? transpose_block(
      1'b0, fwd_col_small
  ) : transpose_block(
      1'b1, fwd_col_large
  );

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        logic signed [ ELEM_W-1:0] value;
        logic        [ROUND_W-1:0] round;
        value = (quant_in_meta.block8 || lane < 16) ? $signed(coef[lane]) : '0;
        round = (lane == 0) ? quant_in_meta.dc_round : quant_in_meta.ac_round;
        neg1_q[lane]   <= value < 0;
        value1_q[lane] <= VALUE_W'(round) + (value < 0 ? -VALUE_W'(value) : VALUE_W'(value));
      end

      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        logic [RECIP_W-1:0] recip;
        recip = (lane == 0) ? meta_q[ST_Q1].dc_recip : meta_q[ST_Q1].ac_recip;
        prod2_q[lane] <= PROD_W'(value1_q[lane]) * PROD_W'(recip);
      end
      neg2_q <= neg1_q;

      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        wv_qstep_t step;
        step = (lane == 0) ? meta_q[ST_Q2].dc_step : meta_q[ST_Q2].ac_step;
        deq3_q[lane] <= DEQ_W'(level3[lane]) * DEQ_W'(step);
      end
      level3_q   <= level3;
      neg3_q     <= neg2_q;

      level4_q   <= level4;
      deq4_q     <= deq4;
      nonzero4_q <= nonzero4;
    end
  end

  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      level3[lane] = ELEM_W'(prod2_q[lane] >> 16);
    end
  end

  // Dequantization limit and signs
  always_comb begin
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      logic      [ELEM_W-1:0] level_mag;
      logic      [ DEQ_W-1:0] deq_mag;
      wv_qstep_t              step;
      step      = (lane == 0) ? meta_q[ST_Q3].dc_step : meta_q[ST_Q3].ac_step;
      level_mag = level3_q[lane];
      deq_mag   = deq3_q[lane];
      if (deq_mag > DEQ_W'(32767)) begin
        level_mag = level_mag - 1'b1;
        deq_mag   = deq_mag - DEQ_W'(step);
      end
      level4[lane]   = neg3_q[lane] ? -level_mag : level_mag;
      deq4[lane]     = neg3_q[lane] ? -ELEM_W'(deq_mag) : ELEM_W'(deq_mag);
      nonzero4[lane] = (level_mag != '0);
    end
  end

  // ===========================================================================
  // End of block
  // ===========================================================================
  logic [BLOCK_LANES-1:0][EOB_W-1:0] pos0_q;
  logic [     GROUPS-1:0][EOB_W-1:0] group_max;
  logic [      EOB_W-1:0]            block_eob;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        pos0_q[lane] <= nonzero4_q[lane] ? EOB_W
            '(scan_pos(meta_q[ST_Q4].block8 ? TX_8X8 : TX_4X4, meta_q[ST_Q4].tx_type, 10'(lane))) +
            1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_max[group] = '0;
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        if (pos0_q[group*GROUP_LANES+lane] > group_max[group]) begin
          group_max[group] = pos0_q[group*GROUP_LANES+lane];
        end
      end
    end
  end

  // ===========================================================================
  // Inverse transform
  // ===========================================================================
  logic                              merge_col_small;
  logic                              merge_rec_small;
  logic                              rec_in_valid;
  wv_tx_type_e  [SHORT_INV_PIPE-1:0] row_type;
  wv_tx_type_e  [SHORT_INV_PIPE-1:0] col_type;
  block_meta_t                       col_in_meta;
  block_meta_t                       rec_in_meta;
  wv_tq_block_t                      row_small;
  wv_tq_block_t                      row_large_data;
  wv_tq_block_t                      col_small;
  wv_tq_block_t                      col_large_data;
  wv_tq_block_t                      col_in;
  wv_tq_block_t                      rec_in;

  assign merge_col_small = valid_q[ST_R_SMALL] && !meta_q[ST_R_SMALL].block8;
  assign merge_rec_small = valid_q[ST_C_SMALL] && !meta_q[ST_C_SMALL].block8;
  assign col_in_meta = merge_col_small ? meta_q[ST_R_SMALL] : meta_q[ST_R_LARGE];
  assign rec_in_meta = merge_rec_small ? meta_q[ST_C_SMALL] : meta_q[ST_C_LARGE];
  assign rec_in_valid = merge_rec_small || valid_q[ST_C_LARGE];

  always_comb begin
    for (int stage = 0; stage < SHORT_INV_PIPE; stage++) begin
      row_type[stage] = meta_q[ST_Q4+stage].tx_type;
      if (stage == 0) begin
        col_type[stage] = col_in_meta.tx_type;
      end else begin
        col_type[stage] = meta_q[ST_C0+stage-1].tx_type;
      end
    end
  end

  wv_tq_short_inv #(
      .COLUMN(1'b0)
  ) u_row_inv (
      .clk_i       (clk_i),
      .advance_i   (advance),
      .stage_type_i(row_type),
      .in_data_i   (deq4_q),
      .small_data_o(row_small),
      .large_data_o(row_large_data)
  );

  assign col_in = merge_col_small ? transpose_block(
      1'b0, row_small
  ) : transpose_block(
      1'b1, row_large_data
  );

  wv_tq_short_inv #(
      .COLUMN(1'b1)
  ) u_col_inv (
      .clk_i       (clk_i),
      .advance_i   (advance),
      .stage_type_i(col_type),
      .in_data_i   (col_in),
      .small_data_o(col_small),
      .large_data_o(col_large_data)
  );

  assign rec_in = merge_rec_small ? transpose_block(
      1'b0, col_small
  ) : transpose_block(
      1'b1, col_large_data
  );

  // ===========================================================================
  // Reconstruction and error
  // ===========================================================================
  wv_tq_block_pix_t                                   rec1;
  wv_tq_block_pix_t                                   rec1_q;
  wv_tq_block_pix_t                                   src1_q;
  wv_tq_block_pix_t                                   rec2_q;
  wv_tq_block_pix_t                                   rec3_q;
  logic             [BLOCK_LANES-1:0][  SQUARE_W-1:0] square2_q;
  logic             [            1:0][HALF_SSE_W-1:0] half_sse;
  logic             [            1:0][HALF_SSE_W-1:0] half_sse3_q;

  assign sample_pop = rec_in_valid && advance;

  always_comb begin
    int unsigned shift;
    shift = rec_in_meta.block8 ? 5 : 4;
    for (int lane = 0; lane < BLOCK_LANES; lane++) begin
      logic signed [ELEM_W:0] residual_out;
      logic signed [ELEM_W:0] sum;
      residual_out = ($signed({rec_in[lane][ELEM_W-1], rec_in[lane]}) +
                      (17'sd1 <<< (shift - 1))) >>> shift;
      sum = residual_out + $signed({9'd0, sample_pred[lane]});
      if (!rec_in_meta.block8 && lane >= 16) begin
        rec1[lane] = '0;
      end else if (sum < 0) begin
        rec1[lane] = '0;
      end else if (sum > 255) begin
        rec1[lane] = 8'd255;
      end else begin
        rec1[lane] = PIX_W'(sum);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      rec1_q <= rec1;
      src1_q <= sample_src;

      for (int lane = 0; lane < BLOCK_LANES; lane++) begin
        logic signed [PIX_W:0] diff;
        diff = $signed({1'b0, src1_q[lane]}) - $signed({1'b0, rec1_q[lane]});
        square2_q[lane] <= SQUARE_W'(diff * diff);
      end
      rec2_q      <= rec1_q;

      half_sse3_q <= half_sse;
      rec3_q      <= rec2_q;
    end
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      half_sse[half] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        half_sse[half] += HALF_SSE_W'(square2_q[half*LANES+lane]);
      end
    end
  end

  // ===========================================================================
  // Stage valids and block fields
  // ===========================================================================
  always_comb begin
    block_eob = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (col_in_meta.group_max[group] > block_eob) begin
        block_eob = col_in_meta.group_max[group];
      end
    end

    valid_next = '0;
    meta_next  = meta_q;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage == ST_IN) begin
        valid_next[stage] = load;
        meta_next[stage]  = in_meta;
      end else if (stage == ST_Q1) begin
        valid_next[stage] = merge_quant_small || valid_q[ST_COL];
        meta_next[stage]  = quant_in_meta;
      end else if (stage == ST_C0) begin
        valid_next[stage] = merge_col_small || valid_q[ST_R_LARGE];
        meta_next[stage]  = col_in_meta;
      end else if (stage == ST_X1) begin
        valid_next[stage] = rec_in_valid;
        meta_next[stage]  = rec_in_meta;
      end else if (stage == ST_COL_SMALL + 1 || stage == ST_R_SMALL + 1 ||
                   stage == ST_C_SMALL + 1) begin
        valid_next[stage] = valid_q[stage-1] && meta_q[stage-1].block8;
        meta_next[stage]  = meta_q[stage-1];
      end else begin
        valid_next[stage] = valid_q[stage-1];
        meta_next[stage]  = meta_q[stage-1];
      end
    end
    meta_next[ST_Q4+2].group_max = group_max;
    meta_next[ST_C0].eob         = block_eob;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        meta_q[stage] <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= valid_next;
      meta_q  <= meta_next;
    end
  end

  // ===========================================================================
  // Output queues
  // ===========================================================================
  logic                                 coef_push_ready;
  logic                                 rec_push_ready;
  logic                                 rsp_push_ready;
  logic                                 done_push;
  // The queue levels are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(REC_DEPTH+1)-1:0] rec_level;
  logic       [$clog2(RSP_DEPTH+1)-1:0] rsp_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wv_tq_rsp_t                           rsp;

  assign advance = (!valid_q[ST_X3] || (rec_push_ready && rsp_push_ready)) &&
                   (!valid_q[ST_Q4] || coef_push_ready) &&
                   (!rec_in_valid || sample_valid);
  assign done_push = valid_q[ST_X3] && advance;

  // Levels wait here while the result of an older block is still on its way,
  // because the consumer takes levels block by block in request order. The
  // queue holds every block that can sit behind the quantizer.
  wv_tq_ram_fifo #(
      .WIDTH($bits(wv_tq_block_t)),
      .DEPTH(COEF_DEPTH)
  ) u_coef_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(valid_q[ST_Q4] && advance),
      .push_ready_o(coef_push_ready),
      .push_data_i (level4_q),
      .pop_valid_o (coef_valid_o),
      .pop_ready_i (coef_ready_i),
      .pop_data_o  (coef_o)
  );

  wv_fifo #(
      .WIDTH($bits(wv_tq_block_pix_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(done_push),
      .push_ready_o(rec_push_ready),
      .push_data_i (rec3_q),
      .pop_valid_o (rec_valid_o),
      .pop_ready_i (rec_ready_i),
      .pop_data_o  (rec_o),
      .level_o     (rec_level)
  );

  always_comb begin
    rsp.tag  = meta_q[ST_X3].tag;
    rsp.eob  = meta_q[ST_X3].eob;
    rsp.sse  = SSE_W'(half_sse3_q[0]) + SSE_W'(half_sse3_q[1]);
    rsp.rate = '0;
  end

  wv_fifo #(
      .WIDTH($bits(wv_tq_rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(done_push),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp),
      .pop_valid_o (rsp_valid_o),
      .pop_ready_i (rsp_ready_i),
      .pop_data_o  (rsp_o),
      .level_o     (rsp_level)
  );

endmodule : wv_tq_short
