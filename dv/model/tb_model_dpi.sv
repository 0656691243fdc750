// ============================================================================
// tb_model_dpi.sv : encoder model called through DPI
// ============================================================================

module tb_model_dpi;

  import "DPI-C" function int wv_model_encode(
    input string config_path,
    input string input_path,
    input string output_prefix
  );

  import "DPI-C" function int wv_model_prob_frame_end(
    input byte unsigned pre[2039],
    input int unsigned counts[5120],
    input int frame_type,
    input int error_res,
    input int frame_parallel,
    input int last_was_key,
    output byte unsigned cur[2039],
    output byte unsigned pending[2039],
    output shortint unsigned update_store[2039],
    output byte unsigned update_probs[4]
  );

  import "DPI-C" function void wv_model_rc_reset();
  import "DPI-C" function void wv_model_rc_grant(
    input int unsigned desc[48],
    input int layer,
    input int intra,
    input int keyframe,
    input int sbs,
    output int qindex,
    output int lf_level,
    output int est_log,
    output int reinit
  );
  import "DPI-C" function void wv_model_rc_enter_write();
  import "DPI-C" function int wv_model_rc_overflows(input longint bytes);
  import "DPI-C" function void wv_model_rc_commit(input longint bytes);
  import "DPI-C" function void wv_model_rc_drop(input longint bytes);
  import "DPI-C" function int wv_model_rc_log(input longint x);
  import "DPI-C" function longint wv_model_rc_exp(input int l);

  import "DPI-C" function void wv_model_mvref_frame(input int mi_rows, input int mi_cols,
                                                     input int use_prev_mvs);
  import "DPI-C" function int wv_model_mvref_set_mi(input int mi_row, input int mi_col,
                                                     input int ref_frame, input int inter_mode,
                                                     input int mv_row, input int mv_col);
  import "DPI-C" function int wv_model_mvref_set_prev(input int mi_row, input int mi_col,
                                                       input int ref_frame, input int mv_row,
                                                       input int mv_col);
  import "DPI-C" function int wv_model_mvref_list(
    input int tile_start,
    input int tile_end,
    input int mi_row,
    input int mi_col,
    input int width,
    input int height,
    input int ref_frame,
    output int nearest_row,
    output int nearest_col,
    output int near_row,
    output int near_col,
    output int mode_ctx
  );
  import "DPI-C" function int wv_model_mvref_ref_ctx(input int tile_start, input int mi_row,
                                                      input int mi_col, output int p1_ctx,
                                                      output int p2_ctx);

  localparam int CtxBytes = 2039;
  localparam int CoefFirst = 12;
  localparam int SkipFirst = 1740;

  localparam int Width  = 64;
  localparam int Height = 64;

  string outdir;
  string config_path;
  string input_path;
  string prefix;
  string line;
  int    fd;
  int    rc;
  int    status_bytes;
  int    stream_bytes;
  int    tag;
  int    fields;

  byte unsigned      pre         [CtxBytes];
  byte unsigned      cur         [CtxBytes];
  byte unsigned      pending     [CtxBytes];
  shortint unsigned  update_store[CtxBytes];
  byte unsigned      update_probs[4];
  int unsigned       counts      [5120];
  int                errors = 0;
  int                updated = 0;
  int                adapted = 0;

  // Frame end through DPI: the update store must name exactly the changed
  // bytes, and the pending context must follow the adaptation rules
  task automatic check_frame_end(int frame_parallel);
    void'(wv_model_prob_frame_end(pre, counts, 2, 0, frame_parallel, 0, cur, pending, update_store,
                                  update_probs));
    for (int i = 0; i < CtxBytes; i++) begin
      bit in_coef, changed;
      int word;
      in_coef = i >= CoefFirst && i < SkipFirst;
      changed = cur[i] != pre[i];
      updated += changed;
      if (update_store[i][8] != changed || (!changed && update_store[i] != 0)) errors++;
      if (changed && !in_coef && !(i >= SkipFirst && i < SkipFirst + 3)) errors++;
      if (in_coef && changed && !update_probs[(i - CoefFirst) / 432]) errors++;
      if (frame_parallel || !in_coef) begin
        if (pending[i] != cur[i]) errors++;
      end else begin
        word = (i - CoefFirst) / 3;
        adapted += pending[i] != pre[i];
        if (counts[word*5+3] == 0 && counts[word*5+4] == 0 && (i - CoefFirst) % 3 == 0 &&
            pending[i] != pre[i])
          errors++;
      end
    end
  endtask

  // Inter frame end: hand-worked adaptation of a binary, an MV bit and the
  // first two nodes of a y mode tree (s 20, u 128), and no change where a
  // group has no counts
  function automatic int merge20(int pre, int n0, int n1);
    int den, p, f;
    den = n0 + n1;
    p = (n0 * 256 + den / 2) / den;
    p = (p < 1) ? 1 : (p > 255) ? 255 : p;
    f = 128 * ((den < 20) ? den : 20) / 20;
    return (pre * (256 - f) + p * f + 128) >> 8;
  endfunction

  task automatic check_inter_frame_end();
    int expected[int];
    foreach (counts[i]) counts[i] = 0;
    counts[625*5+0] = 30;
    counts[625*5+1] = 10;
    counts[653*5+2] = 5;
    counts[653*5+3] = 15;
    counts[597*5+0] = 10;
    counts[598*5+4] = 30;
    expected[1772] = merge20(pre[1772], 30, 10);
    expected[2000] = merge20(pre[2000], 5, 15);
    expected[1805] = merge20(pre[1805], 10, 30);
    expected[1806] = merge20(pre[1806], 30, 0);
    void'(wv_model_prob_frame_end(pre, counts, 1, 0, 0, 1, cur, pending, update_store, update_probs));
    for (int i = 1743; i < CtxBytes; i++) begin
      if (expected.exists(i)) begin
        if (pending[i] != expected[i]) begin
          $display("inter adaptation at byte %0d: %0d, expected %0d", i, pending[i], expected[i]);
          errors++;
        end
      end else if (pending[i] != pre[i]) begin
        $display("inter adaptation changed byte %0d without counts", i);
        errors++;
      end
    end
  endtask

  // Rate control through DPI, against values worked out from the Rate Control
  // Unit document: LOG and EXP examples, base_qindex on a new bucket and on
  // the frame after it, whose view holds no reference yet, and a drop of a
  // frame larger than the bucket
  int unsigned desc[48];

  task automatic check_rate_control();
    int q, lf, est, reinit;
    if (wv_model_rc_log(1) != 0 || wv_model_rc_log(3) != 24 || wv_model_rc_log(1000) != 159 ||
        wv_model_rc_exp(159) != 992 || wv_model_rc_exp(64) != 16) begin
      $display("TEST FAILED: LOG or EXP through DPI");
      $finish;
    end
    foreach (desc[i]) desc[i] = 0;
    desc[1]  = {16'd64, 16'd64};
    desc[11] = {6'd0, 2'd1, 8'd200, 8'd20, 8'd90};
    desc[13] = 300;
    desc[15] = {16'd100, 16'd200};
    desc[16] = 33333;
    wv_model_rc_reset();
    wv_model_rc_grant(desc, 0, 1, 1, 1, q, lf, est, reinit);
    if (q != 90 || reinit != 1) errors++;
    wv_model_rc_enter_write();
    if (wv_model_rc_overflows(1000) != 0) errors++;
    wv_model_rc_commit(1000);
    wv_model_rc_grant(desc, 0, 1, 0, 1, q, lf, est, reinit);
    if (q != 90 || reinit != 0) errors++;
    wv_model_rc_enter_write();
    if (wv_model_rc_overflows(100000) != 1) errors++;
    wv_model_rc_drop(100000);
    wv_model_rc_grant(desc, 0, 1, 0, 1, q, lf, est, reinit);
    if (q < 106) errors++;
    if (errors != 0) begin
      $display("TEST FAILED: rate control through DPI, %0d errors, last qindex %0d", errors, q);
      $finish;
    end
    $display("rate control through DPI: qindex %0d after a drop at 90", q);
  endtask

  // Watchdog
  // ===========================================================================
  // Reference MV list on a 32x32 frame (4x4 units), values worked out by
  // hand from the decoder's rules
  // ===========================================================================
  task automatic expect_list(string what, int found, int nearest_row, int nearest_col, int near_row,
                             int near_col, int mode_ctx, int want[6]);
    if (found != want[0] || nearest_row != want[1] || nearest_col != want[2] ||
        near_row != want[3] || near_col != want[4] || mode_ctx != want[5]) begin
      $display("TEST FAILED: %s: found %0d nearest (%0d, %0d) near (%0d, %0d) ctx %0d", what, found,
               nearest_row, nearest_col, near_row, near_col, mode_ctx);
      $finish;
    end
  endtask

  task automatic check_mvref();
    int found, nearest_row, nearest_col, near_row, near_col, mode_ctx, p1, p2;
    int want[6];

    // Above neighbour of an 8x8 block at mi (1, 1) on LAST with NEWMV; the
    // left one is intra, so the context counter is 1 + 9 and the context 5,
    // and NEARMV is the zero fill
    wv_model_mvref_frame(4, 4, 0);
    void'(wv_model_mvref_set_mi(0, 1, 1, 3, 10, -6));
    found = wv_model_mvref_list(0, 4, 1, 1, 8, 8, 1, nearest_row, nearest_col, near_row, near_col,
                                mode_ctx);
    want = '{1, 10, -6, 0, 0, 5};
    expect_list("above neighbour", found, nearest_row, nearest_col, near_row, near_col, mode_ctx, want);

    // An odd row is lowered toward zero, and a column past the right edge is
    // clamped to 16 pels beyond it: 128 + (4 - 1 - 1) * 64 = 256
    void'(wv_model_mvref_set_mi(0, 1, 1, 3, 3, 1001));
    found = wv_model_mvref_list(0, 4, 1, 1, 8, 8, 1, nearest_row, nearest_col, near_row, near_col,
                                mode_ctx);
    want = '{1, 2, 256, 0, 0, 5};
    expect_list("clamp and lowering", found, nearest_row, nearest_col, near_row, near_col, mode_ctx,
                want);

    // GOLDEN asks the same block: a previous-frame GOLDEN vector comes
    // first, then the LAST vector of the pass over other references. The
    // above neighbour is NEARESTMV and the left intra, so the context is 5.
    wv_model_mvref_frame(4, 4, 1);
    void'(wv_model_mvref_set_mi(0, 1, 1, 0, 40, 24));
    void'(wv_model_mvref_set_prev(1, 1, 2, -8, 16));
    found = wv_model_mvref_list(0, 4, 1, 1, 8, 8, 2, nearest_row, nearest_col, near_row, near_col,
                                mode_ctx);
    want = '{2, -8, 16, 40, 24, 5};
    expect_list("previous frame and other reference", found, nearest_row, nearest_col, near_row,
                near_col, mode_ctx, want);

    // A left unit in another tile is not seen, and the unit above is intra
    wv_model_mvref_frame(4, 4, 0);
    void'(wv_model_mvref_set_mi(2, 1, 1, 2, 8, 8));
    found = wv_model_mvref_list(2, 4, 2, 2, 16, 16, 1, nearest_row, nearest_col, near_row, near_col,
                                mode_ctx);
    want = '{0, 0, 0, 0, 0, 5};
    expect_list("tile edge", found, nearest_row, nearest_col, near_row, near_col, mode_ctx, want);

    // A 64x64 block that crosses the right and bottom edges: the zero fill
    // is clamped to 128 + (4 - 0 - 8) * 64 = -128 in both components, and
    // no neighbour counts toward the context
    found = wv_model_mvref_list(0, 4, 0, 0, 64, 64, 1, nearest_row, nearest_col, near_row, near_col,
                                mode_ctx);
    want = '{0, -128, -128, -128, -128, 2};
    expect_list("zero fill clamp", found, nearest_row, nearest_col, near_row, near_col, mode_ctx, want);

    // single_ref contexts: above LAST and left GOLDEN give node 0 context
    // 2 * 1 + 2 * 0 = 2 and node 1 context 4 * (GOLDEN) = 4
    void'(wv_model_mvref_set_mi(1, 2, 1, 0, 0, 0));
    void'(wv_model_mvref_set_mi(2, 1, 2, 0, 0, 0));
    void'(wv_model_mvref_ref_ctx(0, 2, 2, p1, p2));
    if (p1 != 2 || p2 != 4) begin
      $display("TEST FAILED: single_ref contexts %0d and %0d, expected 2 and 4", p1, p2);
      $finish;
    end
    $display("reference MV list through DPI: six cases as worked out");
  endtask

  initial begin
    #1ms;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) begin
      outdir = ".";
    end
    config_path = {outdir, "/dpi.cfg"};
    input_path  = {outdir, "/dpi_src.nv12"};
    prefix      = {outdir, "/dpi"};

    // Descriptor and a diagonal ramp source, no zero bytes
    fd = $fopen(config_path, "w");
    $fwrite(fd, "width=%0d\nheight=%0d\nfixed_part=3\nbase_qindex=100\ntag=77\n", Width, Height);
    $fclose(fd);
    fd = $fopen(input_path, "wb");
    for (int y = 0; y < Height * 3 / 2; y++) begin
      for (int x = 0; x < Width; x++) begin
        $fwrite(fd, "%c", 8'(16 + ((x + 2 * y) % 200)));
      end
    end
    $fclose(fd);

    // Frame end on a made-up context and counts on the intra coefficient
    // contexts and the skip contexts
    for (int i = 0; i < CtxBytes; i++) pre[i] = 8'(1 + (i * 37) % 254);
    foreach (counts[i]) counts[i] = 0;
    for (int word = 0; word < 576; word++) begin
      if ((word / 36) % 2 == 0 && word % 5 != 0) begin
        counts[word*5+0] = $urandom_range(0, 400);
        counts[word*5+1] = $urandom_range(0, 200);
        counts[word*5+2] = $urandom_range(0, 100);
        counts[word*5+3] = $urandom_range(0, 50);
        counts[word*5+4] = counts[word*5+3] + $urandom_range(0, 300);
      end
    end
    for (int s = 0; s < 3; s++) begin
      counts[(576+s)*5+0] = $urandom_range(0, 900);
      counts[(576+s)*5+1] = $urandom_range(0, 900);
    end
    check_frame_end(1);
    check_frame_end(0);
    check_inter_frame_end();
    if (errors != 0 || updated == 0 || adapted == 0) begin
      $display("TEST FAILED: frame end through DPI, %0d errors, %0d updates, %0d adapted bytes",
               errors, updated, adapted);
      $finish;
    end
    $display("frame end through DPI: %0d updates, %0d adapted bytes", updated, adapted);

    check_rate_control();
    check_mvref();

    rc = wv_model_encode(config_path, input_path, prefix);
    if (rc != 0) begin
      $display("TEST FAILED: wv_model_encode returned %0d", rc);
      $finish;
    end

    // The status line must report the coded size of the elementary stream
    fd = $fopen({prefix, ".status.txt"}, "r");
    if (fd == 0 || $fgets(line, fd) == 0) begin
      $display("TEST FAILED: no status line");
      $finish;
    end
    $fclose(fd);
    fields = $sscanf(line, "tag=%d outcome=DONE bytes=%d", tag, status_bytes);
    fd = $fopen({prefix, ".vp9"}, "rb");
    if (fd == 0) begin
      $display("TEST FAILED: no stream file");
      $finish;
    end
    void'($fseek(fd, 0, 2));
    stream_bytes = $ftell(fd);
    $fclose(fd);

    if (fields != 2 || tag != 77) begin
      $display("TEST FAILED: status line not understood: %s", line);
    end else if (status_bytes <= 0 || status_bytes != stream_bytes) begin
      $display("TEST FAILED: status bytes %0d, stream file %0d", status_bytes, stream_bytes);
    end else begin
      $display("model coded %0d bytes through DPI", stream_bytes);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
