// =============================================================================
// wv_md_ipath.sv : inter path of mode decision and its port sharing
// =============================================================================

module wv_md_ipath
  import wv_pkg::*;
  import wv_md_pkg::*;
  import wv_me_pkg::*;
  import wv_md_mc_pkg::*;
  import wv_md_mi_pkg::*;
  import wv_md_inter_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                stop_i,
    input  logic                                                pipe_start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the reference fields only
    input  wv_frame_cfg_t                                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // SB sequence
    input  logic                                                sb_start_i,
    input  logic                                                sb_end_i,
    input  logic                 [      SB_COL_W-1:0]           sb_col_i,
    input  logic                 [      SB_ROW_W-1:0]           sb_row_i,
    input  logic                 [      MI_COL_W-1:0]           mi_cols_i,
    input  logic                 [      MI_ROW_W-1:0]           mi_rows_i,
    input  logic                                                have_top_sb_i,
    input  logic                                                have_left_sb_i,
    input  logic                                                search_i,
    input  logic                 [               4:0]           satd_lambda_i,
    input  logic                 [    SRC_BANK_W-1:0]           src_bank_i,
    input  wv_md_copy_t                                         copy_i,
    output logic                                                me_bank_ready_o,
    input  logic                                                cand_done_i,
    // block engine
    input  wv_md_inter_req_t                                    blk_req_i,
    output wv_md_inter_rsp_t                                    blk_rsp_o,
    // motion estimation
    input  logic                                                me_md_cand_valid_i,
    input  logic                                                me_md_cand_bank_i,
    output logic                                                md_me_cand_done_o,
    output logic                                                md_me_cand_en_o,
    output logic                 [              10:0]           md_me_cand_addr_o,
    input  wv_me_cand_t                                         me_md_cand_data_i,
    output logic                                                md_me_win_rd_valid_o,
    input  logic                                                me_md_win_rd_ready_i,
    output wv_me_span_req_t                                     md_me_win_rd_o,
    input  logic                                                me_md_win_rd_valid_i,
    input  logic                 [ MC_SPAN_BYTES-1:0][     7:0] me_md_win_rd_data_i,
    output logic                                                md_me_win_done_o,
    output logic                                                md_me_pmv_en_o,
    output logic                 [               6:0]           md_me_pmv_addr_o,
    input  logic                 [              63:0]           me_md_pmv_data_i,
    // cost port, shared with the walkers
    input  logic                                                walk_cost_en_i,
    input  logic                 [   COST_ADDR_W-1:0]           walk_cost_addr_i,
    output logic                                                md_prob_cost_en_o,
    output logic                 [   COST_ADDR_W-1:0]           md_prob_cost_addr_o,
    input  logic                 [        COST_W-1:0]           prob_md_cost_i,
    // source port, shared with the transform block engine
    input  logic                                                txb_src_en_i,
    input  logic    [SRC_BANK_W+SRC_WADDR_W-1:0]                txb_src_addr_i,
    output logic                                                md_mem_src_en_o,
    output logic    [SRC_BANK_W+SRC_WADDR_W-1:0]                md_mem_src_addr_o,
    input  logic                 [             127:0]           mem_md_src_data_i,
    // transform block commands
    input  logic                                                txb_valid_i,
    input  logic                                                txb_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */  // position, size and plane only
    input  wv_md_txb_t                                          txb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // intra predictor requests and prediction beats into the engine
    input  logic                                                txb_ip_valid_i,
    output logic                                                txb_ip_ready_o,
    output logic                                                ip_valid_o,
    input  logic                                                ip_ready_i,
    input  logic                                                ip_pred_valid_i,
    output logic                                                ip_pred_ready_o,
    input  logic                 [              31:0][     7:0] ip_pred_i,
    output logic                                                pred_valid_o,
    input  logic                                                pred_ready_i,
    output logic                 [              31:0][     7:0] pred_o,
    // transform request
    input  wv_tq_req_t                                          txb_tq_req_i,
    output wv_tq_req_t                                          tq_req_o
);

  localparam int unsigned PRED_DEPTH = 32;
  localparam int unsigned KIND_DEPTH = 8;

  // ===========================================================================
  // Frame and SB state
  // ===========================================================================
  logic                                    inter_frame_q;
  logic [INTER_REFS-1:0]                   ref_enable_q;
  logic [INTER_REFS-1:0][DIM_W-1:0]        ref_width_q;
  logic [INTER_REFS-1:0][DIM_W-1:0]        ref_height_q;
  logic                                    use_prev_mvs_q;
  logic                                    me_bank_q;
  logic [MI_COL_W-1:0]                     tile_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inter_frame_q  <= 1'b0;
      ref_enable_q   <= '0;
      ref_width_q    <= '0;
      ref_height_q   <= '0;
      use_prev_mvs_q <= 1'b0;
      me_bank_q      <= 1'b0;
      tile_start_q   <= '0;
    end else begin
      if (pipe_start_i) begin
        inter_frame_q  <= (cfg_i.frame_type == FRAME_INTER);
        ref_enable_q   <= (cfg_i.frame_type == FRAME_INTER) ? cfg_i.ref_enable : '0;
        ref_width_q    <= cfg_i.ref_width;
        ref_height_q   <= cfg_i.ref_height;
        use_prev_mvs_q <= cfg_i.use_prev_mvs;
      end
      if (sb_start_i) begin
        me_bank_q <= me_md_cand_bank_i;
        if (!have_left_sb_i) begin
          tile_start_q <= MI_COL_W'({sb_col_i, 3'd0});
        end
      end
    end
  end

  // An inter SB also waits for a motion estimation bank, and both banks are
  // released together
  assign me_bank_ready_o   = !inter_frame_q || me_md_cand_valid_i;
  assign md_me_cand_done_o = inter_frame_q && cand_done_i;
  assign md_me_win_done_o  = inter_frame_q && cand_done_i;

  // ===========================================================================
  // Mode-info store and reference list
  // ===========================================================================
  logic                                mi_ready;
  wv_md_mi_pos_t   [MI_READS-1:0]      mi_pos;
  wv_md_mi_entry_t [MI_READS-1:0]      mi_entry;
  wv_md_mi_entry_t                     mi_write_entry;
  logic                                list_valid;
  wv_md_mvref_req_t                    list_req;
  logic                                list_res_valid;
  wv_md_mvref_res_t                    list_res;
  wv_md_inter_rsp_t                    rsp;

  assign mi_write_entry.ref_frame  = blk_req_i.block_inter ? rsp.ref_frame : REF_INTRA;
  assign mi_write_entry.inter_mode = blk_req_i.block_inter ? rsp.inter_mode : IMODE_NEAREST;
  assign mi_write_entry.mv         = blk_req_i.block_inter ? rsp.mv : '0;

  wv_md_mi u_mi (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stop_i       (stop_i),
      .sb_start_i   (sb_start_i),
      .sb_col_i     (sb_col_i),
      .have_top_i   (have_top_sb_i),
      .have_left_i  (have_left_sb_i),
      .sb_end_i     (sb_end_i),
      .ready_o      (mi_ready),
      .copy_i       (search_i ? copy_i : '0),
      .intra_load_i (1'b0),  // option lanes of 8x8 nodes, none in this walk
      .write_i      (search_i && blk_req_i.block_end),
      .write_shape_i(blk_req_i.shape),
      .write_entry_i(mi_write_entry),
      .read_pos_i   (mi_pos),
      .read_entry_o (mi_entry)
  );

  wv_md_mvref u_mvref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stop_i          (stop_i),
      .mi_rows_i       (mi_rows_i),
      .mi_cols_i       (mi_cols_i),
      .use_prev_mvs_i  (use_prev_mvs_q),
      .req_valid_i     (list_valid),
      .req_i           (list_req),
      .mi_pos_o        (mi_pos),
      .mi_entry_i      (mi_entry),
      .md_me_pmv_en_o  (md_me_pmv_en_o),
      .md_me_pmv_addr_o(md_me_pmv_addr_o),
      .me_md_pmv_data_i(me_md_pmv_data_i),
      .res_valid_o     (list_res_valid),
      .res_o           (list_res)
  );

  // ===========================================================================
  // First tier
  // ===========================================================================
  logic                                    inter_busy;
  logic                                    inter_cost_en;
  logic [COST_ADDR_W-1:0]                  inter_cost_addr;
  logic                                    inter_src_en;
  logic [SRC_BANK_W+SRC_WADDR_W-1:0]       inter_src_addr;
  logic                                    tier_job_valid;
  logic                                    tier_job_ready;
  wv_md_mc_job_t                           tier_job;
  logic                                    mc_pred_valid;
  logic                                    tier_beat;
  logic                                    tq_beat;
  wv_md_mc_beat_t                          mc_beat;
  logic [MC_LANES-1:0][7:0]                mc_pred;

  wv_md_inter u_inter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (stop_i),
      .inter_frame_i   (inter_frame_q),
      .ref_enable_i    (ref_enable_q),
      .ref_width_i     (ref_width_q),
      .ref_height_i    (ref_height_q),
      .sb_col_i        (sb_col_i),
      .sb_row_i        (sb_row_i),
      .tile_col_start_i(tile_start_q),
      .me_bank_i       (me_bank_q),
      .src_bank_i      (src_bank_i),
      .satd_lambda_i   (satd_lambda_i),
      .req_i           (blk_req_i),
      .rsp_o           (rsp),
      .busy_o          (inter_busy),
      .cand_en_o       (md_me_cand_en_o),
      .cand_addr_o     (md_me_cand_addr_o),
      .cand_data_i     (me_md_cand_data_i),
      .mvref_ready_i   (mi_ready),
      .mvref_valid_o   (list_valid),
      .mvref_req_o     (list_req),
      .mvref_valid_i   (list_res_valid),
      .mvref_res_i     (list_res),
      .cost_en_o       (inter_cost_en),
      .cost_addr_o     (inter_cost_addr),
      .cost_i          (prob_md_cost_i),
      .src_busy_i      (txb_src_en_i),
      .src_en_o        (inter_src_en),
      .src_addr_o      (inter_src_addr),
      .src_data_i      (mem_md_src_data_i),
      .mc_job_valid_o  (tier_job_valid),
      .mc_job_ready_i  (tier_job_ready),
      .mc_job_o        (tier_job),
      .mc_pred_valid_i (tier_beat),
      .mc_beat_i       (mc_beat),
      .mc_pred_i       (mc_pred)
  );

  assign blk_rsp_o = rsp;

  // The first tier reads the cost and source ports while its block engine
  // waits for the result, so no other read meets its own. The walkers'
  // partition rate reads fall into its list phase, which reads neither.
  assign md_prob_cost_en_o   = inter_cost_en || walk_cost_en_i;
  assign md_prob_cost_addr_o = inter_cost_en ? inter_cost_addr : walk_cost_addr_i;
  assign md_mem_src_en_o     = inter_src_en || txb_src_en_i;
  assign md_mem_src_addr_o   = inter_src_en ? inter_src_addr : txb_src_addr_i;

  // ===========================================================================
  // Inter transform blocks
  // ===========================================================================
  // An inter command asks no intra prediction. Its motion-compensated
  // prediction is formed for the command's own transform block when the
  // engine takes it. A loop command takes no prediction at all.
  logic cmd_inter;
  logic cmd_take;

  assign cmd_inter      = search_i && blk_req_i.txb_inter;
  assign cmd_take       = txb_valid_i && txb_ready_i && !txb_i.replay && !txb_i.loop;
  assign ip_valid_o     = txb_ip_valid_i && !cmd_inter;
  assign txb_ip_ready_o = cmd_inter || ip_ready_i;

  always_comb begin
    tq_req_o          = txb_tq_req_i;
    tq_req_o.is_inter = cmd_inter;
  end

  // Jobs of the taken inter commands
  wv_md_mc_job_t cmd_job;
  logic          job_push;
  logic          job_valid;
  logic          job_ready;
  logic          job_fits;
  logic          pack_push;
  wv_md_mc_job_t job;
  /* verilator lint_off UNUSEDSIGNAL */  // checked by the bound checker
  logic          size_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0]    size_bits;  // chroma, V component and transform size
  wv_tx_size_e   size_head;
  logic          comp_head;
  logic          chroma_head;

  assign size_head   = wv_tx_size_e'(size_bits[1:0]);
  assign comp_head   = size_bits[2];
  assign chroma_head = size_bits[3];

  always_comb begin
    cmd_job            = '0;
    cmd_job.ref_idx    = 2'(rsp.ref_frame) - 2'd1;
    cmd_job.chroma     = (txb_i.plane != PLANE_Y);
    cmd_job.planes     = (txb_i.plane == PLANE_V) ? 2'b10 : 2'b01;
    cmd_job.mv         = rsp.mv;
    if (txb_i.plane == PLANE_Y) begin
      cmd_job.x          = DIM_W'({sb_col_i, 6'd0}) + DIM_W'(txb_i.x);
      cmd_job.y          = DIM_W'({sb_row_i, 6'd0}) + DIM_W'(txb_i.y);
      cmd_job.width_log  = 3'(txb_i.tx_size) + 3'd2;
      cmd_job.height_log = 3'(txb_i.tx_size) + 3'd2;
    end else begin
      cmd_job.x          = DIM_W'({sb_col_i, 6'd0}) + DIM_W'({txb_i.x, 1'b0});
      cmd_job.y          = DIM_W'({sb_row_i, 6'd0}) + DIM_W'({txb_i.y, 1'b0});
      cmd_job.width_log  = 3'(txb_i.tx_size) + 3'd3;
      cmd_job.height_log = 3'(txb_i.tx_size) + 3'd3;
    end
  end

  assign job_push = cmd_take && cmd_inter;

  /* verilator lint_off UNUSEDSIGNAL */  // levels are not needed
  logic [$clog2(KIND_DEPTH+1)-1:0] job_level;
  logic [$clog2(KIND_DEPTH+1)-1:0] size_level;
  logic                            job_room;
  logic                            size_room;
  /* verilator lint_on UNUSEDSIGNAL */

  wv_fifo #(
      .WIDTH($bits(wv_md_mc_job_t)),
      .DEPTH(KIND_DEPTH)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (stop_i),
      .push_valid_i(job_push),
      .push_ready_o(job_room),
      .push_data_i (cmd_job),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_ready && !inter_busy && job_fits),
      .pop_data_o  (job),
      .level_o     (job_level)
  );

  // Plane and transform size of each job in the engine, for the packing of
  // its beats
  wv_fifo #(
      .WIDTH(4),
      .DEPTH(KIND_DEPTH)
  ) u_sizes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (stop_i),
      .push_valid_i(job_push),
      .push_ready_o(size_room),
      .push_data_i ({txb_i.plane != PLANE_Y, txb_i.plane == PLANE_V, txb_i.tx_size}),
      .pop_valid_o (size_valid),
      .pop_ready_i (tq_beat && mc_beat.last),
      .pop_data_o  (size_bits),
      .level_o     (size_level)
  );

  // ===========================================================================
  // Motion compensation engine
  // ===========================================================================
  logic                   mc_job_valid;
  logic                   mc_job_ready;
  wv_md_mc_job_t          mc_job;
  logic                   mc_hold;
  logic [$clog2(PRED_DEPTH+1)-1:0] pred_level_q;

  assign mc_job_valid   = inter_busy ? tier_job_valid : (job_valid && job_fits);
  assign mc_job         = inter_busy ? tier_job : job;
  assign tier_job_ready = inter_busy && mc_job_ready;
  assign job_ready      = mc_job_ready;

  // Transform beats of the head job, and the beats promised to the jobs in
  // the engine
  localparam int unsigned CREDIT_W = $clog2(PRED_DEPTH + 1) + 1;

  logic [         2:0] job_plane_log;
  logic [CREDIT_W-1:0] job_beats;
  logic [CREDIT_W-1:0] owed_q;
  logic                tq_take;

  assign job_plane_log = job.width_log - 3'(job.chroma);
  assign job_beats     = (job_plane_log <= 3'd2) ? CREDIT_W'(1)
                                                 : CREDIT_W'((1 << (2 * job_plane_log)) / 32);
  assign job_fits      = (CREDIT_W'(pred_level_q) + owed_q + job_beats <= CREDIT_W'(PRED_DEPTH));
  assign tq_take       = mc_job_valid && mc_job_ready && !inter_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (stop_i) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (tq_take ? job_beats : '0) - CREDIT_W'(pack_push);
    end
  end

  // Owner of each job in the engine. The transform commands of one block can
  // still be queued or in the engine when the next block starts its first
  // tier, so every beat goes to the owner of its job.
  logic mc_job_take;
  logic owner_valid;
  logic owner_tq;
  /* verilator lint_off UNUSEDSIGNAL */  // room is checked by the bound checker
  logic       owner_room;
  logic [2:0] owner_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mc_job_take = mc_job_valid && mc_job_ready;

  wv_fifo #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_owners (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (stop_i),
      .push_valid_i(mc_job_take),
      .push_ready_o(owner_room),
      .push_data_i (!inter_busy),
      .pop_valid_o (owner_valid),
      .pop_ready_i (mc_pred_valid && mc_beat.last),
      .pop_data_o  (owner_tq),
      .level_o     (owner_level)
  );

  assign tier_beat = mc_pred_valid && owner_valid && !owner_tq;
  assign tq_beat   = mc_pred_valid && owner_valid && owner_tq;

  // A transform job starts only when the prediction FIFO has room for every
  // beat of it and of the jobs before it, so the engine runs ahead of the
  // transform unit without a hold and a first tier never waits behind a held
  // job.
  assign mc_hold = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */  // the engine's idle flag is not needed here
  logic mc_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  wv_md_mc u_mc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (stop_i),
      .job_valid_i         (mc_job_valid),
      .job_ready_o         (mc_job_ready),
      .job_i               (mc_job),
      .busy_o              (mc_busy),
      .hold_i              (mc_hold),
      .md_me_win_rd_valid_o(md_me_win_rd_valid_o),
      .me_md_win_rd_ready_i(me_md_win_rd_ready_i),
      .md_me_win_rd_o      (md_me_win_rd_o),
      .me_md_win_rd_valid_i(me_md_win_rd_valid_i),
      .me_md_win_rd_data_i (me_md_win_rd_data_i),
      .pred_valid_o        (mc_pred_valid),
      .pred_beat_o         (mc_beat),
      .pred_o              (mc_pred)
  );

  // ===========================================================================
  // Transform beats of the inter prediction
  // ===========================================================================
  // A transform beat holds 32 samples in raster order: four rows of a 4x4
  // (16 samples) or of an 8x8, two rows of a 16x16 and one row of a 32x32.
  // A V job takes its samples from lanes 16 up, and a chroma 32x32 comes in
  // two half rows.
  logic [1:0]        pack_count_q;
  logic [31:0][7:0]  pack_q;
  logic [31:0][7:0]  pack_next;
  logic [1:0]        pack_last;
  logic [5:0]        pack_lanes;
  logic [31:0][7:0]  beat_lanes;

  always_comb begin
    unique case (size_head)
      TX_4X4: begin
        pack_lanes = 6'd4;
        pack_last  = 2'd3;
      end
      TX_8X8: begin
        pack_lanes = 6'd8;
        pack_last  = 2'd3;
      end
      TX_16X16: begin
        pack_lanes = 6'd16;
        pack_last  = 2'd1;
      end
      default: begin
        pack_lanes = chroma_head ? 6'd16 : 6'd32;
        pack_last  = chroma_head ? 2'd1 : 2'd0;
      end
    endcase
    for (int lane = 0; lane < 32; lane++) begin
      beat_lanes[lane] = (comp_head && lane < 16) ? mc_pred[lane+16] : mc_pred[lane];
    end
    pack_next = pack_q;
    for (int lane = 0; lane < 32; lane++) begin
      if (6'(lane) < pack_lanes) begin
        pack_next[(6'(pack_count_q)*pack_lanes+6'(lane))%32] = beat_lanes[lane];
      end
    end
    if (size_head == TX_4X4) begin
      for (int lane = 16; lane < 32; lane++) begin
        pack_next[lane] = 8'd0;
      end
    end
  end

  assign pack_push = tq_beat && (pack_count_q == pack_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_count_q <= '0;
    end else if (stop_i) begin
      pack_count_q <= '0;
    end else if (tq_beat) begin
      pack_count_q <= pack_push ? 2'd0 : pack_count_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tq_beat) begin
      pack_q <= pack_next;
    end
  end

  logic              mcp_valid;
  logic              mcp_ready;
  logic [31:0][7:0]  mcp_data;
  logic              mcp_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // room is kept by the credits, checked by assertion
  logic              pred_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // The 32 beats pass the flop limit, so they are held in a RAM
  wv_tq_ram_fifo #(
      .WIDTH(256),
      .DEPTH(PRED_DEPTH)
  ) u_pred (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (stop_i),
      .push_valid_i(pack_push),
      .push_ready_o(pred_room),
      .push_data_i (pack_next),
      .pop_valid_o (mcp_valid),
      .pop_ready_i (mcp_ready),
      .pop_data_o  (mcp_data)
  );

  // The level counts the beats in the RAM, in its read and in its output
  // queue, because the credits must cover every one of them.
  assign mcp_pop = mcp_valid && mcp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_level_q <= '0;
    end else if (stop_i) begin
      pred_level_q <= '0;
    end else if (pack_push != mcp_pop) begin
      pred_level_q <= pack_push ? pred_level_q + 1'b1 : pred_level_q - 1'b1;
    end
  end

  // ===========================================================================
  // Prediction source of each command, in command order
  // ===========================================================================
  logic                  kind_valid;
  logic [2:0]            kind_head;  // inter bit and transform size
  logic [TXB_BEAT_W-1:0] beat_q;
  logic                  beat_take;
  logic                  kind_last;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(KIND_DEPTH+1)-1:0] kind_level;
  logic                            kind_room;
  /* verilator lint_on UNUSEDSIGNAL */

  wv_fifo #(
      .WIDTH(3),
      .DEPTH(KIND_DEPTH)
  ) u_kinds (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (stop_i),
      .push_valid_i(cmd_take),
      .push_ready_o(kind_room),
      .push_data_i ({cmd_inter, txb_i.tx_size}),
      .pop_valid_o (kind_valid),
      .pop_ready_i (beat_take && kind_last),
      .pop_data_o  (kind_head),
      .level_o     (kind_level)
  );

  assign kind_last       = (beat_q == txb_last_beat(wv_tx_size_e'(kind_head[1:0])));
  assign pred_valid_o    = kind_valid && (kind_head[2] ? mcp_valid : ip_pred_valid_i);
  assign pred_o          = kind_head[2] ? mcp_data : ip_pred_i;
  assign beat_take       = pred_valid_o && pred_ready_i;
  assign mcp_ready       = kind_valid && kind_head[2] && pred_ready_i;
  assign ip_pred_ready_o = kind_valid && !kind_head[2] && pred_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (stop_i) begin
      beat_q <= '0;
    end else if (beat_take) begin
      beat_q <= kind_last ? '0 : beat_q + 1'b1;
    end
  end

endmodule : wv_md_ipath
