// =============================================================================
// tb_me.sv : motion estimation unit against known motion
// =============================================================================

module tb_me;
  import wv_pkg::*;
  import wv_me_pkg::*;

  import "DPI-C" function int me_ref_frame_dpi(
    input int width,
    input int height,
    input int kind,
    input int seed,
    input int qindex,
    input int ref_enable,
    input int use_prev_mvs
  );
  import "DPI-C" function void me_ref_ref_word_dpi(
    input int ref_idx,
    input int plane,
    input int x16,
    input int y,
    output bit [127:0] data
  );
  import "DPI-C" function void me_ref_src_word_dpi(
    input int sb_col,
    input int sb_row,
    input int word,
    output bit [127:0] data
  );
  import "DPI-C" function void me_ref_mvf_entry_dpi(
    input int mi_col,
    input int mi_row,
    output bit [63:0] entry
  );
  import "DPI-C" function int me_ref_sb_dpi(
    input int sb_col,
    input int sb_row
  );
  import "DPI-C" function int me_ref_entry_dpi(
    input int ref_idx,
    input int index,
    output int mv_row,
    output int mv_col,
    output int cost
  );

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  localparam int unsigned WATCHDOG_CYCLES = 4000000;

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned cycles = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) fail("watchdog");
  end

  function automatic void fail(string reason);
    $error("%s", reason);
    $display("TEST FAILED: %s", reason);
    $finish;
  endfunction

  function automatic void note_error(string reason);
    errors++;
    $error("%s", reason);
    if (errors > 20) fail(reason);
  endfunction

  `include "tb_me_mem.svh"

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                              me_stop;
  logic                              me_start;
  logic                              me_done;
  logic          [ME_REFS-1:0]       win_cmd_valid;
  logic          [ME_REFS-1:0]       win_cmd_ready;
  wv_dma_cmd_t   [ME_REFS-1:0]       win_cmd;
  logic          [ME_REFS-1:0]       win_valid;
  logic          [ME_REFS-1:0]       win_ready;
  wv_dma_rdata_t [ME_REFS-1:0]       win_data;
  logic                              win_done;
  logic                              cand_valid;
  logic                              cand_bank;
  logic                              cand_done;
  logic          [ME_CAND_ADDR_W-1:0] cand_addr;
  logic                              cand_en;
  wv_me_cand_t                       cand_data;

  wv_me u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .fctl_me_stop_i        (me_stop),
      .fctl_me_pipe_start_i  (me_start),
      .fctl_me_enc_cfg_i     (cfg),
      .me_fctl_done_o        (me_done),
      .win_mem_rd_cmd_valid_o(win_cmd_valid),
      .mem_win_rd_cmd_ready_i(win_cmd_ready),
      .win_mem_rd_cmd_o      (win_cmd),
      .mem_win_rd_valid_i    (win_valid),
      .win_mem_rd_ready_o    (win_ready),
      .mem_win_rd_data_i     (win_data),
      .mvf_mem_rd_cmd_valid_o(rd_cmd_valid[RID_MVF]),
      .mem_mvf_rd_cmd_ready_i(rd_cmd_ready[RID_MVF]),
      .mvf_mem_rd_cmd_o      (rd_cmd[RID_MVF]),
      .mem_mvf_rd_valid_i    (rd_valid[RID_MVF]),
      .mvf_mem_rd_ready_o    (rd_ready[RID_MVF]),
      .mem_mvf_rd_data_i     (rd_data[RID_MVF]),
      .mem_me_src_valid_i    (e_src_valid),
      .mem_me_src_bank_i     (e_src_bank),
      .me_mem_src_done_o     (e_src_done),
      .me_mem_src_addr_o     (e_src_addr),
      .me_mem_src_en_o       (e_src_en),
      .mem_me_src_data_i     (e_src_data),
      .md_me_win_done_i      (win_done),
      .me_md_cand_valid_o    (cand_valid),
      .me_md_cand_bank_o     (cand_bank),
      .md_me_cand_done_i     (cand_done),
      .md_me_cand_addr_i     (cand_addr),
      .md_me_cand_en_i       (cand_en),
      .me_md_cand_data_o     (cand_data)
  );

  for (genvar ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin : g_win
    assign rd_cmd_valid[RID_WIN_LAST+ref_idx] = win_cmd_valid[ref_idx];
    assign rd_cmd[RID_WIN_LAST+ref_idx]       = win_cmd[ref_idx];
    assign rd_ready[RID_WIN_LAST+ref_idx]     = win_ready[ref_idx];
    assign win_cmd_ready[ref_idx]             = rd_cmd_ready[RID_WIN_LAST+ref_idx];
    assign win_valid[ref_idx]                 = rd_valid[RID_WIN_LAST+ref_idx];
    assign win_data[ref_idx]                  = rd_data[RID_WIN_LAST+ref_idx];
  end

  assign mem_stop = me_stop;
  assign m_src_addr = '0;
  assign m_src_en   = 1'b0;

  // ===========================================================================
  // Frame: each reference is a random picture and the source is LAST moved
  // by a known vector, so that every block finds it with a SAD of zero
  // ===========================================================================
  localparam longint unsigned SRC_Y = 64'h00_1000_0000;
  localparam longint unsigned SRC_UV = 64'h00_1100_0000;
  localparam longint unsigned RECON_BASE = 64'h00_2000_0000;
  localparam longint unsigned MVF_BASE = 64'h00_3000_0000;
  localparam int unsigned REF_BUF[3] = '{2, 5, 7};

  int unsigned width = 192;
  int unsigned height = 128;
  int unsigned qindex = 100;
  int          pan_row[3] = '{5, 4, -4};
  int          pan_col[3] = '{-11, 8, -4};
  int unsigned ref_enable = 7;
  int          src_ref = 0;
  longint unsigned stride;
  longint unsigned buf_size;
  int unsigned sb_cols;
  int unsigned sb_rows;
  int          left_row[3];
  int          left_col[3];
  bit          left_valid[3];

  function automatic longint unsigned ref_base(int ref_idx);
    return RECON_BASE + longint'(REF_BUF[ref_idx]) * buf_size;
  endfunction

  function automatic int ref_pixel(int ref_idx, int x, int y);
    int cx = (x < 0) ? 0 : (x >= int'(width)) ? int'(width) - 1 : x;
    int cy = (y < 0) ? 0 : (y >= int'(height)) ? int'(height) - 1 : y;
    return int'(u_memory.read_byte(ref_base(ref_idx) + longint'(cy) * stride + longint'(cx)));
  endfunction

  task automatic load_frame();
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      for (int y = 0; y < int'(sb_rows) * 64; y++) begin
        for (int x = 0; x < int'(stride); x++) begin
          u_memory.write_byte(ref_base(ref_idx) + longint'(y) * stride + longint'(x),
                              8'($urandom_range(0, 255)));
        end
      end
    end
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        u_memory.write_byte(SRC_Y + longint'(y) * stride + longint'(x),
                            8'(ref_pixel(src_ref, x + pan_col[src_ref], y + pan_row[src_ref])));
      end
    end
    for (int y = 0; y < int'(height) / 2; y++) begin
      for (int x = 0; x < int'(width); x++) begin
        u_memory.write_byte(SRC_UV + longint'(y) * stride + longint'(x), 8'd128);
      end
    end
  endtask

  // ===========================================================================
  // Frame from the reference model
  // ===========================================================================
  bit          use_model = 1'b0;
  int unsigned kind = 0;
  int unsigned model_seed = 1;
  int unsigned use_prev = 0;
  int unsigned compared = 0;

  task automatic load_model_frame();
    bit [127:0] word;
    bit [63:0]  entry;
    if (me_ref_frame_dpi(int'(width), int'(height), int'(kind), int'(model_seed), int'(qindex),
                         int'(ref_enable), int'(use_prev)) != 0) begin
      fail("the reference refused the frame");
    end
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      for (int plane = 0; plane < 2; plane++) begin
        for (int y = 0; y < int'(sb_rows) * (plane == 0 ? 64 : 32); y++) begin
          for (int x16 = 0; x16 < int'(stride) / 16; x16++) begin
            longint unsigned addr = ref_base(ref_idx) + (plane == 0 ? 0 : stride * 64 * sb_rows)
                                  + longint'(y) * stride + longint'(16 * x16);
            me_ref_ref_word_dpi(ref_idx, plane, x16, y, word);
            for (int i = 0; i < 16; i++) u_memory.write_byte(addr + longint'(i), word[8*i+:8]);
          end
        end
      end
    end
    for (int r = 0; r < int'(sb_rows); r++) begin
      for (int k = 0; k < int'(sb_cols); k++) begin
        for (int w = 0; w < 384; w++) begin
          longint unsigned addr;
          me_ref_src_word_dpi(k, r, w, word);
          if (w < 256) addr = SRC_Y + longint'(64 * r + w / 4) * stride + longint'(64 * k + 16 * (w % 4));
          else addr = SRC_UV + longint'(32 * r + (w - 256) / 4) * stride + longint'(64 * k + 16 * (w % 4));
          for (int i = 0; i < 16; i++) u_memory.write_byte(addr + longint'(i), word[8*i+:8]);
        end
      end
    end
    for (int mi_row = 0; mi_row < 8 * int'(sb_rows); mi_row++) begin
      for (int mi_col = 0; mi_col < 8 * int'(sb_cols); mi_col++) begin
        longint unsigned addr = MVF_BASE + longint'(mi_row * 8 * int'(sb_cols) + mi_col) * 8;
        me_ref_mvf_entry_dpi(mi_col, mi_row, entry);
        for (int i = 0; i < 8; i++) u_memory.write_byte(addr + longint'(i), entry[8*i+:8]);
      end
    end
  endtask

  // Square blocks pass the sub-pel refinement in the model, which the RTL
  // does not have, so only the entries that keep their integer result are
  // compared: every rectangle, and the 16x16 and 8x8 blocks of GOLDEN and ALTREF
  function automatic bit integer_entry(int ref_idx, int idx);
    bit square64 = (idx == 0);
    bit square32 = (idx >= 5 && idx < 9);
    bit square16 = (idx >= 25 && idx < 41);
    bit square8 = (idx >= 105);
    if (ref_idx == 0) return !(square64 || square32 || square16 || square8);
    return !(square64 || square32);
  endfunction

  task automatic compare_sb(int sb);
    int k = sb % int'(sb_cols);
    int r = sb / int'(sb_cols);
    wv_me_cand_t data;
    int valid, mv_row, mv_col, cost;
    if (me_ref_sb_dpi(k, r) != 0) fail("the reference failed on an SB");
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      for (int idx = 0; idx < int'(ME_SHAPES); idx++) begin
        if (!integer_entry(ref_idx, idx)) continue;
        read_entry(ref_idx, idx, data);
        valid = me_ref_entry_dpi(ref_idx, idx, mv_row, mv_col, cost);
        compared++;
        if (int'(data.valid) != valid || int'($signed(data.mv.row)) != mv_row
            || int'($signed(data.mv.col)) != mv_col || int'(data.cost) != cost) begin
          note_error($sformatf("SB %0d ref %0d entry %0d: valid %0d mv %0d,%0d cost %0d, model %0d mv %0d,%0d cost %0d",
                               sb, ref_idx, idx, data.valid, $signed(data.mv.row), $signed(data.mv.col),
                               data.cost, valid, mv_row, mv_col, cost));
        end
      end
    end
  endtask

  // ===========================================================================
  // Expected costs
  // ===========================================================================
  localparam int unsigned RATE[11] = '{4, 12, 16, 20, 24, 32, 40, 48, 56, 64, 72};

  function automatic int mv_class(int quarter);
    int mag = (quarter < 0) ? -quarter : quarter;
    int bits = 0;
    while (mag != 0) begin
      bits++;
      mag >>= 1;
    end
    return bits;
  endfunction

  function automatic int mv_cost(int row_quarter, int col_quarter);
    int lambda = 2 + ((5 * int'(qindex)) >> 6);
    return (lambda * int'(RATE[mv_class(row_quarter)] + RATE[mv_class(col_quarter)])) >> 2;
  endfunction

  // ===========================================================================
  // Mode decision: reads every entry of a bank, then releases it and the SB
  // ===========================================================================
  task automatic read_entry(int ref_idx, int idx, output wv_me_cand_t data);
    cand_addr <= {cand_bank, 2'(ref_idx), ME_IDX_W'(idx)};
    cand_en   <= 1'b1;
    @(posedge clk);
    cand_en <= 1'b0;
    @(negedge clk);
    data = cand_data;
  endtask

  // Block of an entry index: x, y and size in pixels inside the SB
  task automatic entry_block(int idx, output int bx, output int by, output int bw, output int bh);
    int base[10] = '{0, 1, 3, 5, 9, 17, 25, 41, 73, 105};
    int wide[10] = '{64, 64, 32, 32, 32, 16, 16, 16, 8, 8};
    int high[10] = '{64, 32, 64, 32, 16, 32, 16, 8, 16, 8};
    int shape = 0;
    for (int s = 0; s < 10; s++) if (idx >= base[s]) shape = s;
    bw = wide[shape];
    bh = high[shape];
    bx = ((idx - base[shape]) % (64 / bw)) * bw;
    by = ((idx - base[shape]) / (64 / bw)) * bh;
  endtask

  function automatic int source_pixel(int x, int y);
    int cx = (x >= int'(width)) ? int'(width) - 1 : x;
    int cy = (y >= int'(height)) ? int'(height) - 1 : y;
    return int'(u_memory.read_byte(SRC_Y + longint'(cy) * stride + longint'(cx)));
  endfunction

  // Every entry must hold the SAD of its own vector plus its MV cost, and the
  // reference the source was made from must reach the cost of the true motion
  task automatic check_sb(int sb);
    int k = sb % int'(sb_cols);
    int r = sb / int'(sb_cols);
    wv_me_cand_t data;
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      int p0_row = 0;
      int p0_col = 0;
      int limit_col = (ref_idx == 0) ? 32 : 16;
      int next_row = 0;
      int next_col = 0;
      if (k > 0 && left_valid[ref_idx]) begin
        p0_row = (left_row[ref_idx] > 16) ? 16 : (left_row[ref_idx] < -16) ? -16 : left_row[ref_idx];
        p0_col = (left_col[ref_idx] > limit_col) ? limit_col
               : (left_col[ref_idx] < -limit_col) ? -limit_col : left_col[ref_idx];
      end
      for (int idx = 0; idx < int'(ME_SHAPES); idx++) begin
        int bx, by, bw, bh;
        int mv_row, mv_col;
        int sad;
        int expect_cost;
        read_entry(ref_idx, idx, data);
        checked++;
        if (!ref_enable[ref_idx]) begin
          if (data != '0) note_error($sformatf("SB %0d ref %0d entry %0d not zero", sb, ref_idx, idx));
          continue;
        end
        mv_row = int'($signed(data.mv.row)) / 8;
        mv_col = int'($signed(data.mv.col)) / 8;
        entry_block(idx, bx, by, bw, bh);
        sad = 0;
        for (int y = 0; y < bh; y++) begin
          for (int x = 0; x < bw; x++) begin
            int a = source_pixel(64 * k + bx + x, 64 * r + by + y);
            int b = ref_pixel(ref_idx, 64 * k + bx + x + mv_col, 64 * r + by + y + mv_row);
            sad += (a > b) ? a - b : b - a;
          end
        end
        expect_cost = sad + mv_cost(4 * (mv_row - p0_row), 4 * (mv_col - p0_col));
        if (!data.valid || int'(data.cost) != expect_cost || (int'($signed(data.mv.row)) % 8) != 0
            || (int'($signed(data.mv.col)) % 8) != 0) begin
          note_error($sformatf("SB %0d ref %0d entry %0d: valid %0d mv %0d,%0d cost %0d, its SAD and MV cost give %0d",
                               sb, ref_idx, idx, data.valid, $signed(data.mv.row), $signed(data.mv.col),
                               data.cost, expect_cost));
        end
        // Past the frame edge the source repeats its last column, which the
        // moved reference does not, and the coarse vectors of an SB that
        // crosses the edge need not lie near the motion, so only whole SBs
        // inside the frame qualify
        if (ref_idx == src_ref && 64 * k + 64 <= int'(width) && 64 * r + 64 <= int'(height)
            && int'(data.cost)
            > mv_cost(4 * (pan_row[ref_idx] - p0_row), 4 * (pan_col[ref_idx] - p0_col))) begin
          note_error($sformatf("SB %0d ref %0d entry %0d: cost %0d above that of the true motion %0d,%0d",
                               sb, ref_idx, idx, data.cost, pan_row[ref_idx], pan_col[ref_idx]));
        end
        if (idx == 0) begin
          next_row = mv_row;
          next_col = mv_col;
        end
      end
      left_row[ref_idx] = next_row;
      left_col[ref_idx] = next_col;
      // The 64x64 vector is the next SB's first predictor
      left_valid[ref_idx] = (k != int'(sb_cols) - 1);
    end
  endtask

  task automatic run_md();
    for (int sb = 0; sb < int'(sb_cols * sb_rows); sb++) begin
      do @(negedge clk); while (!cand_valid);
      if (use_model) compare_sb(sb);
      else check_sb(sb);
      repeat ($urandom_range(0, 30)) @(posedge clk);
      cand_done <= 1'b1;
      win_done  <= 1'b1;
      @(posedge clk);
      cand_done <= 1'b0;
      win_done  <= 1'b0;
    end
  endtask

  // Mode decision's source bank consumer releases each bank it is given
  always @(posedge clk) begin
    m_src_done <= m_src_valid && !m_src_done;
  end

  // ===========================================================================
  // Busy cycles of each SB, from the source copy to the bank hand-over
  // ===========================================================================
  int unsigned sb_begin;
  int unsigned sb_busy_sum = 0;
  int unsigned sb_busy_max = 0;
  int unsigned sb_count = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.copy_start) sb_begin = cycles;
    if (rst_n && u_dut.u_cand.bank_done_i) begin
      sb_busy_sum += cycles - sb_begin + 1;
      if (cycles - sb_begin + 1 > sb_busy_max) sb_busy_max = cycles - sb_begin + 1;
      sb_count++;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  int unsigned frame_cycles;

  initial begin
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("qindex=%d", qindex));
    void'($value$plusargs("refs=%d", ref_enable));
    void'($value$plusargs("src_ref=%d", src_ref));
    void'($value$plusargs("kind=%d", kind));
    void'($value$plusargs("model_seed=%d", model_seed));
    void'($value$plusargs("use_prev=%d", use_prev));
    use_model = $test$plusargs("model");
    sb_cols  = (width + 63) / 64;
    sb_rows  = (height + 63) / 64;
    stride   = 64 * sb_cols;
    buf_size = stride * 64 * sb_rows * 3 / 2;

    rst_n      = 1'b0;
    me_stop    = 1'b0;
    me_start   = 1'b0;
    mem_start  = 1'b0;
    win_done   = 1'b0;
    cand_done  = 1'b0;
    cand_en    = 1'b0;
    cand_addr  = '0;
    m_src_done = 1'b0;

    cfg                = '0;
    cfg.frame_type     = FRAME_INTER;
    cfg.width          = DIM_W'(width);
    cfg.height         = DIM_W'(height);
    cfg.mi_cols        = MI_COL_W'((width + 7) / 8);
    cfg.mi_rows        = MI_ROW_W'((height + 7) / 8);
    cfg.sb_cols        = (SB_COL_W + 1)'(sb_cols);
    cfg.sb_rows        = (SB_ROW_W + 1)'(sb_rows);
    cfg.ref_enable     = 3'(ref_enable);
    cfg.base_qindex    = QINDEX_W'(qindex);
    cfg.src_y_base     = axi_addr_t'(SRC_Y);
    cfg.src_uv_base    = axi_addr_t'(SRC_UV);
    cfg.src_stride     = 16'(stride);
    cfg.recon_base     = axi_addr_t'(RECON_BASE);
    cfg.recon_buf_size = 32'(buf_size);
    cfg.mvf_base       = axi_addr_t'(MVF_BASE);
    cfg.mvf_buf_size   = 32'(sb_cols * sb_rows * 512);
    cfg.use_prev_mvs   = use_prev[0];
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      cfg.ref_buf[ref_idx]    = RECON_IDX_W'(REF_BUF[ref_idx]);
      cfg.ref_width[ref_idx]  = DIM_W'(width);
      cfg.ref_height[ref_idx] = DIM_W'(height);
    end
    if (use_model) load_model_frame();
    else load_frame();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    me_start  <= 1'b1;
    mem_start <= 1'b1;
    @(posedge clk);
    me_start  <= 1'b0;
    mem_start <= 1'b0;
    frame_cycles = cycles;
    fork
      run_md();
      begin
        while (!me_done) @(posedge clk);
        frame_cycles = cycles - frame_cycles;
      end
    join
    repeat (20) @(posedge clk);
    if (u_memory.protocol_errors != 0) note_error("memory protocol errors");
    if (use_model) $display("%0d entries compared with the reference", compared);
    $display("%0dx%0d: %0d entries checked, %0d cycles per SB in the frame", width, height, checked,
             frame_cycles / (sb_cols * sb_rows));
    if (sb_count != sb_cols * sb_rows) note_error("bank hand-overs do not match the SBs");
    $display("busy cycles per SB: mean %0d, largest %0d", sb_busy_sum / sb_count, sb_busy_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule : tb_me
