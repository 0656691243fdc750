// =============================================================================
// tb_lf.sv : loop filter frames against the reference filter
// =============================================================================

module tb_lf;

  import wv_pkg::*;
  import wv_lf_pkg::*;

  import "DPI-C" function int lf_ref_frame(
    input int seed,
    input int width,
    input int height,
    input int level
  );
  import "DPI-C" function int lf_ref_mi(
    input int sb_row,
    input int sb_col,
    input int index
  );
  import "DPI-C" function void lf_ref_rec_word(
    input int sb_row,
    input int sb_col,
    input int word,
    output bit [127:0] data
  );
  import "DPI-C" function int lf_ref_changed();
  import "DPI-C" function void lf_ref_bar_frames(input int enable);
  import "DPI-C" function void lf_ref_out_word(
    input int plane,
    input int x16,
    input int row,
    output bit [127:0] data
  );

  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                           pipe_start;
  wv_frame_cfg_t                  cfg;
  logic                           stop;
  logic                           done;
  logic                           bank_valid;
  logic          [ MP_BANK_W-1:0] bank;
  logic                           bank_done;
  logic          [ MI_PORT_W-1:0] mi_addr;
  logic                           mi_en;
  wv_lf_mi_t                      mi_data;
  logic          [REC_PORT_W-1:0] rec_addr;
  logic                           rec_en;
  logic          [AXI_DATA_W-1:0] rec_data;
  logic                           out_valid;
  logic                           out_ready;
  wv_rec_word_t                   out_word;
  logic                           mvf_cmd_valid;
  logic                           mvf_cmd_ready = 1'b0;
  wv_dma_cmd_t                    mvf_cmd;
  logic                           mvf_valid;
  logic                           mvf_ready = 1'b0;
  wv_dma_wdata_t                  mvf_data;

  wv_lf dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .fctl_lf_pipe_start_i(pipe_start),
      .fctl_lf_enc_cfg_i   (cfg),
      .fctl_lf_stop_i      (stop),
      .lf_fctl_done_o      (done),
      .md_lf_bank_valid_i  (bank_valid),
      .md_lf_bank_i        (bank),
      .lf_md_bank_done_o   (bank_done),
      .lf_md_mi_addr_o     (mi_addr),
      .lf_md_mi_en_o       (mi_en),
      .md_lf_mi_data_i     (mi_data),
      .lf_md_rec_addr_o    (rec_addr),
      .lf_md_rec_en_o      (rec_en),
      .md_lf_rec_data_i    (rec_data),
      .lf_mem_rec_valid_o  (out_valid),
      .mem_lf_rec_ready_i  (out_ready),
      .lf_mem_rec_o        (out_word),
      .mvf_mem_wr_cmd_valid_o(mvf_cmd_valid),
      .mem_mvf_wr_cmd_ready_i(mvf_cmd_ready),
      .mvf_mem_wr_cmd_o      (mvf_cmd),
      .mvf_mem_wr_valid_o    (mvf_valid),
      .mem_mvf_wr_ready_i    (mvf_ready),
      .mvf_mem_wr_data_o     (mvf_data)
  );

  // ===========================================================================
  // Failure reporting and watchdog
  // ===========================================================================
  int errors = 0;
  string first_error = "";

  function automatic void fail(input string text);
    if (errors == 0) first_error = text;
    errors++;
    if (errors < 10) $display("ERROR: %s", text);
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
  // M-to-P bank model
  // ===========================================================================
  logic      [AXI_DATA_W-1:0] rec_mem        [2][SRC_BANK_WORDS];
  wv_lf_mi_t                  mi_mem         [2][            64];
  wv_lf_mi_t                  mvf_expected   [int][64];
  int                         sb_cols;
  int                         sb_rows;
  int                         sbs_total;
  int                         sb_filled;
  int                         sb_head;
  logic                       feeding = 1'b0;

  task automatic fill_bank(input int sb);
    bit [127:0] data;
    int row = sb / sb_cols;
    int col = sb % sb_cols;
    for (int word = 0; word < SRC_BANK_WORDS; word++) begin
      lf_ref_rec_word(row, col, word, data);
      rec_mem[sb%2][word] = data;
    end
    for (int index = 0; index < 64; index++) begin
      mi_mem[sb%2][index] = wv_lf_mi_t'(lf_ref_mi(row, col, index));
      mi_mem[sb%2][index].ref_frame = wv_ref_frame_e'($urandom_range(0, 3));
      mi_mem[sb%2][index].mv.row = MV_COMP_W'($urandom);
      mi_mem[sb%2][index].mv.col = MV_COMP_W'($urandom);
      mvf_expected[sb][index] = mi_mem[sb%2][index];
    end
  endtask

  always @(posedge clk) begin
    if (rec_en) rec_data <= rec_mem[rec_addr[SRC_WADDR_W]][rec_addr[SRC_WADDR_W-1:0]];
    else rec_data <= 'x;
    if (mi_en) mi_data <= mi_mem[mi_addr[6]][mi_addr[5:0]];
    else mi_data <= 'x;
  end

  assign bank_valid = feeding && (sb_head < sb_filled);
  assign bank       = MP_BANK_W'(sb_head % 2);

  initial begin
    forever begin
      @(posedge clk);
      if (feeding && (sb_filled < sbs_total) && (sb_filled < sb_head + 2) && ($urandom % 8 == 0)) begin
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
  // Recon words
  // ===========================================================================
  bit [127:0] got                [longint];
  int         ready_percent = 60;

  always @(posedge clk) begin
    longint key;
    out_ready <= ($urandom % 100) < ready_percent;
    if (out_valid && out_ready) begin
      key = {out_word.plane, out_word.x16, out_word.row};
      if (got.exists(key)) begin
        fail($sformatf(
             "word plane %0d x16 %0d row %0d sent twice", out_word.plane, out_word.x16, out_word.row
             ));
      end
      got[key] = out_word.data;
    end
  end

  // ===========================================================================
  // MV field writes
  // ===========================================================================
  // The write client takes commands and beats at random and keeps every
  // 8-byte entry by address. Writes outside the frame's own buffer fail.
  wv_dma_cmd_t   mvf_cmds   [$];
  logic [127:0]  mvf_beats  [$];
  bit   [ 63:0]  mvf_got    [longint];
  longint        mvf_lo;
  longint        mvf_hi;
  int            mvf_ready_percent = 70;

  always @(posedge clk) begin
    mvf_cmd_ready <= ($urandom % 100) < mvf_ready_percent;
    mvf_ready     <= ($urandom % 100) < mvf_ready_percent;
    if (mvf_cmd_valid && mvf_cmd_ready) mvf_cmds.push_back(mvf_cmd);
    if (mvf_valid && mvf_ready) begin
      if (mvf_data.strb != '1) fail("MV field beat with a partial strobe");
      mvf_beats.push_back(mvf_data.data);
    end
    while (mvf_cmds.size() != 0 && mvf_beats.size() >= int'(mvf_cmds[0].beats)) begin
      wv_dma_cmd_t command = mvf_cmds.pop_front();
      for (int beat = 0; beat < int'(command.beats); beat++) begin
        logic [127:0] data = mvf_beats.pop_front();
        for (int half = 0; half < 2; half++) begin
          longint address = longint'(command.addr) + beat * 16 + half * 8;
          if (address < mvf_lo || address >= mvf_hi) begin
            fail($sformatf("MV field write at %0h outside the frame's buffer", address));
          end else if (mvf_got.exists(address)) begin
            fail($sformatf("MV field entry at %0h written twice", address));
          end
          mvf_got[address] = data[64*half+:64];
        end
      end
    end
  end

  task automatic set_mvf(input int sb_cols_value, input int sb_rows_value);
    int buffer = $urandom_range(0, 2);
    cfg.mvf_base     = axi_addr_t'(40'h40_0000_0000 + 16 * $urandom_range(0, 4095));
    cfg.mvf_buf_size = 32'(sb_cols_value * sb_rows_value * 512 + 16 * $urandom_range(0, 7));
    cfg.mvf_wr_buf   = MVF_IDX_W'(buffer);
    mvf_lo           = longint'(cfg.mvf_base) + longint'(buffer) * longint'(cfg.mvf_buf_size);
    mvf_hi           = mvf_lo + sb_cols_value * sb_rows_value * 512;
    mvf_got.delete();
    mvf_expected.delete();
    mvf_cmds.delete();
    mvf_beats.delete();
  endtask

  // Every entry of the grid, in the layout of the motion estimation's reader
  task automatic check_mvf(input int mi_cols, input int mi_rows);
    int bad = 0;
    if (mvf_cmds.size() != 0 || mvf_beats.size() != 0) fail("MV field writes left over");
    for (int mi_row = 0; mi_row < sb_rows * 8; mi_row++) begin
      for (int mi_col = 0; mi_col < sb_cols * 8; mi_col++) begin
        longint address = mvf_lo + (longint'(mi_row) * sb_cols * 8 + mi_col) * 8;
        bit [63:0] expected = '0;
        if (mi_row < mi_rows && mi_col < mi_cols) begin
          wv_lf_mi_t mi = mvf_expected[(mi_row / 8) * sb_cols + mi_col / 8][(mi_row % 8) * 8 + mi_col % 8];
          expected[15:0]  = 16'(mi.mv.row);
          expected[31:16] = 16'(mi.mv.col);
          expected[39:32] = 8'(mi.ref_frame);
        end
        if (!mvf_got.exists(address)) begin
          if (bad++ < 4) fail($sformatf("MV field entry mi (%0d, %0d) never written", mi_row, mi_col));
        end else if (mvf_got[address] !== expected) begin
          if (bad++ < 4) begin
            fail($sformatf("MV field entry mi (%0d, %0d): got %h expected %h", mi_row, mi_col,
                           mvf_got[address], expected));
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Frame runs
  // ===========================================================================
  int done_seen = 0;
  always @(posedge clk) if (done) done_seen++;

  task automatic run_frame(input int seed, input int width, input int height, input int level);
    int geometry;
    int start_cycle;
    int bad = 0;
    geometry     = lf_ref_frame(seed, width, height, level);
    sb_cols      = geometry / 256;
    sb_rows      = geometry % 256;
    sbs_total    = sb_cols * sb_rows;
    cfg          = '0;
    cfg.width    = DIM_W'(width);
    cfg.height   = DIM_W'(height);
    cfg.mi_cols  = MI_COL_W'((width + 7) / 8);
    cfg.mi_rows  = MI_ROW_W'((height + 7) / 8);
    cfg.sb_cols  = (SB_COL_W + 1)'(sb_cols);
    cfg.sb_rows  = (SB_ROW_W + 1)'(sb_rows);
    cfg.lf_level = LF_LEVEL_W'(level);
    set_mvf(sb_cols, sb_rows);
    got.delete();
    sb_filled = 0;
    sb_head   = 0;
    done_seen = 0;
    @(posedge clk);
    pipe_start <= 1'b1;
    @(posedge clk);
    pipe_start <= 1'b0;
    feeding    <= 1'b1;
    start_cycle = cycle;
    wait (done_seen != 0);
    feeding <= 1'b0;
    repeat (4) @(posedge clk);
    if (done_seen != 1) fail("done pulsed more than once");

    for (int plane = 0; plane < 2; plane++) begin
      int rows = sb_rows * (plane ? 32 : 64);
      for (int row = 0; row < rows; row++) begin
        for (int x16 = 0; x16 < sb_cols * 4; x16++) begin
          bit [127:0] expected;
          longint key = {1'(plane), 8'(x16), 12'(row)};
          lf_ref_out_word(plane, x16, row, expected);
          if (!got.exists(key)) begin
            fail($sformatf("plane %0d x16 %0d row %0d never sent", plane, x16, row));
            bad++;
          end else if (got[key] !== expected) begin
            fail(
                $sformatf(
                "plane %0d x16 %0d row %0d: got %h expected %h", plane, x16, row, got[key], expected
                ));
            bad++;
          end
        end
      end
    end
    if (got.size() != sb_cols * 4 * sb_rows * 96) fail("extra words were sent");
    check_mvf(int'(cfg.mi_cols), int'(cfg.mi_rows));
    if ((level != 0) && (lf_ref_changed() == 0)) fail("the reference filtered nothing");
    $display("frame %0dx%0d level %0d: %0d pixels filtered, %0d cycles a superblock, %0d bad words",
             width, height, level, lf_ref_changed(), (cycle - start_cycle) / sbs_total, bad);
  endtask

  // Stop in mid-frame: traffic ends and the next frame runs clean
  task automatic stop_frame(input int seed);
    void'(lf_ref_frame(seed, 128, 128, 30));
    sb_cols      = 2;
    sb_rows      = 2;
    sbs_total    = 4;
    cfg          = '0;
    cfg.mi_cols  = MI_COL_W'(16);
    cfg.mi_rows  = MI_ROW_W'(16);
    cfg.sb_cols  = (SB_COL_W + 1)'(2);
    cfg.sb_rows  = (SB_ROW_W + 1)'(2);
    cfg.lf_level = LF_LEVEL_W'(30);
    set_mvf(2, 2);
    got.delete();
    sb_filled = 0;
    sb_head   = 0;
    done_seen = 0;
    @(posedge clk);
    pipe_start <= 1'b1;
    @(posedge clk);
    pipe_start <= 1'b0;
    feeding    <= 1'b1;
    wait (sb_head == 2);
    repeat (700) @(posedge clk);
    stop    <= 1'b1;
    feeding <= 1'b0;
    @(posedge clk);
    stop <= 1'b0;
    repeat (2) @(posedge clk);
    for (int wait_cycle = 0; wait_cycle < 2000; wait_cycle++) begin
      @(posedge clk);
      if (out_valid || rec_en || mi_en || bank_done || mvf_cmd_valid || mvf_valid) begin
        fail("traffic after stop");
      end
    end
    if (done_seen != 0) fail("done after stop");
  endtask

  initial begin
    pipe_start = 1'b0;
    stop       = 1'b0;
    cfg        = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    run_frame(8, 64, 64, 20);
    run_frame(7, 64, 64, 44);
    run_frame(2, 128, 128, 36);
    run_frame(3, 72, 40, 9);
    ready_percent = 100;
    run_frame(4, 72, 40, 63);
    ready_percent = 25;
    mvf_ready_percent = 10;
    for (int seed = 10; seed < 16; seed++) begin
      run_frame(seed, 72, 40, 4 + 9 * (seed - 10));
    end
    mvf_ready_percent = 70;
    run_frame(20, 40, 24, 30);
    run_frame(21, 24, 136, 17);
    run_frame(5, 128, 128, 0);
    stop_frame(30);
    run_frame(31, 72, 40, 25);

    // Steps near 255 across chroma 4x4 edges and the SB column edge
    ready_percent = 60;
    lf_ref_bar_frames(1);
    run_frame(40, 128, 128, 23);
    run_frame(41, 136, 72, 63);
    lf_ref_bar_frames(0);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED: %s", first_error);
    end
    $finish;
  end

endmodule : tb_lf
