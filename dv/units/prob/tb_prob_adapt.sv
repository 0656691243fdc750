// =============================================================================
// tb_prob_adapt.sv : frame-end updates and adaptation against the reference
// =============================================================================

module tb_prob_adapt;
  import wv_pkg::*;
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
  import "DPI-C" function int per_cur(input int index);
  import "DPI-C" function int per_pend(input int index);
  import "DPI-C" function int per_upd(input int index);
  import "DPI-C" function int per_upd_tx(input int size);

  localparam int unsigned FRAMES = 48;
  localparam int unsigned BYTES = 2048;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned END_CYCLES_MAX = 4_600;

  logic                                             clk;
  logic                                             rst_n;
  logic                                             stop;
  logic                                             setup;
  logic                                             setup_done;
  logic                                             frame_end;
  logic                                             end_done;
  logic                                             commit;
  logic                                             discard;
  wv_frame_cfg_t                                    enc_cfg;
  wv_frame_cfg_t                                    commit_cfg;
  logic                                             cnt_en;
  logic          [            9:0]                  cnt_addr;
  logic          [          119:0]                  cnt_data;
  logic          [            1:0]                  rd_en;
  logic          [            1:0][PROB_ADDR_W-1:0] rd_addr;
  logic          [            1:0][            7:0] rd_data;
  logic                                             upd_en;
  logic          [PROB_ADDR_W-1:0]                  upd_addr;
  logic          [            8:0]                  upd_data;
  logic          [            3:0]                  upd_tx;
  int unsigned                                      cycles;
  int unsigned                                      errors;

  wv_prob u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .fctl_prob_stop_i      (stop),
      .fctl_prob_setup_i     (setup),
      .fctl_prob_enc_cfg_i   (enc_cfg),
      .prob_fctl_setup_done_o(setup_done),
      .fctl_prob_end_i       (frame_end),
      .prob_fctl_end_done_o  (end_done),
      .fctl_prob_commit_i    (commit),
      .fctl_prob_commit_cfg_i(commit_cfg),
      .fctl_prob_discard_i   (discard),
      .prob_tok_cnt_en_o     (cnt_en),
      .prob_tok_cnt_addr_o   (cnt_addr),
      .tok_prob_cnt_data_i   (cnt_data),
      .bsw_prob_rd_en_i      (rd_en),
      .bsw_prob_rd_addr_i    (rd_addr),
      .prob_bsw_rd_data_o    (rd_data),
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
  // Count store stand-in, one cycle of read latency
  // ===========================================================================
  logic [119:0] count_mem[1024];

  always @(posedge clk) begin
    if (cnt_en) cnt_data <= count_mem[cnt_addr];
  end

  // Counts are read only between the end request and its done pulse
  bit end_window;

  always @(posedge clk) begin
    if (cnt_en && !end_window) begin
      errors++;
      $display("count read outside the frame end");
    end
  end

  // ===========================================================================
  // Decoder view of the contexts
  // ===========================================================================
  typedef int context_t[BYTES];

  context_t saved[4];
  context_t pending;
  context_t default_ctx;
  bit pend_valid;
  wv_frame_cfg_t pend_cfg;

  task automatic apply_commit(ref context_t ctxs[4], input wv_frame_cfg_t cfg,
                              input context_t frame_ctx);
    rule_t rule;
    rule = rules(cfg);
    if (rule.reset_all) begin
      for (int i = 0; i < 4; i++) ctxs[i] = default_ctx;
    end else if (rule.reset_zero) begin
      ctxs[0] = default_ctx;
    end
    if (rule.refresh) ctxs[rule.idx] = frame_ctx;
  endtask

  task automatic expected_load(input wv_frame_cfg_t cfg, output context_t loaded);
    context_t view[4];
    rule_t rule;
    view = saved;
    if (pend_valid) apply_commit(view, pend_cfg, pending);
    rule = rules(cfg);
    if (rule.reset_all || (rule.reset_zero && rule.idx == 0)) loaded = default_ctx;
    else loaded = view[rule.idx];
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  function automatic wv_frame_cfg_t random_cfg();
    wv_frame_cfg_t cfg;
    int pick;
    cfg                = '0;
    pick               = $urandom_range(99);
    cfg.frame_type     = (pick < 25) ? FRAME_KEY : (pick < 65) ? FRAME_INTRA_ONLY : FRAME_INTER;
    cfg.show_frame     = (cfg.frame_type != FRAME_INTRA_ONLY);
    cfg.error_res      = ($urandom_range(99) < 10);
    cfg.reset_ctx      = 2'($urandom_range(3));
    cfg.refresh_ctx    = ($urandom_range(99) < 80);
    cfg.frame_parallel = cfg.error_res || ($urandom_range(99) < 25);
    cfg.frame_ctx_idx  = 2'($urandom_range(3));
    cfg.last_was_key   = ($urandom_range(1) != 0);
    return cfg;
  endfunction

  function automatic int random_count(input int scale);
    int pick;
    pick = $urandom_range(99);
    if (pick < 30) return 0;
    if (pick < 60) return $urandom_range(30);
    if (pick < 90) return $urandom_range(scale);
    return $urandom_range(scale * 64);
  endfunction

  // Dense counts everywhere, sparse counts in one transform size, or none
  task automatic make_counts(input int kind);
    int sparse_tx;
    int scale;
    per_clear_counts();
    sparse_tx = $urandom_range(3);
    scale     = (kind == 3) ? 4_000_000 : 3_000;
    for (int word = 0; word < 1024; word++) begin
      int fields[5];
      bit fill;
      fill = (word < 673) && ((kind == 0) || (kind == 3) ||
                              ((kind == 1) && (word / 144 == sparse_tx) && ($urandom_range(99) <
          4)) || ((kind == 1) && (word >= 576)));
      for (int f = 0; f < 5; f++) fields[f] = 0;
      if (fill && word < 576) begin
        for (int f = 0; f < 4; f++) fields[f] = random_count(scale);
        fields[4] = fields[3] + random_count(scale);
      end else if (fill && word < 579) begin
        fields[0] = random_count(scale);
        fields[1] = random_count(scale);
      end else if (fill) begin
        for (int f = 0; f < 5; f++) fields[f] = random_count(scale);
      end
      for (int f = 0; f < 5; f++) begin
        if (fields[f] > 24'hFFFFFF) fields[f] = 24'hFFFFFF;
        count_mem[word][f*24+:24] = 24'(fields[f]);
        per_set_count(word, f, fields[f]);
      end
    end
  endtask

  task automatic load(input wv_frame_cfg_t cfg, output context_t loaded);
    @(negedge clk);
    enc_cfg = cfg;
    expected_load(cfg, loaded);
    pulse(setup);
    while (!setup_done) @(negedge clk);
  endtask

  // ===========================================================================
  // Checks through the writer ports
  // ===========================================================================
  task automatic check_write_set(input int frame);
    for (int size = 0; size < 4; size++) begin
      if (int'(upd_tx[size]) != per_upd_tx(size)) begin
        errors++;
        $display("frame %0d update_probs[%0d] is %0d, expected %0d", frame, size, upd_tx[size],
                 per_upd_tx(size));
      end
    end
    for (int base = 0; base < BYTES + 4; base += 2) begin
      @(negedge clk);
      for (int port = 0; port < 2; port++) begin
        rd_en[port]   = (base + port < BYTES);
        rd_addr[port] = PROB_ADDR_W'(base + port);
      end
      upd_en   = (base < BYTES);
      upd_addr = PROB_ADDR_W'(base);
      if (base >= 4) begin
        int index;
        for (int port = 0; port < 2; port++) begin
          index = base - 4 + port;
          if (index < BYTES && int'(rd_data[port]) != per_cur(index)) begin
            errors++;
            if (errors < 20) begin
              $display("frame %0d probability %0d is %0d, expected %0d", frame, index,
                       rd_data[port], per_cur(index));
            end
          end
        end
        index = base - 4;
        if (index < BYTES && int'(upd_data) != per_upd(index)) begin
          errors++;
          if (errors < 20) begin
            $display("frame %0d update %0d is %h, expected %h", frame, index, upd_data, per_upd(
                     index));
          end
        end
      end
    end
    @(negedge clk);
    rd_en  = '0;
    upd_en = 1'b0;
  endtask

  // Byte of the pending context, read from its pool slot behind the ports.
  // A slot spans two 64-word macro rows.
  function automatic int pool_byte(input int slot, input int index);
    logic [127:0] word;
    int           addr;
    addr = slot * 128 + index / 16;
    case (addr / 64)
      0: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[0].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[0].g_col[1].u_macro.mem[addr%64];
      end
      1: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[1].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[1].g_col[1].u_macro.mem[addr%64];
      end
      2: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[2].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[2].g_col[1].u_macro.mem[addr%64];
      end
      3: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[3].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[3].g_col[1].u_macro.mem[addr%64];
      end
      4: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[4].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[4].g_col[1].u_macro.mem[addr%64];
      end
      5: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[5].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[5].g_col[1].u_macro.mem[addr%64];
      end
      6: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[6].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[6].g_col[1].u_macro.mem[addr%64];
      end
      7: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[7].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[7].g_col[1].u_macro.mem[addr%64];
      end
      8: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[8].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[8].g_col[1].u_macro.mem[addr%64];
      end
      default: begin
        word[63:0]   = u_dut.u_pool_ram.g_macros.g_row[9].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_pool_ram.g_macros.g_row[9].g_col[1].u_macro.mem[addr%64];
      end
    endcase
    return int'(word[(index%16)*8+:8]);
  endfunction

  // The pending context against the reference, every byte
  task automatic check_pending(input int frame);
    int slot;
    slot = int'(u_dut.pend_slot_q);
    if (!u_dut.pend_valid_q) begin
      errors++;
      $display("frame %0d has no pending context after its frame end", frame);
      return;
    end
    for (int index = 0; index < BYTES; index++) begin
      if (pool_byte(slot, index) != per_pend(index)) begin
        errors++;
        if (errors < 20) begin
          $display("frame %0d pending byte %0d is %0d, expected %0d", frame, index, pool_byte(
                   slot, index), per_pend(index));
        end
      end
    end
  endtask

  // ===========================================================================
  // Frame sequence
  // ===========================================================================
  initial begin
    wv_frame_cfg_t cfg;
    context_t loaded;
    int commits;
    int discards;
    int restarts;
    int stops;
    int updates;
    int mode_updates;
    int mv_updates;
    int tx_updates;
    int adapted;
    int end_cycles;
    int end_cycles_max;
    errors         = 0;
    cycles         = 0;
    commits        = 0;
    discards       = 0;
    restarts       = 0;
    stops          = 0;
    updates        = 0;
    mode_updates   = 0;
    mv_updates     = 0;
    tx_updates     = 0;
    adapted        = 0;
    end_cycles_max = 0;
    end_window     = 1'b0;
    rst_n          = 1'b0;
    stop           = 1'b0;
    setup          = 1'b0;
    frame_end      = 1'b0;
    commit         = 1'b0;
    discard        = 1'b0;
    rd_en          = '0;
    rd_addr        = '0;
    upd_en         = 1'b0;
    upd_addr       = '0;
    enc_cfg        = '0;
    commit_cfg     = '0;
    foreach (count_mem[word]) count_mem[word] = '0;
    for (int index = 0; index < BYTES; index++) begin
      default_ctx[index] = (prob_ref_default(index) < 0) ? 0 : prob_ref_default(index);
    end
    for (int i = 0; i < 4; i++) saved[i] = default_ctx;
    pend_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int frame = 0; frame < FRAMES; frame++) begin
      bit early;
      bit drop;
      cfg   = random_cfg();
      early = pend_valid && ($urandom_range(1) != 0);

      // Setup ahead of the previous frame's decision sees its pending state
      if (early) load(cfg, loaded);

      if (pend_valid) begin
        drop = ($urandom_range(99) < 25);
        @(negedge clk);
        commit_cfg = pend_cfg;
        if (drop) begin
          pulse(discard);
          discards++;
        end else begin
          pulse(commit);
          apply_commit(saved, pend_cfg, pending);
          commits++;
        end
        pend_valid = 1'b0;
        if (early && drop) begin
          restarts++;
          early = 1'b0;
        end
      end
      if (!early) load(cfg, loaded);

      make_counts(frame % 4);
      for (int index = 0; index < BYTES; index++) per_set_pre(index, loaded[index]);
      per_run(!cfg.error_res && !cfg.frame_parallel,
              (cfg.frame_type == FRAME_INTER) && cfg.last_was_key, cfg.frame_type == FRAME_INTER);

      // A stop in the middle of the frame end drops the frame, which is
      // then encoded again
      if (frame % 7 == 3) begin
        end_window = 1'b1;
        pulse(frame_end);
        repeat ($urandom_range(4000, 2)) @(negedge clk);
        pulse(stop);
        end_window = 1'b0;
        stops++;
        load(cfg, loaded);
      end

      end_window = 1'b1;
      pulse(frame_end);
      end_cycles = 1;
      while (!end_done) begin
        @(negedge clk);
        end_cycles++;
      end
      end_window = 1'b0;
      if (end_cycles > end_cycles_max) end_cycles_max = end_cycles;
      check_write_set(frame);
      check_pending(frame);

      for (int size = 0; size < 4; size++) tx_updates += per_upd_tx(size);
      for (int index = 0; index < BYTES; index++) begin
        updates += (per_upd(index) != 0);
        if (index >= 1743 && index < 1970) mode_updates += (per_upd(index) != 0);
        if (index >= 1970 && index < 2035) mv_updates += (per_upd(index) != 0);
        pending[index] = per_pend(index);
        adapted += (pending[index] != per_cur(index));
      end
      pend_valid = 1'b1;
      pend_cfg   = cfg;
    end

    $display("frames %0d, commits %0d, discards %0d, restarts %0d, stops %0d", FRAMES, commits,
             discards, restarts, stops);
    $display(
        "updates %0d (mode %0d, mv %0d), update_probs set %0d, adapted bytes %0d, frame end %0d cycles",
        updates, mode_updates, mv_updates, tx_updates, adapted, end_cycles_max);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $error("mismatch");
    end else if (discards == 0 || restarts == 0 || updates == 0 || adapted == 0 ||
                 mode_updates == 0 || mv_updates == 0 ||
                 tx_updates == 0 || tx_updates == 4 * FRAMES) begin
      $display("TEST FAILED: sequence missed discards, restarts, updates or adaptation");
      $error("coverage");
    end else if (end_cycles_max > END_CYCLES_MAX) begin
      $display("TEST FAILED: frame end took %0d cycles", end_cycles_max);
      $error("cycles");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule : tb_prob_adapt
