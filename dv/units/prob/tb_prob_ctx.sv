// =============================================================================
// tb_prob_ctx.sv : context store reset, load, commit and discard rules
// =============================================================================

module tb_prob_ctx;
  import wv_pkg::*;
  import tb_prob_rules_pkg::*;

  import "DPI-C" function int prob_ref_default(input int index);
  import "DPI-C" function int prob_ref_ctx_size();

  localparam int unsigned FRAMES = 160;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned SETUP_CYCLES = 863;  // load and cost table build
  localparam int DEFAULT_ID = -1;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 stop;
  logic                                 setup;
  logic                                 setup_done;
  logic                                 frame_end;
  logic                                 end_done;
  logic                                 commit;
  logic                                 discard;
  wv_frame_cfg_t                        enc_cfg;
  wv_frame_cfg_t                        commit_cfg;
  logic          [1:0]                  rd_en;
  logic          [1:0][PROB_ADDR_W-1:0] rd_addr;
  logic          [1:0][            7:0] rd_data;
  int unsigned                          cycles;
  int unsigned                          errors;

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
      .prob_tok_cnt_en_o     (),
      .prob_tok_cnt_addr_o   (),
      .tok_prob_cnt_data_i   ('0),
      .bsw_prob_rd_en_i      (rd_en),
      .bsw_prob_rd_addr_i    (rd_addr),
      .prob_bsw_rd_data_o    (rd_data),
      .bsw_prob_upd_en_i     (1'b0),
      .bsw_prob_upd_addr_i   ('0),
      .prob_bsw_upd_data_o   (),
      .prob_bsw_upd_tx_o     (),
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
  // Decoder view of the saved contexts, by the frame whose probabilities
  // each one holds
  // ===========================================================================
  int saved_id[4];
  int pend_id;
  bit pend_valid;
  wv_frame_cfg_t pend_cfg;

  function automatic void apply_commit(ref int ids[4], input wv_frame_cfg_t cfg, input int id);
    rule_t rule;
    rule = rules(cfg);
    if (rule.reset_all) begin
      for (int i = 0; i < 4; i++) ids[i] = DEFAULT_ID;
    end else if (rule.reset_zero) begin
      ids[0] = DEFAULT_ID;
    end
    if (rule.refresh) ids[rule.idx] = id;
  endfunction

  function automatic int expected_load(input wv_frame_cfg_t cfg);
    int view[4];
    rule_t rule;
    view = saved_id;
    if (pend_valid) apply_commit(view, pend_cfg, pend_id);
    rule = rules(cfg);
    if (rule.reset_all || (rule.reset_zero && rule.idx == 0)) return DEFAULT_ID;
    return view[rule.idx];
  endfunction

  // ===========================================================================
  // Stimulus helpers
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
    cfg.frame_type     = (pick < 15) ? FRAME_KEY : (pick < 35) ? FRAME_INTRA_ONLY : FRAME_INTER;
    cfg.show_frame     = (cfg.frame_type != FRAME_INTRA_ONLY);
    cfg.error_res      = ($urandom_range(99) < 12);
    cfg.reset_ctx      = 2'($urandom_range(3));
    cfg.refresh_ctx    = ($urandom_range(99) < 70);
    cfg.frame_parallel = 1'b1;
    cfg.frame_ctx_idx  = 2'($urandom_range(3));
    return cfg;
  endfunction

  // Byte of the signature a frame leaves in word 0 of its working set
  function automatic logic [7:0] signature(input int id, input int lane);
    return 8'((id * 37 + lane * 11 + 5) ^ 8'hA5);
  endfunction

  // Word 0 of the encode working set is overwritten here so that every frame
  // leaves its own context behind. With no counts the frame end changes no
  // probability, so the signature passes through to the pending context.
  task automatic mark_working_set(input int id);
    logic [127:0] word;
    for (int lane = 0; lane < 16; lane++) word[lane*8+:8] = signature(id, lane);
    if (u_dut.enc_set_q) begin
      u_dut.u_work_enc_ram.g_macros.g_row[2].g_col[0].u_macro.mem[0] = word[63:0];
      u_dut.u_work_enc_ram.g_macros.g_row[2].g_col[1].u_macro.mem[0] = word[127:64];
    end else begin
      u_dut.u_work_enc_ram.g_macros.g_row[0].g_col[0].u_macro.mem[0] = word[63:0];
      u_dut.u_work_enc_ram.g_macros.g_row[0].g_col[1].u_macro.mem[0] = word[127:64];
    end
  endtask

  // Byte of the encode working set, read behind the ports. A set spans two
  // 64-word macro rows.
  function automatic logic [7:0] enc_byte(input int index);
    logic [127:0] word;
    int           addr;
    addr = int'(u_dut.enc_set_q) * 128 + index / 16;
    case (addr / 64)
      0: begin
        word[63:0]   = u_dut.u_work_enc_ram.g_macros.g_row[0].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_work_enc_ram.g_macros.g_row[0].g_col[1].u_macro.mem[addr%64];
      end
      1: begin
        word[63:0]   = u_dut.u_work_enc_ram.g_macros.g_row[1].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_work_enc_ram.g_macros.g_row[1].g_col[1].u_macro.mem[addr%64];
      end
      2: begin
        word[63:0]   = u_dut.u_work_enc_ram.g_macros.g_row[2].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_work_enc_ram.g_macros.g_row[2].g_col[1].u_macro.mem[addr%64];
      end
      default: begin
        word[63:0]   = u_dut.u_work_enc_ram.g_macros.g_row[3].g_col[0].u_macro.mem[addr%64];
        word[127:64] = u_dut.u_work_enc_ram.g_macros.g_row[3].g_col[1].u_macro.mem[addr%64];
      end
    endcase
    return word[(index%16)*8+:8];
  endfunction

  function automatic int expected_byte(input int id, input int index);
    return (id != DEFAULT_ID && index < 16) ? int'(signature(id, index)) : prob_ref_default(index);
  endfunction

  // Compares the loaded encode working set with the context of a frame
  task automatic check_loaded(input int expect_id, input int frame, input bit full);
    int size;
    size = full ? prob_ref_ctx_size() : 16;
    for (int index = 0; index < size; index++) begin
      if (int'(enc_byte(index)) != expected_byte(expect_id, index)) begin
        errors++;
        if (errors < 10) begin
          $display("frame %0d loaded byte %0d is %0d, expected %0d (context of %0d)", frame, index,
                   enc_byte(index), expected_byte(expect_id, index), expect_id);
        end
      end
    end
  endtask

  // Reads the write-phase working set through both ports. With no counts the
  // frame end changes nothing, so it holds the frame's own marked context.
  task automatic check_write_set(input int id, input int frame, input bit full);
    int size;
    size = full ? prob_ref_ctx_size() : 16;
    for (int base = 0; base < size + 4; base += 2) begin
      @(negedge clk);
      for (int port = 0; port < 2; port++) begin
        rd_en[port]   = (base + port < size);
        rd_addr[port] = PROB_ADDR_W'(base + port);
      end
      // Data of the reads two cycles back
      if (base >= 4) begin
        for (int port = 0; port < 2; port++) begin
          int index;
          index = base - 4 + port;
          if (index < size && int'(rd_data[port]) != expected_byte(id, index)) begin
            errors++;
            if (errors < 10) begin
              $display("frame %0d byte %0d port %0d is %0d, expected %0d", frame, index, port,
                       rd_data[port], expected_byte(id, index));
            end
          end
        end
      end
    end
    @(negedge clk);
    rd_en = '0;
  endtask

  task automatic load(input wv_frame_cfg_t cfg, output int expect_id);
    int unsigned start;
    @(negedge clk);
    enc_cfg   = cfg;
    expect_id = expected_load(cfg);
    @(negedge clk);
    setup = 1'b1;
    start = cycles;
    @(negedge clk);
    setup = 1'b0;
    while (!setup_done) @(negedge clk);
    if (cycles - start != SETUP_CYCLES) begin
      errors++;
      $display("setup took %0d cycles, expected %0d", cycles - start, SETUP_CYCLES);
    end
  endtask

  // ===========================================================================
  // Frame sequence
  // ===========================================================================
  initial begin
    wv_frame_cfg_t cfg;
    int expect_id;
    int frame;
    int commits;
    int discards;
    int speculative;
    int restarts;
    errors      = 0;
    cycles      = 0;
    commits     = 0;
    discards    = 0;
    speculative = 0;
    restarts    = 0;
    rst_n       = 1'b0;
    stop        = 1'b0;
    setup       = 1'b0;
    frame_end   = 1'b0;
    commit      = 1'b0;
    discard     = 1'b0;
    rd_en       = '0;
    rd_addr     = '0;
    enc_cfg     = '0;
    commit_cfg  = '0;
    for (int i = 0; i < 4; i++) saved_id[i] = DEFAULT_ID;
    pend_valid = 1'b0;
    pend_id    = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (frame = 0; frame < FRAMES; frame++) begin
      bool_step : begin
        bit early;
        bit drop;
        cfg   = random_cfg();
        early = pend_valid && ($urandom_range(1) != 0);

        // Setup ahead of the previous frame's decision sees its pending state
        if (early) begin
          speculative++;
          load(cfg, expect_id);
        end

        // Previous frame commits or is dropped
        if (pend_valid) begin
          drop = ($urandom_range(99) < 25);
          @(negedge clk);
          commit_cfg = pend_cfg;
          if (drop) begin
            pulse(discard);
            discards++;
          end else begin
            pulse(commit);
            apply_commit(saved_id, pend_cfg, pend_id);
            commits++;
          end
          pend_valid = 1'b0;
          // A dropped frame restarts the frame behind it
          if (early && drop) begin
            restarts++;
            early = 1'b0;
          end
        end

        if (!early) load(cfg, expect_id);

        // A stop in the middle of a load leaves the store as it was
        if (frame % 23 == 11) begin
          pulse(setup);
          repeat ($urandom_range(60, 2)) @(negedge clk);
          pulse(stop);
          load(cfg, expect_id);
        end

        check_loaded(expect_id, frame, (frame % 8) == 0);
        mark_working_set(frame);
        pulse(frame_end);
        while (!end_done) @(negedge clk);
        check_write_set(frame, frame, (frame % 8) == 0);
        pend_valid = 1'b1;
        pend_id    = frame;
        pend_cfg   = cfg;
      end
    end

    $display("frames %0d, commits %0d, discards %0d, speculative loads %0d, restarts %0d", FRAMES,
             commits, discards, speculative, restarts);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $error("mismatch");
    end else if (discards == 0 || restarts == 0 || speculative == 0) begin
      $display("TEST FAILED: sequence missed discards or speculative loads");
      $error("coverage");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule : tb_prob_ctx
