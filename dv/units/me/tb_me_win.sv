// =============================================================================
// tb_me_win.sv : window fill, ring and clamp of the three references
// =============================================================================

module tb_me_win;
  import wv_pkg::*;
  import wv_me_pkg::*;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  localparam int unsigned WATCHDOG_CYCLES = 3000000;

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned cycles = 0;
  int unsigned errors = 0;
  int unsigned checked_rows = 0;
  int unsigned checked_cmds = 0;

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
  // Frame and references
  // ===========================================================================
  localparam longint unsigned RECON_BASE = 64'h00_2000_0000;
  localparam int unsigned REF_SLOTS_OF[3] = '{LAST_SLOTS, ALT_SLOTS, ALT_SLOTS};
  localparam int unsigned REF_ROWS_OF[3] = '{LAST_ROWS, ALT_ROWS, ALT_ROWS};
  localparam int unsigned REF_MARGIN_OF[3] = '{LAST_MARGIN, ALT_MARGIN, ALT_MARGIN};
  localparam int unsigned REF_REACH_OF[3] = '{LAST_REACH, ALT_REACH, ALT_REACH};
  localparam int unsigned REF_BUF_OF[3] = '{1, 4, 9};

  int unsigned width = 200;
  int unsigned height = 136;
  int unsigned strips;
  int unsigned sb_rows;
  longint unsigned stride;
  longint unsigned buf_size;
  int unsigned release_delay_max = 40;

  logic                                   start;
  logic       [ME_REFS-1:0]               enable;
  axi_addr_t  [ME_REFS-1:0]               base;
  axi_addr_t                              chroma_offset;
  logic       [1:0]                       phase;
  logic                                   win_done;
  logic       [STRIP_IDX_W-1:0]           filled       [ME_REFS];
  logic       [STRIP_IDX_W-1:0]           released     [ME_REFS];
  logic                                   luma_en;
  logic       [2:0][SLOT_W-1:0]           luma_slot;
  logic       [SLOT_ROW_W-1:0]            luma_row;
  logic       [2:0][ROW_BITS-1:0]         luma_data    [ME_REFS];
  logic                                   dec_en;
  logic       [3:0][SLOT_W-1:0]           dec_slot;
  logic       [SLOT_ROW_W-3:0]            dec_row;
  logic       [3:0][DEC_BITS-1:0]         dec_data     [ME_REFS];
  logic       [ME_REFS-1:0]               read_ref;
  wv_me_tag_t                             tags         [ME_REFS][LAST_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end

  for (genvar ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin : g_ref
    localparam int unsigned SLOTS = REF_SLOTS_OF[ref_idx];
    wv_me_tag_t [SLOTS-1:0] ref_tags;

    wv_me_ref #(
        .SLOTS (SLOTS),
        .ROWS  (REF_ROWS_OF[ref_idx]),
        .MARGIN(REF_MARGIN_OF[ref_idx]),
        .REACH (REF_REACH_OF[ref_idx])
    ) u_ref (
        .clk_i                 (clk),
        .rst_ni                (rst_n),
        .clear_i               (1'b0),
        .start_i               (start),
        .enable_i              (enable[ref_idx]),
        .base_i                (base[ref_idx]),
        .chroma_offset_i       (chroma_offset),
        .ref_width_i           (DIM_W'(width)),
        .ref_height_i          (DIM_W'(height)),
        .strips_i              ((SB_COL_W + 1)'(strips)),
        .sb_rows_i             ((SB_ROW_W + 1)'(sb_rows)),
        .phase_i               (phase),
        .md_me_win_done_i      (win_done),
        .filled_o              (filled[ref_idx]),
        .released_o            (released[ref_idx]),
        .tag_o                 (ref_tags),
        .win_mem_rd_cmd_valid_o(rd_cmd_valid[RID_WIN_LAST+ref_idx]),
        .mem_win_rd_cmd_ready_i(rd_cmd_ready[RID_WIN_LAST+ref_idx]),
        .win_mem_rd_cmd_o      (rd_cmd[RID_WIN_LAST+ref_idx]),
        .mem_win_rd_valid_i    (rd_valid[RID_WIN_LAST+ref_idx]),
        .win_mem_rd_ready_o    (rd_ready[RID_WIN_LAST+ref_idx]),
        .mem_win_rd_data_i     (rd_data[RID_WIN_LAST+ref_idx]),
        .srch_win_luma_en_i    (luma_en && read_ref[ref_idx]),
        .srch_win_luma_slot_i  (luma_slot),
        .srch_win_luma_row_i   (luma_row),
        .win_srch_luma_data_o  (luma_data[ref_idx]),
        .srch_win_dec_en_i     (dec_en && read_ref[ref_idx]),
        .srch_win_dec_slot_i   (dec_slot),
        .srch_win_dec_row_i    (dec_row),
        .win_srch_dec_data_o   (dec_data[ref_idx])
    );

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_tag
      assign tags[ref_idx][slot] = ref_tags[slot];
    end
  end

  assign rd_cmd_valid[RID_MVF] = 1'b0;
  assign rd_cmd[RID_MVF]       = '0;
  assign rd_ready[RID_MVF]     = 1'b1;
  assign e_src_addr            = '0;
  assign e_src_en              = 1'b0;
  assign e_src_done            = 1'b0;
  assign m_src_addr            = '0;
  assign m_src_en              = 1'b0;
  assign m_src_done            = 1'b0;
  assign mem_stop              = 1'b0;
  assign mem_start             = 1'b0;
  assign cfg                   = '0;

  // ===========================================================================
  // Reference pixels
  // ===========================================================================
  function automatic longint unsigned ref_base(int ref_idx);
    return RECON_BASE + longint'(REF_BUF_OF[ref_idx]) * buf_size;
  endfunction

  function automatic int luma_pixel(int ref_idx, int x, int y);
    int cx = (x < 0) ? 0 : (x >= int'(width)) ? int'(width) - 1 : x;
    int cy = (y < 0) ? 0 : (y >= int'(height)) ? int'(height) - 1 : y;
    return int'(u_memory.read_byte(ref_base(ref_idx) + longint'(cy) * stride + longint'(cx)));
  endfunction

  function automatic int chroma_byte(int ref_idx, int x, int y);
    return int'(u_memory.read_byte(ref_base(ref_idx) + stride * 64 * sb_rows
                                   + longint'(y) * stride + longint'(x)));
  endfunction

  task automatic load_references();
    for (int ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin
      for (int y = 0; y < int'(height); y++) begin
        for (int x = 0; x < int'(width); x++) begin
          u_memory.write_byte(ref_base(ref_idx) + longint'(y) * stride + longint'(x),
                              8'($urandom_range(0, 255)));
        end
      end
      for (int y = 0; y < int'(height) / 2; y++) begin
        for (int x = 0; x < int'(width); x++) begin
          u_memory.write_byte(ref_base(ref_idx) + stride * 64 * sb_rows + longint'(y) * stride
                              + longint'(x), 8'($urandom_range(0, 255)));
        end
      end
    end
  endtask

  // ===========================================================================
  // Expected fill commands
  // ===========================================================================
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     strip_index;
  } cmd_expect_t;
  cmd_expect_t cmd_expect[ME_REFS][$];
  longint      first_cmd_cycle[ME_REFS][int unsigned];
  longint      e_done_cycle[int unsigned];

  task automatic build_commands(int ref_idx);
    int margin = int'(REF_MARGIN_OF[ref_idx]);
    int rows = int'(REF_ROWS_OF[ref_idx]);
    int beats;
    int top;
    cmd_expect_t entry;
    cmd_expect[ref_idx].delete();
    for (int r = 0; r < int'(sb_rows); r++) begin
      for (int c = 0; c < int'(strips); c++) begin
        beats = (int'(width) - 64 * c + 15) / 16;
        if (beats > 4) beats = 4;
        entry.beats = beats;
        entry.strip_index = r * strips + c;
        top = 64 * r - margin;
        for (int y = (top < 0 ? 0 : top); y <= top + rows - 1 && y < int'(height); y++) begin
          entry.addr = ref_base(ref_idx) + longint'(y) * stride + 64 * c;
          cmd_expect[ref_idx].push_back(entry);
        end
        top = 32 * r - margin / 2;
        for (int y = (top < 0 ? 0 : top); y <= top + rows / 2 - 1 && y < int'(height) / 2; y++) begin
          entry.addr = ref_base(ref_idx) + stride * 64 * sb_rows + longint'(y) * stride + 64 * c;
          cmd_expect[ref_idx].push_back(entry);
        end
      end
    end
  endtask

  for (genvar ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin : g_cmd_mon
    always @(posedge clk) begin
      if (rst_n && rd_cmd_valid[RID_WIN_LAST+ref_idx] && rd_cmd_ready[RID_WIN_LAST+ref_idx]) begin
        if (cmd_expect[ref_idx].size() == 0) begin
          note_error($sformatf("ref %0d: command past the last expected one", ref_idx));
        end else begin
          cmd_expect_t entry = cmd_expect[ref_idx].pop_front();
          checked_cmds++;
          if (rd_cmd[RID_WIN_LAST+ref_idx].addr != axi_addr_t'(entry.addr)
              || int'(rd_cmd[RID_WIN_LAST+ref_idx].beats) != int'(entry.beats)) begin
            note_error($sformatf("ref %0d: command %h/%0d, expected %h/%0d", ref_idx,
                                 rd_cmd[RID_WIN_LAST+ref_idx].addr,
                                 rd_cmd[RID_WIN_LAST+ref_idx].beats, entry.addr, entry.beats));
          end
          if (!first_cmd_cycle[ref_idx].exists(entry.strip_index)) begin
            first_cmd_cycle[ref_idx][entry.strip_index] = longint'(cycles);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Window reads, as stage E makes them
  // ===========================================================================
  task automatic read_luma(int ref_idx, int slot, int row, output logic [ROW_BITS-1:0] data);
    read_ref  <= ME_REFS'(1 << ref_idx);
    luma_en   <= 1'b1;
    luma_slot <= {3{SLOT_W'(slot)}};
    luma_row  <= SLOT_ROW_W'(row);
    @(posedge clk);
    luma_en <= 1'b0;
    @(negedge clk);
    data = luma_data[ref_idx][0];
  endtask

  task automatic read_dec(int ref_idx, int slot, int row, output logic [DEC_BITS-1:0] data);
    read_ref <= ME_REFS'(1 << ref_idx);
    dec_en   <= 1'b1;
    dec_slot <= {4{SLOT_W'(slot)}};
    dec_row  <= (SLOT_ROW_W - 2)'(row);
    @(posedge clk);
    dec_en <= 1'b0;
    @(negedge clk);
    data = dec_data[ref_idx][0];
  endtask

  task automatic check_strip(int ref_idx, int r, int c);
    int slots = int'(REF_SLOTS_OF[ref_idx]);
    int rows = int'(REF_ROWS_OF[ref_idx]);
    int top = 64 * r - int'(REF_MARGIN_OF[ref_idx]);
    int slot = (r * int'(strips) + c) % slots;
    int sum;
    int expect_value;
    logic [ROW_BITS-1:0] row_data;
    logic [DEC_BITS-1:0] dec_word;
    wv_me_tag_t tag = tags[ref_idx][slot];

    if (!tag.valid || int'(tag.sb_row) != r || int'(tag.strip) != c) begin
      note_error($sformatf("ref %0d slot %0d: tag %0d/%0d/%0d, expected strip %0d of SB row %0d",
                           ref_idx, slot, tag.valid, tag.sb_row, tag.strip, c, r));
    end
    for (int j = 0; j < rows; j++) begin
      if (top + j < 0 || top + j >= int'(height)) continue;
      read_luma(ref_idx, slot, j, row_data);
      checked_rows++;
      for (int i = 0; i < 64; i++) begin
        expect_value = luma_pixel(ref_idx, 64 * c + i, top + j);
        if (int'(row_data[8*i+:8]) != expect_value) begin
          note_error($sformatf("ref %0d strip %0d/%0d row %0d byte %0d: %0d, expected %0d",
                               ref_idx, r, c, j, i, row_data[8*i+:8], expect_value));
          break;
        end
      end
    end
    for (int v = 0; v < rows / 4; v++) begin
      if (top + 4 * v + 3 < 0 || top + 4 * v >= int'(height)) continue;
      read_dec(ref_idx, slot, v, dec_word);
      for (int u = 0; u < 16; u++) begin
        sum = 0;
        for (int j = 0; j < 4; j++) begin
          for (int i = 0; i < 4; i++) sum += luma_pixel(ref_idx, 64 * c + 4 * u + i, top + 4 * v + j);
        end
        expect_value = (sum + 8) >> 4;
        if (int'(dec_word[8*u+:8]) != expect_value) begin
          note_error($sformatf("ref %0d strip %0d/%0d decimated row %0d column %0d: %0d, expected %0d",
                               ref_idx, r, c, v, u, dec_word[8*u+:8], expect_value));
          break;
        end
      end
    end
  endtask

  // ===========================================================================
  // Stage E and M emulation
  // ===========================================================================
  task automatic release_sb(int index);
    repeat ($urandom_range(0, release_delay_max)) @(posedge clk);
    win_done <= 1'b1;
    @(posedge clk);
    win_done <= 1'b0;
  endtask

  task automatic run_frame();
    int reach;
    int need;
    int lo;
    int hi;
    for (int n = 0; n < int'(strips * sb_rows); n++) begin
      int r = n / int'(strips);
      int k = n % int'(strips);
      for (int ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin
        reach = int'(REF_REACH_OF[ref_idx]);
        need = r * int'(strips) + ((k + reach > int'(strips) - 1) ? int'(strips) - 1 : k + reach);
        while (int'(filled[ref_idx]) <= need) @(posedge clk);
      end
      for (int ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin
        reach = int'(REF_REACH_OF[ref_idx]);
        lo = (k - reach < 0) ? 0 : k - reach;
        hi = (k + reach > int'(strips) - 1) ? int'(strips) - 1 : k + reach;
        for (int c = lo; c <= hi; c++) check_strip(ref_idx, r, c);
      end
      e_done_cycle[n] = longint'(cycles);
      if (n > 0) release_sb(n - 1);
    end
    release_sb(int'(strips * sb_rows) - 1);
  endtask

  // The fill of the next SB row's first strip must start while the row's last
  // SB is still in stage E
  task automatic check_prefetch();
    for (int ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin
      for (int r = 0; r + 1 < int'(sb_rows); r++) begin
        int unsigned next_strip = (r + 1) * strips;
        int unsigned last_sb = (r + 1) * strips - 1;
        if (!first_cmd_cycle[ref_idx].exists(next_strip)
            || first_cmd_cycle[ref_idx][next_strip] >= e_done_cycle[last_sb]) begin
          note_error($sformatf("ref %0d: strip 0 of SB row %0d was not fetched ahead", ref_idx, r + 1));
        end
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    string test_case = "pan";
    void'($value$plusargs("case=%s", test_case));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    strips   = (width + 63) / 64;
    sb_rows  = (height + 63) / 64;
    stride   = 64 * strips;
    buf_size = stride * 64 * sb_rows * 3 / 2;

    rst_n    = 1'b0;
    start    = 1'b0;
    enable   = '1;
    win_done = 1'b0;
    luma_en  = 1'b0;
    dec_en   = 1'b0;
    read_ref = '0;
    luma_slot = '0;
    luma_row = '0;
    dec_slot = '0;
    dec_row  = '0;
    chroma_offset = axi_addr_t'(stride * 64 * sb_rows);
    for (int ref_idx = 0; ref_idx < ME_REFS; ref_idx++) base[ref_idx] = axi_addr_t'(ref_base(ref_idx));
    if (test_case == "slow") begin
      u_memory.set_latency(40, 120, 2, 8);
      u_memory.set_backpressure(30, 30, 0, 0, 0);
      release_delay_max = 400;
    end
    load_references();
    for (int ref_idx = 0; ref_idx < ME_REFS; ref_idx++) build_commands(ref_idx);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    run_frame();
    repeat (100) @(posedge clk);

    for (int ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin
      if (cmd_expect[ref_idx].size() != 0) begin
        note_error($sformatf("ref %0d: %0d commands never issued", ref_idx, cmd_expect[ref_idx].size()));
      end
      if (int'(filled[ref_idx]) != int'(strips * sb_rows)) begin
        note_error($sformatf("ref %0d: %0d strips filled of %0d", ref_idx, filled[ref_idx], strips * sb_rows));
      end
    end
    check_prefetch();
    if (u_memory.protocol_errors != 0) note_error("memory protocol errors");
    $display("%0dx%0d: %0d window rows and %0d commands checked in %0d cycles", width, height,
             checked_rows, checked_cmds, cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule : tb_me_win
