// =============================================================================
// tb_md_mc.sv : motion compensation engine testbench
// =============================================================================

module tb_md_mc;
  import wv_pkg::*;
  import wv_me_pkg::*;
  import wv_md_mc_pkg::*;

  localparam int SPAN_LATENCY = 6;
  localparam int MAX_W = 512;
  localparam int MAX_H = 320;

  // ===========================================================================
  // Settings
  // ===========================================================================
  int width = 200;
  int height = 136;
  int jobs = 400;
  int far = 0;  // vectors far past the frame edges
  int gaps = 0;  // random idle cycles between jobs
  int stalls = 0;  // random holds of the span requests
  int watchdog = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ===========================================================================
  // Reference frame, luma and the two chroma planes
  // ===========================================================================
  byte unsigned luma[MAX_H][MAX_W];
  byte unsigned chroma[2][MAX_H/2][MAX_W/2];

  function automatic int clampi(int v, int lo, int hi);
    return (v < lo) ? lo : ((v > hi) ? hi : v);
  endfunction

  function automatic int pel(int plane, int x, int y);
    if (plane == 0) begin
      return luma[clampi(y, 0, height - 1)][clampi(x, 0, width - 1)];
    end
    return chroma[plane-1][clampi(y, 0, (height + 1) / 2 - 1)][clampi(x, 0, (width + 1) / 2 - 1)];
  endfunction

  // Taps of the regular filter, typed here apart from the design's package
  int filter[16][8] = '{
      '{0, 0, 0, 128, 0, 0, 0, 0},
      '{0, 1, -5, 126, 8, -3, 1, 0},
      '{-1, 3, -10, 122, 18, -6, 2, 0},
      '{-1, 4, -13, 118, 27, -9, 3, -1},
      '{-1, 4, -16, 112, 37, -11, 4, -1},
      '{-1, 5, -18, 105, 48, -14, 4, -1},
      '{-1, 5, -19, 97, 58, -16, 5, -1},
      '{-1, 6, -19, 88, 68, -18, 5, -1},
      '{-1, 6, -19, 78, 78, -19, 6, -1},
      '{-1, 5, -18, 68, 88, -19, 6, -1},
      '{-1, 5, -16, 58, 97, -19, 5, -1},
      '{-1, 4, -14, 48, 105, -18, 5, -1},
      '{-1, 4, -11, 37, 112, -16, 4, -1},
      '{-1, 3, -9, 27, 118, -13, 4, -1},
      '{0, 2, -6, 18, 122, -10, 3, -1},
      '{0, 1, -3, 8, 126, -5, 1, 0}
  };

  function automatic int clip8(int v);
    return (v < 0) ? 0 : ((v > 255) ? 255 : v);
  endfunction

  // ===========================================================================
  // Decoder prediction
  // ===========================================================================
  // The decoder copies when both phases are 0, filters in one direction when
  // one phase is 0, and otherwise filters h + 7 rows horizontally from
  // iy - 3 into a clipped intermediate, then vertically.
  int pred_ref[64][64];

  task automatic predict(input int plane, input int bx, input int by, input int bw, input int bh,
                         input int mv_row, input int mv_col);
    int ss;
    int ix;
    int iy;
    int fx;
    int fy;
    int tmp[71][64];
    ss = (plane == 0) ? 0 : 1;
    ix = (bx >>> ss) + (mv_col >>> (3 + ss));
    iy = (by >>> ss) + (mv_row >>> (3 + ss));
    fx = (ss == 0) ? ((mv_col & 7) * 2) : (mv_col & 15);
    fy = (ss == 0) ? ((mv_row & 7) * 2) : (mv_row & 15);
    bw = bw >> ss;
    bh = bh >> ss;
    if (fx == 0 && fy == 0) begin
      for (int i = 0; i < bh; i++) begin
        for (int j = 0; j < bw; j++) begin
          pred_ref[i][j] = pel(plane, ix + j, iy + i);
        end
      end
    end else if (fy == 0) begin
      for (int i = 0; i < bh; i++) begin
        for (int j = 0; j < bw; j++) begin
          int acc = 0;
          for (int t = 0; t < 8; t++) acc += filter[fx][t] * pel(plane, ix + j + t - 3, iy + i);
          pred_ref[i][j] = clip8((acc + 64) >>> 7);
        end
      end
    end else if (fx == 0) begin
      for (int i = 0; i < bh; i++) begin
        for (int j = 0; j < bw; j++) begin
          int acc = 0;
          for (int t = 0; t < 8; t++) acc += filter[fy][t] * pel(plane, ix + j, iy + i + t - 3);
          pred_ref[i][j] = clip8((acc + 64) >>> 7);
        end
      end
    end else begin
      for (int i = 0; i < bh + 7; i++) begin
        for (int j = 0; j < bw; j++) begin
          int acc = 0;
          for (int t = 0; t < 8; t++) acc += filter[fx][t] * pel(plane, ix + j + t - 3, iy + i - 3);
          tmp[i][j] = clip8((acc + 64) >>> 7);
        end
      end
      for (int i = 0; i < bh; i++) begin
        for (int j = 0; j < bw; j++) begin
          int acc = 0;
          for (int t = 0; t < 8; t++) acc += filter[fy][t] * tmp[i+t][j];
          pred_ref[i][j] = clip8((acc + 64) >>> 7);
        end
      end
    end
  endtask

  // ===========================================================================
  // Span port model: requests taken in cycle 0 of four, data six cycles later
  // ===========================================================================
  logic            [              1:0]      phase_q;
  logic                                     span_valid;
  logic                                     span_ready;
  wv_me_span_req_t                          span_req;
  logic                                     span_rsp_valid;
  logic            [MC_SPAN_BYTES-1:0][7:0] span_rsp;
  logic            [ SPAN_LATENCY-1:0]      pipe_valid_q;
  logic            [MC_SPAN_BYTES-1:0][7:0] pipe_data_q    [SPAN_LATENCY];
  int                                       spans_taken;

  assign span_ready     = rst_n && (phase_q == 2'd0);
  assign span_rsp_valid = pipe_valid_q[SPAN_LATENCY-1];
  assign span_rsp       = pipe_data_q[SPAN_LATENCY-1];

  function automatic logic [MC_SPAN_BYTES-1:0][7:0] span_bytes(wv_me_span_req_t req);
    logic [MC_SPAN_BYTES-1:0][7:0] bytes;
    for (int i = 0; i < MC_SPAN_BYTES; i++) begin
      if (req.plane) begin
        bytes[i] = 8'(pel(1 + (i & 1), (int'(req.x) >>> 1) + i / 2, int'(req.y)));
      end else begin
        bytes[i] = 8'(pel(0, int'(req.x) + i, int'(req.y)));
      end
    end
    return bytes;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= '0;
      pipe_valid_q <= '0;
      spans_taken  <= 0;
    end else begin
      phase_q      <= phase_q + 2'd1;
      pipe_valid_q <= {pipe_valid_q[SPAN_LATENCY-2:0], span_valid && span_ready};
      if (span_valid && span_ready) begin
        pipe_data_q[0] <= span_bytes(span_req);
        spans_taken    <= spans_taken + 1;
      end
      for (int k = 1; k < SPAN_LATENCY; k++) begin
        pipe_data_q[k] <= pipe_data_q[k-1];
      end
    end
  end

  // ===========================================================================
  // Engine
  // ===========================================================================
  logic                          job_valid;
  logic                          job_ready;
  wv_md_mc_job_t                 job;
  logic                          busy;
  logic                          hold;
  logic                          pred_valid;
  wv_md_mc_beat_t                pred_beat;
  logic           [MC_LANES-1:0][7:0] pred;

  wv_md_mc u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .clear_i             (1'b0),
      .job_valid_i         (job_valid),
      .job_ready_o         (job_ready),
      .job_i               (job),
      .busy_o              (busy),
      .hold_i              (hold),
      .md_me_win_rd_valid_o(span_valid),
      .me_md_win_rd_ready_i(span_ready),
      .md_me_win_rd_o      (span_req),
      .me_md_win_rd_valid_i(span_rsp_valid),
      .me_md_win_rd_data_i (span_rsp),
      .pred_valid_o        (pred_valid),
      .pred_beat_o         (pred_beat),
      .pred_o              (pred)
  );

  // ===========================================================================
  // Expected beats
  // ===========================================================================
  typedef struct {
    int   row;
    int   group;
    int   lanes;
    bit   last;
    int   pix[16];
    int   job;
  } beat_t;

  beat_t expected[$];
  int    errors = 0;
  int    beats_seen = 0;
  int    span_rows = 0;

  task automatic expect_job(input int index, input wv_md_mc_job_t j);
    int bw;
    int bh;
    int plane_w;
    int plane_h;
    int halves;
    beat_t b;
    bw = 1 << j.width_log;
    bh = 1 << j.height_log;
    b.job = index;
    if (!j.chroma) begin
      predict(0, int'(j.x), int'(j.y), bw, bh, int'(j.mv.row), int'(j.mv.col));
      span_rows += bh + 7;
      for (int i = 0; i < bh; i++) begin
        for (int g = 0; g < ((bw + 15) / 16); g++) begin
          b.row   = i;
          b.group = g;
          b.lanes = (bw < 16) ? bw : 16;
          b.last  = (i == bh - 1) && (g == (bw + 15) / 16 - 1);
          for (int l = 0; l < 16; l++) b.pix[l] = (l < b.lanes) ? pred_ref[i][16*g+l] : 0;
          expected.push_back(b);
        end
      end
    end else begin
      int uv[2][32][32];
      plane_w = bw / 2;
      plane_h = bh / 2;
      halves  = (bw == 64) ? 2 : 1;
      span_rows += (plane_h + 7) * halves;
      for (int p = 0; p < 2; p++) begin
        predict(1 + p, int'(j.x), int'(j.y), bw, bh, int'(j.mv.row), int'(j.mv.col));
        for (int i = 0; i < plane_h; i++) begin
          for (int k = 0; k < plane_w; k++) uv[p][i][k] = pred_ref[i][k];
        end
      end
      for (int i = 0; i < plane_h; i++) begin
        for (int h = 0; h < halves; h++) begin
          for (int p = 0; p < 2; p++) begin
            if (!j.planes[p]) continue;
            b.row   = i;
            b.group = 2 * h + p;
            b.lanes = (plane_w < 16) ? plane_w : 16;
            b.last  = (i == plane_h - 1) && (h == halves - 1) && (p == 1 || !j.planes[1]);
            for (int l = 0; l < 16; l++) b.pix[l] = (l < b.lanes) ? uv[p][i][16*h+l] : 0;
            expected.push_back(b);
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && pred_valid) begin
      beat_t b;
      beats_seen++;
      if (expected.size() == 0) begin
        $error("beat with nothing expected: row %0d group %0d", pred_beat.row, pred_beat.group);
        errors++;
      end else begin
        b = expected.pop_front();
        if (int'(pred_beat.row) != b.row || int'(pred_beat.group) != b.group
            || pred_beat.last != b.last) begin
          $error("job %0d: beat row %0d group %0d last %0d, expected row %0d group %0d last %0d",
                 b.job, pred_beat.row, pred_beat.group, pred_beat.last, b.row, b.group, b.last);
          errors++;
        end
        for (int l = 0; l < b.lanes; l++) begin
          if (int'(pred[l]) != b.pix[l]) begin
            $error("job %0d row %0d group %0d lane %0d: %0d, expected %0d", b.job, b.row, b.group,
                   l, pred[l], b.pix[l]);
            errors++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  wv_md_mc_job_t queue[$];

  function automatic wv_md_mc_job_t random_job();
    wv_md_mc_job_t j;
    int shape;
    int wl;
    int hl;
    int range;
    // The ten block shapes of 8x8 and larger
    shape = $urandom_range(0, 9);
    wl = 3 + (shape + 1) / 3;
    hl = wl;
    if (shape % 3 == 1) hl = wl + 1;
    if (shape % 3 == 2) wl = wl + 1;
    if (wl > 6) wl = 6;
    if (hl > 6) hl = 6;
    j.width_log = 3'(wl);
    j.height_log = 3'(hl);
    j.ref_idx = 2'($urandom_range(0, 2));
    j.chroma = 1'($urandom_range(0, 2) == 0);
    j.planes = 2'($urandom_range(1, 3));
    j.x = DIM_W'((($urandom_range(0, (width + 63) / 8)) << 3) & ~((1 << wl) - 1));
    j.y = DIM_W'((($urandom_range(0, (height + 63) / 8)) << 3) & ~((1 << hl) - 1));
    range = far ? 2400 : 600;
    j.mv.row = MV_COMP_W'(2 * $urandom_range(0, range) - range);
    j.mv.col = MV_COMP_W'(2 * $urandom_range(0, range) - range);
    // Integer, one-phase and zero vectors now and then
    case ($urandom_range(0, 7))
      0: j.mv.row = MV_COMP_W'(int'(j.mv.row) & ~7);
      1: j.mv.col = MV_COMP_W'(int'(j.mv.col) & ~7);
      2: j.mv = '0;
      default: ;
    endcase
    return j;
  endfunction

  always @(posedge clk) begin
    hold <= stalls && ($urandom_range(0, 3) == 0);
  end

  int first_cycle = -1;
  int last_cycle = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (job_valid && job_ready && first_cycle < 0) first_cycle = cycle;
    if (pred_valid && pred_beat.last) last_cycle = cycle;
  end

  initial begin
    int idle;
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("far=%d", far));
    void'($value$plusargs("gaps=%d", gaps));
    void'($value$plusargs("stalls=%d", stalls));
    if (width > MAX_W || height > MAX_H || width < 16 || height < 16) $fatal(1, "frame size");

    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        luma[y][x] = byte'($urandom_range(0, 255));
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int y = 0; y < (height + 1) / 2; y++) begin
        for (int x = 0; x < (width + 1) / 2; x++) begin
          chroma[p][y][x] = byte'($urandom_range(0, 255));
        end
      end
    end

    // Corner cases first: the largest blocks at every phase pair, then random jobs
    for (int p = 0; p < 16; p += 2) begin
      wv_md_mc_job_t j;
      j = '0;
      j.width_log = 3'd6;
      j.height_log = 3'd6;
      j.chroma = p[1];
      j.planes = 2'b11;
      j.x = DIM_W'(64);
      j.y = DIM_W'(0);
      j.mv.row = MV_COMP_W'(p - 40);
      j.mv.col = MV_COMP_W'(2 * p - 606);
      queue.push_back(j);
    end
    for (int n = 0; n < jobs; n++) queue.push_back(random_job());
    foreach (queue[n]) expect_job(n, queue[n]);

    job_valid = 1'b0;
    job = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    while (queue.size() > 0) begin
      job       <= queue[0];
      job_valid <= 1'b1;
      @(posedge clk);
      while (!job_ready) @(posedge clk);
      void'(queue.pop_front());
      if (gaps && $urandom_range(0, 3) == 0) begin
        job_valid <= 1'b0;
        idle = $urandom_range(1, 300);
        repeat (idle) @(posedge clk);
      end
    end
    job_valid <= 1'b0;
    @(posedge clk);
    while (busy) @(posedge clk);
    repeat (4) @(posedge clk);

    // Results
    if (expected.size() != 0) begin
      $error("%0d beats never seen", expected.size());
      errors++;
    end
    if (spans_taken != span_rows) begin
      $error("%0d span reads, expected %0d", spans_taken, span_rows);
      errors++;
    end
    $display("jobs %0d, beats %0d, span reads %0d, cycles %0d (%0.3f a span read)", jobs + 8,
             beats_seen, spans_taken, last_cycle - first_cycle,
             real'(last_cycle - first_cycle) / real'(spans_taken));
    // Back to back, every span read must take the port's next cycle
    if (!gaps && !stalls && (last_cycle - first_cycle) > 4 * spans_taken + 24) begin
      $error("span reads not back to back: %0d cycles for %0d reads", last_cycle - first_cycle,
             spans_taken);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule : tb_md_mc
