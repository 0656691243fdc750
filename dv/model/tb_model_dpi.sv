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

  // Watchdog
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
    if (errors != 0 || updated == 0 || adapted == 0) begin
      $display("TEST FAILED: frame end through DPI, %0d errors, %0d updates, %0d adapted bytes",
               errors, updated, adapted);
      $finish;
    end
    $display("frame end through DPI: %0d updates, %0d adapted bytes", updated, adapted);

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
