// =============================================================================
// tb_tok.sv : tokenizer testbench against the reference model
// =============================================================================

module tb_tok;

  import wv_pkg::*;
  import wv_tok_pkg::*;

  import "DPI-C" function int tok_ref_frame(
    input int seed,
    input int sb_cols,
    input int sb_rows,
    input int tile_log2,
    input int seg_enable,
    input int inter,
    input int max_blocks
  );
  import "DPI-C" function int tok_ref_item_count(input int sb);
  import "DPI-C" function void tok_ref_item(
    input int sb,
    input int index,
    output bit [127:0] item
  );
  import "DPI-C" function void tok_ref_coef_word(
    input int sb,
    input int word,
    output bit [511:0] data
  );
  import "DPI-C" function int tok_ref_beats(input int tile);
  import "DPI-C" function int tok_ref_rec(
    input int tile,
    input int index
  );
  import "DPI-C" function int tok_ref_count(
    input int word,
    input int field
  );
  import "DPI-C" function int tok_ref_inter_missing();

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MAX_SBS = 32;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                                    pipe_start;
  wv_frame_cfg_t                           cfg;
  logic                                    stop;
  logic                                    done;
  logic                                    overflow;
  logic                                    bank_valid;
  logic          [    MP_BANK_W-1:0]       bank;
  logic                                    bank_done;
  logic          [  ITEM_PORT_W-1:0]       item_addr;
  logic                                    item_en;
  logic          [       ITEM_W-1:0]       item_data;
  logic          [  COEF_PORT_W-1:0]       coef_addr;
  logic                                    coef_en;
  logic          [  COEF_DATA_W-1:0]       coef_data;
  logic                                    cmd_valid;
  logic                                    cmd_ready;
  wv_dma_cmd_t                             cmd;
  logic                                    wr_valid;
  logic                                    wr_ready;
  wv_dma_wdata_t                           wr_data;
  logic          [MAX_TILE_COLS-1:0][31:0] tile_beats;
  logic                                    cnt_en;
  logic          [   CNT_ADDR_W-1:0]       cnt_addr;
  logic          [   CNT_WORD_W-1:0]       cnt_data;

  wv_tok dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .fctl_tok_pipe_start_i (pipe_start),
      .fctl_tok_enc_cfg_i    (cfg),
      .fctl_tok_stop_i       (stop),
      .tok_fctl_done_o       (done),
      .tok_fctl_overflow_o   (overflow),
      .md_tok_bank_valid_i   (bank_valid),
      .md_tok_bank_i         (bank),
      .tok_md_bank_done_o    (bank_done),
      .tok_md_item_addr_o    (item_addr),
      .tok_md_item_en_o      (item_en),
      .md_tok_item_data_i    (item_data),
      .tok_md_coef_addr_o    (coef_addr),
      .tok_md_coef_en_o      (coef_en),
      .md_tok_coef_data_i    (coef_data),
      .tok_mem_wr_cmd_valid_o(cmd_valid),
      .mem_tok_wr_cmd_ready_i(cmd_ready),
      .tok_mem_wr_cmd_o      (cmd),
      .tok_mem_wr_valid_o    (wr_valid),
      .mem_tok_wr_ready_i    (wr_ready),
      .tok_mem_wr_data_o     (wr_data),
      .tok_bsw_tile_beats_o  (tile_beats),
      .prob_tok_cnt_en_i     (cnt_en),
      .prob_tok_cnt_addr_i   (cnt_addr),
      .tok_prob_cnt_data_o   (cnt_data)
  );

  // ===========================================================================
  // Failure reporting
  // ===========================================================================
  int errors = 0;
  string first_error = "";

  function automatic void fail(input string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("ERROR: %s", text);
  endfunction

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // M-to-P bank model, two banks in ring order
  // ===========================================================================
  logic [     ITEM_W-1:0] item_mem  [2][     ITEM_DEPTH];
  logic [COEF_DATA_W-1:0] coef_mem  [2][COEF_BANK_WORDS];
  int                     sbs_total;
  int                     sb_filled;
  int                     sb_head;
  logic                   feeding;

  task automatic fill_bank(input int sb);
    bit [127:0] item;
    bit [511:0] data;
    for (int index = 0; index < ITEM_DEPTH; index++) begin
      item_mem[sb%2][index] = '1;
    end
    for (int index = 0; index < tok_ref_item_count(sb); index++) begin
      tok_ref_item(sb, index, item);
      item_mem[sb%2][index] = item;
    end
    for (int word = 0; word < COEF_BANK_WORDS; word++) begin
      tok_ref_coef_word(sb, word, data);
      coef_mem[sb%2][word] = data;
    end
  endtask

  always @(posedge clk) begin
    if (item_en) item_data <= item_mem[item_addr[ITEM_ADDR_W]][item_addr[ITEM_ADDR_W-1:0]];
    else item_data <= 'x;
    if (coef_en) coef_data <= coef_mem[coef_addr[COEF_WADDR_W]][coef_addr[COEF_WADDR_W-1:0]];
    else coef_data <= 'x;
  end

  assign bank_valid = feeding && (sb_head < sb_filled);
  assign bank       = MP_BANK_W'(sb_head % 2);

  // Producer fills a bank once its previous superblock was released
  initial begin
    feeding   = 1'b0;
    sb_filled = 0;
    sb_head   = 0;
    forever begin
      @(posedge clk);
      if (feeding && (sb_filled < sbs_total) && (sb_filled < sb_head + 2) && ($urandom % 4 == 0)) begin
        fill_bank(sb_filled);
        sb_filled++;
      end
      if (bank_done) begin
        if (!bank_valid) fail("bank released while none was valid");
        sb_head++;
      end
    end
  end

  // ===========================================================================
  // Memory model for the sym client
  // ===========================================================================
  logic        [127:0] dram               [longint];
  wv_dma_cmd_t         cmd_queue          [$];
  int                  beat_in_cmd = 0;
  int                  ready_percent = 70;
  axi_addr_t           region_low;
  axi_addr_t           region_high;

  always @(posedge clk) begin
    cmd_ready <= ($urandom % 100) < ready_percent;
    wr_ready  <= ($urandom % 100) < ready_percent;
    if (cmd_valid && cmd_ready) begin
      if (cmd.beats == 0 || cmd.beats > 16) fail($sformatf("command of %0d beats", cmd.beats));
      if (cmd.addr < region_low || cmd.addr + cmd.beats * 16 > region_high) begin
        fail($sformatf("command at %h outside the symbol half", cmd.addr));
      end
      cmd_queue.push_back(cmd);
    end
    if (wr_valid && wr_ready) begin
      if (cmd_queue.size() == 0) begin
        fail("data beat before its command");
      end else begin
        dram[longint'(cmd_queue[0].addr)+beat_in_cmd*16] = wr_data.data;
        if (wr_data.strb != '1) fail("partial strobe");
        if (wr_data.last != (beat_in_cmd + 1 == cmd_queue[0].beats)) fail("last flag misplaced");
        beat_in_cmd++;
        if (beat_in_cmd == cmd_queue[0].beats) begin
          void'(cmd_queue.pop_front());
          beat_in_cmd = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Frame runs
  // ===========================================================================
  int done_seen;
  int overflow_seen;
  int busy_cycles;
  int elem_cycles;

  // Walk throughput: elements leaving per cycle with an item waiting
  always @(posedge clk) begin
    if (dut.u_walk.item_valid) busy_cycles++;
    if (dut.u_walk.dispatch) elem_cycles++;
  end

  always @(posedge clk) begin
    if (done) done_seen++;
    if (overflow) overflow_seen++;
  end

  task automatic start_frame(input int seed, input int sb_cols, input int sb_rows,
                             input int tile_log2, input int seg_enable, input int max_blocks,
                             input logic [31:0] half_size, input bit inter = 1'b0);
    sbs_total =
        tok_ref_frame(seed, sb_cols, sb_rows, tile_log2, seg_enable, int'(inter), max_blocks);
    cfg = '0;
    cfg.frame_type = inter ? FRAME_INTER : FRAME_KEY;
    cfg.sb_cols = (SB_COL_W + 1)'(sb_cols);
    cfg.sb_rows = (SB_ROW_W + 1)'(sb_rows);
    cfg.tile_cols_log2 = TILE_LOG2_W'(tile_log2);
    cfg.seg_enable = seg_enable[0];
    cfg.sym_base = axi_addr_t'(40'h12_3450_0000);
    cfg.sym_half_size = half_size;
    region_low = cfg.sym_base;
    region_high = cfg.sym_base + half_size;
    dram.delete();
    sb_filled     = 0;
    sb_head       = 0;
    busy_cycles   = 0;
    elem_cycles   = 0;
    done_seen     = 0;
    overflow_seen = 0;
    @(posedge clk);
    pipe_start <= 1'b1;
    @(posedge clk);
    pipe_start <= 1'b0;
    feeding    <= 1'b1;
  endtask

  task automatic check_frame(input int tile_log2);
    int region_beats = (cfg.sym_half_size >> tile_log2) / 16;
    for (int tile = 0; tile < MAX_TILE_COLS; tile++) begin
      int beats = (tile < (1 << tile_log2)) ? tok_ref_beats(tile) : 0;
      if (tile_beats[tile] != 32'(beats)) begin
        fail($sformatf("tile %0d wrote %0d beats, expected %0d", tile, tile_beats[tile], beats));
        continue;
      end
      for (int beat = 0; beat < beats; beat++) begin
        longint addr = longint'(cfg.sym_base) + longint'(tile * region_beats + beat) * 16;
        logic [127:0] expected;
        for (int lane = 0; lane < 4; lane++) begin
          expected[lane*32+:32] = 32'(tok_ref_rec(tile, beat * 4 + lane));
        end
        if (!dram.exists(addr)) begin
          fail($sformatf("tile %0d beat %0d never written", tile, beat));
          break;
        end else if (dram[addr] !== expected) begin
          fail($sformatf("tile %0d beat %0d: got %h expected %h", tile, beat, dram[addr], expected
               ));
          break;
        end
      end
    end

    // Count store
    for (int word = 0; word < CNT_DEPTH; word++) begin
      @(posedge clk);
      cnt_en   <= 1'b1;
      cnt_addr <= CNT_ADDR_W'(word);
      @(posedge clk);
      cnt_en <= 1'b0;
      @(negedge clk);
      for (int field = 0; field < CNT_FIELDS; field++) begin
        int expected = tok_ref_count(word, field);
        if (cnt_data[field*CNT_W+:CNT_W] != CNT_W'(expected)) begin
          fail($sformatf(
               "count word %0d field %0d: got %0d expected %0d",
               word,
               field,
               cnt_data[field*CNT_W+:CNT_W],
               expected
               ));
        end
      end
    end
  endtask

  task automatic run_frame(input int seed, input int sb_cols, input int sb_rows,
                           input int tile_log2, input int seg_enable, input int max_blocks,
                           input bit inter = 1'b0);
    start_frame(seed, sb_cols, sb_rows, tile_log2, seg_enable, max_blocks, 32'h0010_0000, inter);
    wait (done_seen != 0);
    feeding <= 1'b0;
    repeat (4) @(posedge clk);
    if (done_seen != 1) fail("done pulsed more than once");
    if (overflow_seen != 0) fail("overflow on a frame that fits");
    if (sb_head != sbs_total) fail($sformatf("%0d of %0d banks released", sb_head, sbs_total));
    check_frame(tile_log2);
    $display("%s frame %0dx%0d tiles %0d seg %0d checked, %0d records in %0d busy cycles",
             inter ? "inter" : "key", sb_cols, sb_rows, 1 << tile_log2, seg_enable, elem_cycles,
             busy_cycles);
    if (ready_percent == 100 && elem_cycles * 10 < busy_cycles * 9) begin
      fail("fewer than 0.9 records a cycle with an item waiting");
    end
  endtask

  initial begin
    string test_case;
    pipe_start = 1'b0;
    stop       = 1'b0;
    cnt_en     = 1'b0;
    cnt_addr   = '0;
    cfg        = '0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if (test_case == "random") begin
      run_frame(11, 3, 2, 0, 0, 6);
      run_frame(12, 8, 2, 1, 1, 4);
      ready_percent = 100;
      run_frame(13, 2, 1, 0, 0, 12);
      ready_percent = 30;
      run_frame(14, 16, 1, 2, 0, 2);
    end else if (test_case == "inter") begin
      // Inter frames between keyframes, so the count store and the walk
      // state cannot carry anything from one frame type to the next
      run_frame(41, 5, 3, 0, 1, 6, 1'b1);
      run_frame(42, 3, 2, 0, 0, 6);
      ready_percent = 100;
      run_frame(43, 9, 2, 1, 0, 5, 1'b1);
      ready_percent = 40;
      run_frame(44, 17, 2, 2, 1, 3, 1'b1);
      run_frame(45, 2, 1, 0, 0, 4);
      if (tok_ref_inter_missing() != 0) begin
        fail($sformatf("%0d inter stimulus pairs never occurred", tok_ref_inter_missing()));
      end
    end else if (test_case == "overflow") begin
      // 2 KB split over two tiles leaves 64 beats a region
      start_frame(21, 8, 2, 1, 0, 8, 32'd2048);
      wait (overflow_seen != 0);
      repeat (3) @(posedge clk);
      if (overflow_seen != 1) fail("overflow pulsed more than once");
      if (done_seen != 0) fail("done after overflow");
      for (int tile = 0; tile < 2; tile++) begin
        if (tile_beats[tile] > 32'd64) fail($sformatf("tile %0d passed its region", tile));
      end
      stop <= 1'b1;
      feeding <= 1'b0;
      @(posedge clk);
      stop <= 1'b0;
      repeat (20) @(posedge clk);
      if (cmd_valid || wr_valid) fail("write traffic after stop");
      if (cmd_queue.size() != 0) fail("command left without its data");
      // The next frame must run normally
      run_frame(22, 3, 2, 0, 0, 5);
    end else if (test_case == "stop") begin
      // Stop while records and beats are flowing
      start_frame(31, 8, 2, 1, 1, 8, 32'h0010_0000);
      wait (sb_head == 5);
      repeat ($urandom_range(0, 40)) @(posedge clk);
      stop    <= 1'b1;
      feeding <= 1'b0;
      @(posedge clk);
      stop <= 1'b0;
      repeat (2) @(posedge clk);
      for (int wait_cycle = 0; wait_cycle < 500; wait_cycle++) begin
        @(posedge clk);
        if (cmd_valid || wr_valid || item_en || coef_en || bank_done) begin
          fail("traffic after stop");
        end
      end
      if (done_seen != 0) fail("done after stop");
      // The memory engine drops the cut command, the testbench does likewise
      cmd_queue.delete();
      beat_in_cmd = 0;
      run_frame(32, 3, 2, 0, 0, 5);
    end else begin
      fail({"unknown case ", test_case});
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED: %s", first_error);
    end
    $finish;
  end

endmodule : tb_tok
