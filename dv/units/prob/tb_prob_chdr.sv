// =============================================================================
// tb_prob_chdr.sv : compressed header bins parsed back against P_cur
// =============================================================================

module tb_prob_chdr;
  import wv_pkg::*;
  import wv_bsw_pkg::*;
  import tb_prob_rules_pkg::*;

  import "DPI-C" function int prob_ref_default(input int index);
  import "DPI-C" function void per_set_pre(
    input int index,
    input int value
  );
  import "DPI-C" function void per_set_count(
    input int word,
    input int index,
    input int value
  );
  import "DPI-C" function void per_clear_counts();
  import "DPI-C" function void per_run(
    input int adaptation,
    input int after_key,
    input int inter
  );
  import "DPI-C" function int per_pend(input int index);
  import "DPI-C" function void pcr_clear();
  import "DPI-C" function void pcr_bin(
    input int value,
    input int prob
  );
  import "DPI-C" function int pcr_check(input int inter);
  import "DPI-C" function int pcr_mode_updates();
  import "DPI-C" function int pcr_mv_updates();
  import "DPI-C" function int pcr_coef_updates();

  localparam int unsigned FRAMES = 40;
  localparam int unsigned BYTES = 2048;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned HEADER_CYCLES_MAX = 200_000;

  logic                            clk;
  logic                            rst_n;
  logic                            setup;
  logic                            setup_done;
  logic                            frame_end;
  logic                            end_done;
  logic                            commit;
  wv_frame_cfg_t                   enc_cfg;
  wv_frame_cfg_t                   commit_cfg;
  logic                            cnt_en;
  logic          [            9:0] cnt_addr;
  logic          [          119:0] cnt_data;
  logic                            upd_en;
  logic          [PROB_ADDR_W-1:0] upd_addr;
  logic          [            8:0] upd_data;
  logic          [            3:0] upd_tx;
  logic                            chdr_start;
  logic                            chdr_clear;
  logic                            chdr_inter;
  logic                            cmd_valid;
  logic                            cmd_ready;
  wv_bool_cmd_t                    cmd;
  int unsigned                     cycles;
  int unsigned                     errors;

  wv_prob u_prob (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .fctl_prob_stop_i      (1'b0),
      .fctl_prob_setup_i     (setup),
      .fctl_prob_enc_cfg_i   (enc_cfg),
      .prob_fctl_setup_done_o(setup_done),
      .fctl_prob_end_i       (frame_end),
      .prob_fctl_end_done_o  (end_done),
      .fctl_prob_commit_i    (commit),
      .fctl_prob_commit_cfg_i(commit_cfg),
      .fctl_prob_discard_i   (1'b0),
      .prob_tok_cnt_en_o     (cnt_en),
      .prob_tok_cnt_addr_o   (cnt_addr),
      .tok_prob_cnt_data_i   (cnt_data),
      .bsw_prob_rd_en_i      ('0),
      .bsw_prob_rd_addr_i    ('0),
      .prob_bsw_rd_data_o    (),
      .bsw_prob_upd_en_i     (upd_en),
      .bsw_prob_upd_addr_i   (upd_addr),
      .prob_bsw_upd_data_o   (upd_data),
      .prob_bsw_upd_tx_o     (upd_tx),
      .md_prob_cost_en_i     (1'b0),
      .md_prob_cost_addr_i   ('0),
      .prob_md_cost_o        (),
      .ie_prob_cost_en_i     (1'b0),
      .ie_prob_cost_addr_i   ('0),
      .prob_ie_cost_o        (),
      .tq_prob_cost_en_i     (1'b0),
      .tq_prob_cost_addr_i   ('0),
      .prob_tq_cost_o        ()
  );

  wv_bsw_chdr u_chdr (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .clear_i            (chdr_clear),
      .start_i            (chdr_start),
      .inter_i            (chdr_inter),
      .bsw_prob_upd_en_o  (upd_en),
      .bsw_prob_upd_addr_o(upd_addr),
      .prob_bsw_upd_data_i(upd_data),
      .prob_bsw_upd_tx_i  (upd_tx),
      .cmd_valid_o        (cmd_valid),
      .cmd_ready_i        (cmd_ready),
      .cmd_o              (cmd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $error("watchdog");
      $finish;
    end
  end

  // ===========================================================================
  // Count store stand-in and the coder's side of the bins
  // ===========================================================================
  logic [119:0] count_mem[1024];

  always @(posedge clk) begin
    if (cnt_en) cnt_data <= count_mem[cnt_addr];
  end

  int ready_percent;
  bit flushed;

  always @(negedge clk) begin
    cmd_ready = ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      if (cmd.flush) flushed <= 1'b1;
      else pcr_bin(int'(cmd.bit_value), int'(cmd.prob));
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  function automatic wv_frame_cfg_t random_cfg(input int frame);
    wv_frame_cfg_t cfg;
    int pick;
    cfg = '0;
    pick = $urandom_range(99);
    cfg.frame_type     = (frame == 0 || pick < 15) ? FRAME_KEY :
                         (pick < 30) ? FRAME_INTRA_ONLY : FRAME_INTER;
    cfg.show_frame = (cfg.frame_type != FRAME_INTRA_ONLY);
    cfg.refresh_ctx = ($urandom_range(99) < 80);
    cfg.frame_parallel = ($urandom_range(99) < 20);
    cfg.frame_ctx_idx = 2'($urandom_range(3));
    cfg.last_was_key = ($urandom_range(1) != 0);
    return cfg;
  endfunction

  function automatic int random_count(input int scale);
    int pick;
    pick = $urandom_range(99);
    if (pick < 30) return 0;
    if (pick < 60) return $urandom_range(30);
    return $urandom_range(scale);
  endfunction

  // Profiles: 0 every word, 1 as an inter frame of intra blocks (no inter
  // mode, reference or motion vector counts, intra_inter only 0), 2 sparse,
  // 3 none
  task automatic make_counts(input int profile);
    per_clear_counts();
    for (int word = 0; word < 1024; word++) begin
      int fields[5];
      bit fill;
      fill = (word < 673) && ((profile == 0) || ((profile == 1) && !(word >= 629 && word < 673)) ||
                              ((profile == 2) && ($urandom_range(99) < 5)));
      for (int f = 0; f < 5; f++) fields[f] = 0;
      if (fill && word < 576) begin
        for (int f = 0; f < 4; f++) fields[f] = random_count(3_000);
        fields[4] = fields[3] + random_count(3_000);
      end else if (fill && (word < 579 || (word >= 625 && word < 629))) begin
        fields[0] = random_count(3_000);
        fields[1] = (profile == 1 && word >= 625) ? 0 : random_count(3_000);
      end else if (fill) begin
        for (int f = 0; f < 5; f++) fields[f] = random_count(3_000);
      end
      for (int f = 0; f < 5; f++) begin
        count_mem[word][f*24+:24] = 24'(fields[f]);
        per_set_count(word, f, fields[f]);
      end
    end
  endtask

  // ===========================================================================
  // Frame sequence
  // ===========================================================================
  initial begin
    typedef int context_t[BYTES];
    context_t saved[4];
    context_t default_ctx;
    context_t pending;
    wv_frame_cfg_t cfg;
    wv_frame_cfg_t pend_cfg;
    bit pend_valid;
    int inter_frames;
    int quiet_inter_frames;
    int clears;

    errors             = 0;
    cycles             = 0;
    inter_frames       = 0;
    quiet_inter_frames = 0;
    clears             = 0;
    rst_n              = 1'b0;
    setup              = 1'b0;
    frame_end          = 1'b0;
    commit             = 1'b0;
    chdr_start         = 1'b0;
    chdr_clear         = 1'b0;
    chdr_inter         = 1'b0;
    enc_cfg            = '0;
    commit_cfg         = '0;
    ready_percent      = 100;
    flushed            = 1'b0;
    pend_valid         = 1'b0;
    foreach (count_mem[word]) count_mem[word] = '0;
    for (int index = 0; index < BYTES; index++) begin
      default_ctx[index] = (prob_ref_default(index) < 0) ? 0 : prob_ref_default(index);
    end
    for (int i = 0; i < 4; i++) saved[i] = default_ctx;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int frame = 0; frame < FRAMES; frame++) begin
      rule_t rule;
      context_t loaded;
      int profile;
      int header_cycles;
      int mode_before;
      int mv_before;

      // Commit the frame before, as the decoder would save it
      if (pend_valid) begin
        @(negedge clk);
        commit_cfg = pend_cfg;
        pulse(commit);
        rule = rules(pend_cfg);
        if (rule.reset_all) begin
          for (int i = 0; i < 4; i++) saved[i] = default_ctx;
        end else if (rule.reset_zero) begin
          saved[0] = default_ctx;
        end
        if (rule.refresh) saved[rule.idx] = pending;
        pend_valid = 1'b0;
      end

      cfg = random_cfg(frame);
      rule = rules(cfg);
      loaded = (rule.reset_all || (rule.reset_zero && rule.idx == 0)) ? default_ctx :
          saved[rule.idx];
      @(negedge clk);
      enc_cfg = cfg;
      pulse(setup);
      while (!setup_done) @(negedge clk);

      profile = (cfg.frame_type == FRAME_INTER) ? (frame % 4) : ((frame % 2) * 2);
      make_counts(profile);
      for (int index = 0; index < BYTES; index++) per_set_pre(index, loaded[index]);
      per_run(!cfg.error_res && !cfg.frame_parallel,
              (cfg.frame_type == FRAME_INTER) && cfg.last_was_key, cfg.frame_type == FRAME_INTER);
      pulse(frame_end);
      while (!end_done) @(negedge clk);

      // Code the header with a coder that stalls at random. Every fifth
      // frame is cleared part way and coded again from the start.
      ready_percent = (frame % 3 == 0) ? 100 : $urandom_range(20, 90);
      chdr_inter    = (cfg.frame_type == FRAME_INTER);
      if (frame % 5 == 2) begin
        pulse(chdr_start);
        repeat ($urandom_range(300, 10)) @(negedge clk);
        pulse(chdr_clear);
        repeat ($urandom_range(5, 1)) @(negedge clk);
        clears++;
      end
      pcr_clear();
      flushed     = 1'b0;
      mode_before = pcr_mode_updates();
      mv_before   = pcr_mv_updates();
      @(negedge clk);
      pulse(chdr_start);
      header_cycles = 0;
      while (!flushed && header_cycles < HEADER_CYCLES_MAX) begin
        @(negedge clk);
        header_cycles++;
      end
      if (!flushed) begin
        errors++;
        $display("frame %0d: compressed header did not end", frame);
      end
      repeat (2) @(negedge clk);
      errors += pcr_check(int'(chdr_inter));
      if (cfg.frame_type == FRAME_INTER) begin
        inter_frames++;
        if (profile == 1 && pcr_mv_updates() == mv_before) quiet_inter_frames++;
        if (profile == 1 && pcr_mv_updates() != mv_before) begin
          errors++;
          $display("frame %0d: motion vector update without motion vector counts", frame);
        end
      end
      $display("frame %0d type %0d profile %0d: header in %0d cycles", frame, cfg.frame_type,
               profile, header_cycles);

      for (int index = 0; index < BYTES; index++) pending[index] = per_pend(index);
      pend_valid = 1'b1;
      pend_cfg   = cfg;
    end

    $display(
        "inter frames %0d (%0d with intra blocks only), %0d headers cleared, updates: coefficient and skip %0d, mode %0d, mv %0d",
        inter_frames, quiet_inter_frames, clears, pcr_coef_updates(), pcr_mode_updates(),
        pcr_mv_updates());
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $error("mismatch");
    end else if (pcr_mode_updates() == 0 || pcr_mv_updates() == 0 || pcr_coef_updates() == 0 ||
                 quiet_inter_frames == 0 || clears == 0) begin
      $display("TEST FAILED: sequence missed updates of a group or an inter frame of intra blocks");
      $error("coverage");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule : tb_prob_chdr
