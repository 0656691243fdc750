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
  import "DPI-C" function int me_ref_subpel_dpi(input int enable);
  import "DPI-C" function int me_ref_sb_dpi(
    input int sb_col,
    input int sb_row
  );
  import "DPI-C" function void me_ref_span_dpi(
    input int ref_idx,
    input int plane,
    input int x,
    input int y,
    output bit [575:0] data
  );
  import "DPI-C" function int me_ref_entry_dpi(
    input  int ref_idx,
    input  int index,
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
  logic                                      me_stop;
  logic                                      me_start;
  logic                                      me_done;
  logic            [       ME_REFS-1:0]      win_cmd_valid;
  logic            [       ME_REFS-1:0]      win_cmd_ready;
  wv_dma_cmd_t     [       ME_REFS-1:0]      win_cmd;
  logic            [       ME_REFS-1:0]      win_valid;
  logic            [       ME_REFS-1:0]      win_ready;
  wv_dma_rdata_t   [       ME_REFS-1:0]      win_data;
  logic                                      win_done;
  logic                                      cand_valid;
  logic                                      cand_bank;
  logic                                      cand_done;
  logic            [ME_CAND_ADDR_W-1:0]      cand_addr;
  logic                                      cand_en;
  wv_me_cand_t                               cand_data;
  logic                                      span_req_valid;
  logic                                      span_req_ready;
  wv_me_span_req_t                           span_req;
  logic                                      span_valid;
  logic            [ MD_SPAN_BYTES-1:0][7:0] span_data;
  logic                                      pmv_en;
  logic            [    PMV_ADDR_W-1:0]      pmv_addr;
  logic            [   PMV_ENTRY_W-1:0]      pmv_data;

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
      .me_md_cand_data_o     (cand_data),
      .md_me_pmv_en_i        (pmv_en),
      .md_me_pmv_addr_i      (pmv_addr),
      .me_md_pmv_data_o      (pmv_data),
      .md_me_win_rd_valid_i  (span_req_valid),
      .me_md_win_rd_ready_o  (span_req_ready),
      .md_me_win_rd_i        (span_req),
      .me_md_win_rd_valid_o  (span_valid),
      .me_md_win_rd_data_o   (span_data)
  );

  for (genvar ref_idx = 0; ref_idx < ME_REFS; ref_idx++) begin : g_win
    assign rd_cmd_valid[RID_WIN_LAST+ref_idx] = win_cmd_valid[ref_idx];
    assign rd_cmd[RID_WIN_LAST+ref_idx]       = win_cmd[ref_idx];
    assign rd_ready[RID_WIN_LAST+ref_idx]     = win_ready[ref_idx];
    assign win_cmd_ready[ref_idx]             = rd_cmd_ready[RID_WIN_LAST+ref_idx];
    assign win_valid[ref_idx]                 = rd_valid[RID_WIN_LAST+ref_idx];
    assign win_data[ref_idx]                  = rd_data[RID_WIN_LAST+ref_idx];
  end

  assign mem_stop   = me_stop;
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
  localparam int unsigned REF_BUF[3] = '{2, 9, 7};

  int unsigned     width = 192;
  int unsigned     height = 128;
  int unsigned     qindex = 100;
  int              pan_row        [3] = '{5, 4, -4};
  int              pan_col        [3] = '{-11, 8, -4};
  int unsigned     ref_enable = 7;
  int              src_ref = 0;
  longint unsigned stride;
  longint unsigned buf_size;
  int unsigned     sb_cols;
  int unsigned     sb_rows;
  int              left_rows      [3][$];
  int              left_cols      [3][$];
  bit              left_valid     [3];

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
        u_memory.write_byte(SRC_Y + longint'(y) * stride + longint'(x), 8'(ref_pixel(
                            src_ref, x + pan_col[src_ref], y + pan_row[src_ref])));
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
  int unsigned subpel = 1;

  task automatic load_model_frame();
    bit [127:0] word;
    bit [ 63:0] entry;
    if (me_ref_subpel_dpi(int'(subpel)) != 0) fail("the reference refused the sub-pel setting");
    if (me_ref_frame_dpi(
            int'(width),
            int'(height),
            int'(kind),
            int'(model_seed),
            int'(qindex),
            int'(ref_enable),
            int'(use_prev)
        ) != 0) begin
      fail("the reference refused the frame");
    end
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      for (int plane = 0; plane < 2; plane++) begin
        for (int y = 0; y < int'(sb_rows) * (plane == 0 ? 64 : 32); y++) begin
          for (int x16 = 0; x16 < int'(stride) / 16; x16++) begin
            longint unsigned addr = ref_base(
                ref_idx
            ) + (plane == 0 ? 0 : stride * 64 * sb_rows) + longint'(y) * stride +
                longint'(16 * x16);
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
          if (w < 256)
            addr = SRC_Y + longint'(64 * r + w / 4) * stride + longint'(64 * k + 16 * (w % 4));
          else
            addr = SRC_UV + longint'(32 * r + (w - 256) / 4) * stride + longint'(64 * k + 16 * (w % 4));
          for (int i = 0; i < 16; i++) u_memory.write_byte(addr + longint'(i), word[8*i+:8]);
        end
      end
    end
    for (int mi_row = 0; mi_row < 8 * int'(sb_rows); mi_row++) begin
      for (int mi_col = 0; mi_col < 8 * int'(sb_cols); mi_col++) begin
        longint unsigned addr = mvf_addr(mi_row, mi_col);
        me_ref_mvf_entry_dpi(mi_col, mi_row, entry);
        for (int i = 0; i < 8; i++) u_memory.write_byte(addr + longint'(i), entry[8*i+:8]);
      end
    end
  endtask


  // Span reads of the SB that mode decision holds, inside each reference's
  // reach or clamped past the frame edge
  int unsigned spans_checked = 0;

  task automatic compare_spans(int sb, int count);
    int k = sb % int'(sb_cols);
    int r = sb / int'(sb_cols);
    bit [575:0] expect_data;
    for (int n = 0; n < count; n++) begin
      int ref_idx = $urandom_range(0, 2);
      int plane = $urandom_range(0, 1);
      int reach = (ref_idx == 0) ? 2 : 1;
      int margin = (ref_idx == 0) ? 56 : 40;
      int rows = (ref_idx == 0) ? 176 : 144;
      int lo_x = (k - reach <= 0) ? -80 : 64 * (k - reach);
      int hi_x = (k + reach >= int'(sb_cols) - 1) ? int'(width) + 8 : 64 * (k + reach + 1) - 72;
      int top = (plane == 0) ? 64 * r - margin : 32 * r - margin / 2;
      int depth = (plane == 0) ? rows : rows / 2;
      int x = $urandom_range(0, hi_x - lo_x) + lo_x;
      int y = $urandom_range(0, depth - 1) + top;
      int wait_cycles = 0;
      if (!ref_enable[ref_idx]) continue;
      if (plane == 1) x = x & ~1;
      span_req.ref_idx <= 2'(ref_idx);
      span_req.plane   <= 1'(plane);
      span_req.x       <= COORD_W'(x);
      span_req.y       <= COORD_W'(y);
      span_req_valid   <= 1'b1;
      do @(posedge clk); while (!span_req_ready);
      span_req_valid <= 1'b0;
      do begin
        @(negedge clk);
        wait_cycles++;
      end while (!span_valid && wait_cycles < 20);
      me_ref_span_dpi(ref_idx, plane, x, y, expect_data);
      spans_checked++;
      if (!span_valid || span_data != expect_data) begin
        note_error($sformatf(
                   "SB %0d span ref %0d plane %0d at %0d,%0d: valid %0d, data %h, model %h",
                   sb,
                   ref_idx,
                   plane,
                   x,
                   y,
                   span_valid,
                   span_data,
                   expect_data
                   ));
      end
    end
  endtask

  task automatic compare_sb(int sb);
    int k = sb % int'(sb_cols);
    int r = sb / int'(sb_cols);
    wv_me_cand_t data;
    int valid, mv_row, mv_col, cost;
    if (me_ref_sb_dpi(k, r) != 0) fail("the reference failed on an SB");
    compare_spans(sb, 40);
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      for (int idx = 0; idx < int'(ME_SHAPES); idx++) begin
        read_entry(ref_idx, idx, data);
        valid = me_ref_entry_dpi(ref_idx, idx, mv_row, mv_col, cost);
        compared++;
        if (int'(data.valid) != valid || int'($signed(
                data.mv.row
            )) != mv_row || int'($signed(
                data.mv.col
            )) != mv_col || int'(data.cost) != cost) begin
          note_error($sformatf(
                     "SB %0d ref %0d entry %0d: valid %0d mv %0d,%0d cost %0d, model %0d mv %0d,%0d cost %0d",
                     sb,
                     ref_idx,
                     idx,
                     data.valid,
                     $signed(
                         data.mv.row
                     ),
                     $signed(
                         data.mv.col
                     ),
                     data.cost,
                     valid,
                     mv_row,
                     mv_col,
                     cost
                     ));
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

  // Every entry of the MV field store against the previous frame's field in
  // memory, zero outside the frame and when the frame does not use it
  int unsigned mvf_buf = 0;
  int unsigned pmv_checked = 0;
  int unsigned pmv_nonzero = 0;

  function automatic longint unsigned mvf_addr(int mi_row, int mi_col);
    return MVF_BASE + longint'(mvf_buf) * longint'(sb_cols * sb_rows * 512 + 256)
        + longint'(mi_row * 8 * int'(sb_cols) + mi_col) * 8;
  endfunction

  task automatic check_pmv(int sb);
    int k = sb % int'(sb_cols);
    int r = sb / int'(sb_cols);
    for (int index = 0; index < 64; index++) begin
      int mi_row = 8 * r + index / 8;
      int mi_col = 8 * k + index % 8;
      bit [63:0] expected = '0;
      if (use_prev != 0 && mi_row < (int'(height) + 7) / 8 && mi_col < (int'(width) + 7) / 8) begin
        for (int i = 0; i < 8; i++) expected[8*i+:8] = u_memory.read_byte(mvf_addr(mi_row, mi_col) + i);
      end
      pmv_addr <= {cand_bank, 6'(index)};
      pmv_en   <= 1'b1;
      @(posedge clk);
      pmv_en <= 1'b0;
      @(negedge clk);
      if (pmv_data !== expected) begin
        note_error($sformatf("SB %0d MV field store mi (%0d, %0d): got %h expected %h", sb, mi_row,
                             mi_col, pmv_data, expected));
      end
      pmv_checked++;
      if (expected != '0) pmv_nonzero++;
    end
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

  // ===========================================================================
  // Sub-pel prediction of a square block, from the filter taps alone
  // ===========================================================================
  localparam int FILTER[4][8] = '{
      '{0, 0, 0, 128, 0, 0, 0, 0},
      '{-1, 4, -16, 112, 37, -11, 4, -1},
      '{-1, 6, -19, 78, 78, -19, 6, -1},
      '{-1, 4, -11, 37, 112, -16, 4, -1}
  };

  function automatic int clip_round(int sum);
    int value = (sum + 64) >>> 7;
    return (value < 0) ? 0 : (value > 255) ? 255 : value;
  endfunction

  function automatic bit refined_entry(int ref_idx, int idx);
    if (idx == 0 || (idx >= 5 && idx <= 8)) return 1'b1;
    return ref_idx == 0 && ((idx >= 25 && idx <= 40) || idx >= 105);
  endfunction

  function automatic int subpel_sad(int ref_idx, int x0, int y0, int size, int q_row, int q_col);
    int x = x0 + (q_col >>> 2);
    int y = y0 + (q_row >>> 2);
    int col_phase = q_col & 3;
    int row_phase = q_row & 3;
    int horizontal[][];
    int sad = 0;
    horizontal = new[size + 7];
    for (int i = 0; i < size + 7; i++) begin
      horizontal[i] = new[size];
      for (int j = 0; j < size; j++) begin
        int sum = 0;
        for (int t = 0; t < 8; t++) sum += FILTER[col_phase][t] * ref_pixel(ref_idx, x + j + t - 3, y + i - 3);
        horizontal[i][j] = clip_round(sum);
      end
    end
    for (int i = 0; i < size; i++) begin
      for (int j = 0; j < size; j++) begin
        int sum = 0;
        int pred;
        for (int t = 0; t < 8; t++) sum += FILTER[row_phase][t] * horizontal[i+t][j];
        pred = clip_round(sum);
        sad += (source_pixel(x0 + j, y0 + i) > pred) ? source_pixel(x0 + j, y0 + i) - pred
                                                      : pred - source_pixel(x0 + j, y0 + i);
      end
    end
    return sad;
  endfunction

  // Every entry must hold the SAD of its own vector plus its MV cost, and the
  // reference the source was made from must reach the cost of the true motion.
  // The first predictor is the left SB's integer 64x64 vector, which a
  // refined 64x64 entry gives only to within one pel when it is not a whole
  // pel, so each of its candidates is allowed as P0.
  task automatic check_sb(int sb);
    int k = sb % int'(sb_cols);
    int r = sb / int'(sb_cols);
    wv_me_cand_t data;
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      int limit_col = (ref_idx == 0) ? 32 : 16;
      int p0_rows[$];
      int p0_cols[$];
      int next_rows[$];
      int next_cols[$];
      if (k > 0 && left_valid[ref_idx]) begin
        for (int i = 0; i < left_rows[ref_idx].size(); i++) begin
          int value = left_rows[ref_idx][i];
          p0_rows.push_back((value > 16) ? 16 : (value < -16) ? -16 : value);
        end
        for (int i = 0; i < left_cols[ref_idx].size(); i++) begin
          int value = left_cols[ref_idx][i];
          p0_cols.push_back((value > limit_col) ? limit_col : (value < -limit_col) ? -limit_col
                                                                                  : value);
        end
      end else begin
        p0_rows.push_back(0);
        p0_cols.push_back(0);
      end
      for (int idx = 0; idx < int'(ME_SHAPES); idx++) begin
        int bx, by, bw, bh;
        int q_row, q_col;
        int sad;
        bit matched;
        int bound;
        read_entry(ref_idx, idx, data);
        checked++;
        if (!ref_enable[ref_idx]) begin
          if (data != '0)
            note_error($sformatf("SB %0d ref %0d entry %0d not zero", sb, ref_idx, idx));
          continue;
        end
        entry_block(idx, bx, by, bw, bh);
        q_row = int'($signed(data.mv.row)) / 2;
        q_col = int'($signed(data.mv.col)) / 2;
        if (refined_entry(ref_idx, idx)) begin
          sad = subpel_sad(ref_idx, 64 * k + bx, 64 * r + by, bw, q_row, q_col);
        end else begin
          sad = 0;
          for (int y = 0; y < bh; y++) begin
            for (int x = 0; x < bw; x++) begin
              int a = source_pixel(64 * k + bx + x, 64 * r + by + y);
              int b = ref_pixel(ref_idx, 64 * k + bx + x + q_col / 4, 64 * r + by + y + q_row / 4);
              sad += (a > b) ? a - b : b - a;
            end
          end
        end
        matched = 1'b0;
        bound   = 0;
        foreach (p0_rows[i]) begin
          foreach (p0_cols[j]) begin
            int true_cost = mv_cost(4 * (pan_row[ref_idx] - p0_rows[i]),
                                    4 * (pan_col[ref_idx] - p0_cols[j]));
            if (int'(data.cost) == sad + mv_cost(q_row - 4 * p0_rows[i], q_col - 4 * p0_cols[j]))
              matched = 1'b1;
            if (true_cost > bound) bound = true_cost;
          end
        end
        if (!data.valid || !matched || (data.mv.row % 2) != 0 || (data.mv.col % 2) != 0
            || (!refined_entry(ref_idx, idx) && ((q_row % 4) != 0 || (q_col % 4) != 0))) begin
          note_error($sformatf(
                     "SB %0d ref %0d entry %0d: valid %0d mv %0d,%0d cost %0d, its SAD is %0d",
                     sb, ref_idx, idx, data.valid, $signed(data.mv.row), $signed(data.mv.col),
                     data.cost, sad));
        end
        // Past the frame edge the source repeats its last column, which the
        // moved reference does not, and the coarse vectors of an SB that
        // crosses the edge need not lie near the motion, so only whole SBs
        // inside the frame qualify
        if (ref_idx == src_ref && 64 * k + 64 <= int'(width) && 64 * r + 64 <= int'(height)
            && int'(data.cost) > bound) begin
          note_error($sformatf(
                     "SB %0d ref %0d entry %0d: cost %0d above that of the true motion %0d,%0d",
                     sb, ref_idx, idx, data.cost, pan_row[ref_idx], pan_col[ref_idx]));
        end
        // Integer vectors within three quarter pels of the refined 64x64
        if (idx == 0) begin
          for (int v = (q_row - 3) >>> 2; v <= (q_row + 3) >>> 2; v++)
            if (q_row - 4 * v >= -3 && q_row - 4 * v <= 3) next_rows.push_back(v);
          for (int v = (q_col - 3) >>> 2; v <= (q_col + 3) >>> 2; v++)
            if (q_col - 4 * v >= -3 && q_col - 4 * v <= 3) next_cols.push_back(v);
        end
      end
      left_rows[ref_idx]  = next_rows;
      left_cols[ref_idx]  = next_cols;
      // The 64x64 vector is the next SB's first predictor
      left_valid[ref_idx] = (k != int'(sb_cols) - 1);
    end
  endtask

  task automatic run_md();
    for (int sb = 0; sb < int'(sb_cols * sb_rows); sb++) begin
      do @(negedge clk); while (!cand_valid);
      if (use_model) compare_sb(sb);
      else check_sb(sb);
      check_pmv(sb);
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
  // Frame runs, whole or interrupted by a stop or a reset
  // ===========================================================================
  int unsigned frame_cycles;
  string       test_case = "run";
  bit          quiet_watch = 1'b0;

  task automatic start_frame();
    me_start  <= 1'b1;
    mem_start <= 1'b1;
    @(posedge clk);
    me_start  <= 1'b0;
    mem_start <= 1'b0;
  endtask

  task automatic run_frame();
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) left_valid[ref_idx] = 1'b0;
    sb_busy_sum = 0;
    sb_busy_max = 0;
    sb_count    = 0;
    checked     = 0;
    compared    = 0;
    start_frame();
    frame_cycles = cycles;
    fork
      run_md();
      begin
        while (!me_done) @(posedge clk);
        frame_cycles = cycles - frame_cycles;
      end
    join
  endtask

  // No port may start a transfer or hand anything over while the unit is in
  // reset or after a stop
  always @(negedge clk) begin
    if (quiet_watch && (win_cmd_valid != '0 || rd_cmd_valid[RID_MVF] || e_src_en || e_src_done
                        || cand_valid)) begin
      note_error("a port is active after a stop or in reset");
    end
  end

  task automatic interrupt_frame(bit by_reset);
    int unsigned wait_cycles = $urandom_range(3000, 9000);
    start_frame();
    fork
      run_md();
      repeat (wait_cycles) @(posedge clk);
    join_any
    disable fork;
    cand_done <= 1'b0;
    win_done  <= 1'b0;
    cand_en   <= 1'b0;
    pmv_en    <= 1'b0;
    if (by_reset) begin
      rst_n <= 1'b0;
      @(posedge clk);
      @(negedge clk);
      quiet_watch = 1'b1;
      repeat (20) @(posedge clk);
      @(negedge clk);
      quiet_watch = 1'b0;
      rst_n <= 1'b1;
      @(posedge clk);
      $display("reset after %0d cycles of the frame, new frame in the first cycle after it",
               wait_cycles);
    end else begin
      me_stop <= 1'b1;
      @(posedge clk);
      me_stop <= 1'b0;
      @(negedge clk);
      quiet_watch = 1'b1;
      while (!mem_idle) @(negedge clk);
      repeat (50) @(negedge clk);
      quiet_watch = 1'b0;
      @(posedge clk);
      $display("stop after %0d cycles of the frame", wait_cycles);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("qindex=%d", qindex));
    void'($value$plusargs("refs=%d", ref_enable));
    void'($value$plusargs("src_ref=%d", src_ref));
    void'($value$plusargs("kind=%d", kind));
    void'($value$plusargs("model_seed=%d", model_seed));
    void'($value$plusargs("use_prev=%d", use_prev));
    void'($value$plusargs("mvf_buf=%d", mvf_buf));
    void'($value$plusargs("subpel=%d", subpel));
    use_model = $test$plusargs("model");
    void'($value$plusargs("case=%s", test_case));
    sb_cols            = (width + 63) / 64;
    sb_rows            = (height + 63) / 64;
    stride             = 64 * sb_cols;
    buf_size           = stride * 64 * sb_rows * 3 / 2;

    rst_n              = 1'b0;
    me_stop            = 1'b0;
    me_start           = 1'b0;
    mem_start          = 1'b0;
    win_done           = 1'b0;
    cand_done          = 1'b0;
    cand_en            = 1'b0;
    cand_addr          = '0;
    pmv_en             = 1'b0;
    pmv_addr           = '0;
    span_req_valid     = 1'b0;
    span_req           = '0;
    m_src_done         = 1'b0;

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
    cfg.mvf_buf_size   = 32'(sb_cols * sb_rows * 512 + 256);
    cfg.mvf_rd_buf     = MVF_IDX_W'(mvf_buf);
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
    if (test_case == "stop" || test_case == "reset") begin
      interrupt_frame(test_case == "reset");
      if (use_model) load_model_frame();
    end
    run_frame();
    repeat (20) @(posedge clk);
    if (u_memory.protocol_errors != 0) note_error("memory protocol errors");
    if (use_model)
      $display("%0d entries and %0d spans compared with the reference", compared, spans_checked);
    $display("%0dx%0d: %0d entries checked, %0d cycles per SB in the frame", width, height,
             checked, frame_cycles / (sb_cols * sb_rows));
    if (sb_count != sb_cols * sb_rows) note_error("bank hand-overs do not match the SBs");
    $display("%0d MV field store entries checked, %0d of them nonzero", pmv_checked, pmv_nonzero);
    if (use_prev != 0 && pmv_nonzero == 0) note_error("the MV field store held no nonzero entry");
    $display("busy cycles per SB: mean %0d, largest %0d", sb_busy_sum / sb_count, sb_busy_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule : tb_me
