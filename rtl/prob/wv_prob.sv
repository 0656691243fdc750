// =============================================================================
// wv_prob.sv : probability engine, context store and working sets
// =============================================================================

module wv_prob
  import wv_pkg::*;
  import wv_prob_pkg::*;
  import wv_tok_pkg::CNT_ADDR_W;
  import wv_tok_pkg::CNT_WORD_W;
  import wv_prob_cost_pkg::BAND_W;
#(
    parameter bit ROI_EN = 1'b1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             fctl_prob_stop_i,
    // Encode phase
    input  logic                                             fctl_prob_setup_i,
    input  wv_frame_cfg_t                                    fctl_prob_enc_cfg_i,
    output logic                                             prob_fctl_setup_done_o,
    input  logic                                             fctl_prob_end_i,
    output logic                                             prob_fctl_end_done_o,
    // Commit and discard
    input  logic                                             fctl_prob_commit_i,
    input  wv_frame_cfg_t                                    fctl_prob_commit_cfg_i,
    input  logic                                             fctl_prob_discard_i,
    // Tokenizer counts
    output logic                                             prob_tok_cnt_en_o,
    output logic          [ CNT_ADDR_W-1:0]                  prob_tok_cnt_addr_o,
    input  logic          [ CNT_WORD_W-1:0]                  tok_prob_cnt_data_i,
    // Writer read ports, write-phase working set
    input  logic          [            1:0]                  bsw_prob_rd_en_i,
    input  logic          [            1:0][PROB_ADDR_W-1:0] bsw_prob_rd_addr_i,
    output logic          [            1:0][            7:0] prob_bsw_rd_data_o,
    // Writer update store port
    input  logic                                             bsw_prob_upd_en_i,
    input  logic          [PROB_ADDR_W-1:0]                  bsw_prob_upd_addr_i,
    output logic          [      UPD_W-1:0]                  prob_bsw_upd_data_o,
    output logic          [   TX_SIZES-1:0]                  prob_bsw_upd_tx_o,
    // Cost table reads, encode-phase frame
    input  logic                                             md_prob_cost_en_i,
    input  logic          [           15:0]                  md_prob_cost_addr_i,
    output logic          [           15:0]                  prob_md_cost_o,
    input  logic                                             ie_prob_cost_en_i,
    input  logic          [           15:0]                  ie_prob_cost_addr_i,
    output logic          [           15:0]                  prob_ie_cost_o,
    input  logic                                             tq_prob_cost_en_i,
    input  logic          [            6:0]                  tq_prob_cost_addr_i,
    output logic          [     BAND_W-1:0]                  prob_tq_cost_o,
    // segment tree
    input  logic          [   SEGMENTS-1:0][SEG_COUNT_W-1:0] md_prob_seg_count_i,
    output logic          [   SEGMENTS-2:0][            7:0] prob_bsw_seg_tree_o
);

  localparam int unsigned WORK_ADDR_W = CTX_WADDR_W + 1;
  localparam int unsigned POOL_ADDR_W = $clog2(POOL_SLOTS * CTX_WORDS);
  localparam int unsigned COPY_CNT_W = CTX_WADDR_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_LOAD_DONE,
    ST_END,
    ST_END_DONE
  } state_e;

  // ===========================================================================
  // Frame rules
  // ===========================================================================
  wv_ctx_rule_t enc_rule;
  wv_ctx_rule_t commit_rule;

  wv_prob_ctx_rule u_enc_rule (
      .cfg_i (fctl_prob_enc_cfg_i),
      .rule_o(enc_rule)
  );

  wv_prob_ctx_rule u_commit_rule (
      .cfg_i (fctl_prob_commit_cfg_i),
      .rule_o(commit_rule)
  );

  // ===========================================================================
  // Saved context pointers and the pending context
  // ===========================================================================
  wv_ctx_ptr_t  [ SAVED_CTXS-1:0] saved_ptr_q;
  logic                           pend_valid_q;
  logic         [POOL_SLOT_W-1:0] pend_slot_q;
  wv_ctx_rule_t                   pend_rule_q;
  logic                           enc_set_q;
  state_e                         state_q;
  logic         [ COPY_CNT_W-1:0] copy_count_q;
  logic                           copy_data_valid_q;
  logic         [CTX_WADDR_W-1:0] copy_data_word_q;
  wv_ctx_ptr_t                    load_src_q;
  logic         [POOL_SLOT_W-1:0] capture_slot_q;
  wv_ctx_ptr_t                    view_ptr;
  logic         [POOL_SLOT_W-1:0] free_slot;
  logic                           copy_issue;
  logic                           copy_last;

  // Context the decoder will hold at the loaded index once the frame in its
  // write phase has committed
  always_comb begin
    view_ptr = saved_ptr_q[enc_rule.idx];
    if (pend_valid_q && pend_rule_q.refresh && (pend_rule_q.idx == enc_rule.idx)) begin
      view_ptr.is_default = 1'b0;
      view_ptr.slot       = pend_slot_q;
    end else if (pend_valid_q && (pend_rule_q.reset_all ||
                                  (pend_rule_q.reset_zero && (enc_rule.idx == 2'd0)))) begin
      view_ptr.is_default = 1'b1;
      view_ptr.slot       = '0;
    end
    if (enc_rule.reset_all || (enc_rule.reset_zero && (enc_rule.idx == 2'd0))) begin
      view_ptr.is_default = 1'b1;
      view_ptr.slot       = '0;
    end
  end

  // Lowest pool slot no saved context points at. Five slots and four saved
  // contexts leave one free whenever no pending context is held.
  always_comb begin
    free_slot = '0;
    for (int slot = POOL_SLOTS - 1; slot >= 0; slot--) begin
      logic used;
      used = 1'b0;
      for (int idx = 0; idx < SAVED_CTXS; idx++) begin
        if (!saved_ptr_q[idx].is_default && (saved_ptr_q[idx].slot == POOL_SLOT_W'(slot))) begin
          used = 1'b1;
        end
      end
      if (!used) begin
        free_slot = POOL_SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int idx = 0; idx < SAVED_CTXS; idx++) begin
        saved_ptr_q[idx] <= '{is_default: 1'b1, slot: '0};
      end
    end else if (fctl_prob_commit_i && pend_valid_q) begin
      for (int idx = 0; idx < SAVED_CTXS; idx++) begin
        if (commit_rule.refresh && (commit_rule.idx == 2'(idx))) begin
          saved_ptr_q[idx] <= '{is_default: 1'b0, slot: pend_slot_q};
        end else if (commit_rule.reset_all || (commit_rule.reset_zero && (idx == 0))) begin
          saved_ptr_q[idx] <= '{is_default: 1'b1, slot: '0};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_slot_q  <= '0;
      pend_rule_q  <= '0;
    end else if (fctl_prob_stop_i || fctl_prob_commit_i || fctl_prob_discard_i) begin
      pend_valid_q <= 1'b0;
    end else if (state_q == ST_END_DONE) begin
      pend_valid_q <= 1'b1;
      pend_slot_q  <= capture_slot_q;
      pend_rule_q  <= enc_rule;
    end
  end

  // ===========================================================================
  // Load and frame-end sequencer
  // ===========================================================================
  logic end_done;

  assign copy_issue = (state_q == ST_LOAD) && (copy_count_q != COPY_CNT_W'(CTX_WORDS));
  assign copy_last  = copy_data_valid_q && (copy_data_word_q == CTX_WADDR_W'(CTX_WORDS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      copy_count_q   <= '0;
      load_src_q     <= '0;
      capture_slot_q <= '0;
      enc_set_q      <= 1'b0;
    end else if (fctl_prob_stop_i) begin
      state_q      <= ST_IDLE;
      copy_count_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          copy_count_q <= '0;
          if (fctl_prob_setup_i) begin
            state_q    <= ST_LOAD;
            load_src_q <= view_ptr;
          end else if (fctl_prob_end_i) begin
            state_q        <= ST_END;
            capture_slot_q <= free_slot;
          end
        end
        ST_LOAD: begin
          if (copy_issue) begin
            copy_count_q <= copy_count_q + 1'b1;
          end
          if (copy_last) begin
            state_q <= ST_LOAD_DONE;
          end
        end
        ST_END: begin
          if (end_done) begin
            state_q <= ST_END_DONE;
          end
        end
        ST_END_DONE: begin
          state_q   <= ST_IDLE;
          enc_set_q <= !enc_set_q;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Setup ends once the cost tables are built from the loaded set
  logic cost_build_done;

  assign prob_fctl_setup_done_o = cost_build_done;
  assign prob_fctl_end_done_o   = (state_q == ST_END_DONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_data_valid_q <= 1'b0;
      copy_data_word_q  <= '0;
    end else if (fctl_prob_stop_i) begin
      copy_data_valid_q <= 1'b0;
    end else begin
      copy_data_valid_q <= copy_issue;
      if (copy_issue) begin
        copy_data_word_q <= CTX_WADDR_W'(copy_count_q);
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  logic [          127:0] rom_data;
  logic [          127:0] pool_rdata;
  logic [          127:0] enc_rdata;
  logic [          127:0] load_data;
  logic                   pool_re;
  logic [POOL_ADDR_W-1:0] pool_raddr;
  logic                   pool_we;
  logic [POOL_ADDR_W-1:0] pool_waddr;
  logic                   work_we;
  logic [WORK_ADDR_W-1:0] work_waddr;
  logic                   load_from_rom_q;
  logic [          127:0] work_wdata;
  logic                   end_work_re;
  logic [CTX_WADDR_W-1:0] end_work_raddr;
  logic                   end_word_we;
  logic [CTX_WADDR_W-1:0] end_word_addr;
  logic [          127:0] end_cur_word;
  logic [          127:0] end_pend_word;
  logic                   end_upd_we;
  logic [PROB_ADDR_W-1:0] end_upd_waddr;
  logic [      UPD_W-1:0] end_upd_wdata;
  logic                   end_adapt;
  logic                   end_after_key;

  // ===========================================================================
  // Frame end
  // ===========================================================================
  assign end_adapt = !fctl_prob_enc_cfg_i.error_res && !fctl_prob_enc_cfg_i.frame_parallel;
  assign end_after_key = (fctl_prob_enc_cfg_i.frame_type == FRAME_INTER) &&
                         fctl_prob_enc_cfg_i.last_was_key;

  wv_prob_end u_end (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .stop_i             (fctl_prob_stop_i),
      .start_i            ((state_q == ST_IDLE) && fctl_prob_end_i && !fctl_prob_setup_i),
      .adapt_i            (end_adapt),
      .inter_i            (fctl_prob_enc_cfg_i.frame_type == FRAME_INTER),
      .after_key_i        (end_after_key),
      .done_o             (end_done),
      .end_work_re_o      (end_work_re),
      .end_work_raddr_o   (end_work_raddr),
      .work_end_rdata_i   (enc_rdata),
      .prob_tok_cnt_en_o  (prob_tok_cnt_en_o),
      .prob_tok_cnt_addr_o(prob_tok_cnt_addr_o),
      .tok_prob_cnt_data_i(tok_prob_cnt_data_i),
      .end_word_we_o      (end_word_we),
      .end_word_addr_o    (end_word_addr),
      .end_cur_word_o     (end_cur_word),
      .end_pend_word_o    (end_pend_word),
      .end_upd_we_o       (end_upd_we),
      .end_upd_waddr_o    (end_upd_waddr),
      .end_upd_wdata_o    (end_upd_wdata),
      .end_upd_tx_o       (prob_bsw_upd_tx_o)
  );

  // Update store, read by the writer for the compressed header
  logic [UPD_W-1:0] upd_rdata;
  logic [UPD_W-1:0] upd_data_q;

  wv_ram_1r1w #(
      .WIDTH(UPD_W),
      .DEPTH(CTX_WORDS * 16)
  ) u_upd_ram (
      .clk_i  (clk_i),
      .we_i   (end_upd_we),
      .waddr_i(end_upd_waddr),
      .wdata_i(end_upd_wdata),
      .re_i   (bsw_prob_upd_en_i),
      .raddr_i(bsw_prob_upd_addr_i),
      .rdata_o(upd_rdata)
  );

  always_ff @(posedge clk_i) begin
    upd_data_q <= upd_rdata;
  end

  assign prob_bsw_upd_data_o = upd_data_q;

  wv_prob_default_rom u_default_rom (
      .clk_i (clk_i),
      .en_i  (copy_issue && (state_q == ST_LOAD)),
      .addr_i(CTX_WADDR_W'(copy_count_q)),
      .data_o(rom_data)
  );

  assign pool_re    = copy_issue && (state_q == ST_LOAD) && !load_src_q.is_default;
  assign pool_raddr = POOL_ADDR_W'(load_src_q.slot * CTX_WORDS + CTX_WADDR_W'(copy_count_q));
  assign pool_we    = end_word_we && (state_q == ST_END);
  assign pool_waddr = POOL_ADDR_W'(capture_slot_q * CTX_WORDS + end_word_addr);

  wv_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(POOL_SLOTS * CTX_WORDS)
  ) u_pool_ram (
      .clk_i  (clk_i),
      .we_i   (pool_we),
      .waddr_i(pool_waddr),
      .wdata_i(end_pend_word),
      .re_i   (pool_re),
      .raddr_i(pool_raddr),
      .rdata_o(pool_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_from_rom_q <= 1'b0;
    end else if (state_q == ST_IDLE) begin
      load_from_rom_q <= view_ptr.is_default;
    end
  end

  // The frame end writes the frame's probabilities back in place. A word is
  // written only after its last byte was read, so no read sees a new word.
  assign load_data = load_from_rom_q ? rom_data : pool_rdata;
  assign work_we    = (copy_data_valid_q && (state_q == ST_LOAD)) || (end_word_we && (state_q == ST_END));
  assign work_waddr = (state_q == ST_END) ? {enc_set_q, end_word_addr} : {enc_set_q, copy_data_word_q};
  assign work_wdata = (state_q == ST_END) ? end_cur_word : load_data;

  // Encode-side copy, read by the capture
  wv_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(WORK_SETS * CTX_WORDS)
  ) u_work_enc_ram (
      .clk_i  (clk_i),
      .we_i   (work_we),
      .waddr_i(work_waddr),
      .wdata_i(work_wdata),
      .re_i   (end_work_re),
      .raddr_i({enc_set_q, end_work_raddr}),
      .rdata_o(enc_rdata)
  );

  // Writer copies, one per read port, so both coders read every cycle
  for (genvar port = 0; port < 2; port++) begin : g_writer_port
    logic [127:0] word_data;
    logic [  3:0] byte_sel_q;
    logic [  7:0] data_q;

    wv_ram_1r1w #(
        .WIDTH(128),
        .DEPTH(WORK_SETS * CTX_WORDS)
    ) u_work_rd_ram (
        .clk_i  (clk_i),
        .we_i   (work_we),
        .waddr_i(work_waddr),
        .wdata_i(work_wdata),
        .re_i   (bsw_prob_rd_en_i[port]),
        .raddr_i({!enc_set_q, bsw_prob_rd_addr_i[port][PROB_ADDR_W-1:4]}),
        .rdata_o(word_data)
    );

    always_ff @(posedge clk_i) begin
      if (bsw_prob_rd_en_i[port]) begin
        byte_sel_q <= bsw_prob_rd_addr_i[port][3:0];
      end
    end

    always_ff @(posedge clk_i) begin
      data_q <= word_data[byte_sel_q*8+:8];
    end

    assign prob_bsw_rd_data_o[port] = data_q;
  end

  // ===========================================================================
  // Bit-cost tables
  // ===========================================================================
  wv_prob_cost u_cost (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stop_i        (fctl_prob_stop_i),
      .setup_i       (fctl_prob_setup_i && (state_q == ST_IDLE)),
      .frame_intra_i (fctl_prob_enc_cfg_i.frame_type != FRAME_INTER),
      .load_we_i     (work_we),
      .load_word_i   (copy_data_word_q),
      .load_data_i   (load_data),
      .load_done_i   (state_q == ST_LOAD_DONE),
      .build_done_o  (cost_build_done),
      .md_cost_en_i  (md_prob_cost_en_i),
      .md_cost_addr_i(md_prob_cost_addr_i),
      .md_cost_o     (prob_md_cost_o),
      .ie_cost_en_i  (ie_prob_cost_en_i),
      .ie_cost_addr_i(ie_prob_cost_addr_i),
      .ie_cost_o     (prob_ie_cost_o),
      .tq_cost_en_i  (tq_prob_cost_en_i),
      .tq_cost_addr_i(tq_prob_cost_addr_i),
      .tq_cost_o     (prob_tq_cost_o)
  );

  // ===========================================================================
  // Segment tree probabilities
  // ===========================================================================
  wv_prob_seg #(
      .ROI_EN (ROI_EN),
      .COUNT_W(SEG_COUNT_W)
  ) u_seg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stop_i     (fctl_prob_stop_i),
      .end_i      ((state_q == ST_IDLE) && fctl_prob_end_i && !fctl_prob_setup_i),
      .count_i    (md_prob_seg_count_i),
      .tree_prob_o(prob_bsw_seg_tree_o)
  );

endmodule : wv_prob
