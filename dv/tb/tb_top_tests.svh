// =============================================================================
// tb_top_tests.svh : tests of the top-level testbench
// =============================================================================

  // ===========================================================================
  // Shared frame flow
  // ===========================================================================
  localparam string CONFIG_ERROR_FRAME = "width=63\nheight=64\nbase_qindex=100\nfixed_part=3\n";

  // Renders the clip and runs the model on one description file
  task automatic prepare_frame(string cfg_path, string clip, string prefix, output string source);
    source = $sformatf("%s/%s_%0dx%0d.nv12", outdir, clip, frame_width, frame_height);
    run_script($sformatf("dv/tests/top/top_clip.sh %s %0dx%0d %s", clip, frame_width,
                         frame_height, source), "clip");
    run_script($sformatf("dv/tests/top/top_model.sh %s %s %s", cfg_path, source, prefix), "model");
  endtask

  // Model status line fields, as the model's status file gives them
  task automatic model_status(string prefix, output int bytes, output int qindex,
                              output int lf_level);
    string text;
    int    keyframe;
    string outcome;
    text = read_text({prefix, ".status.txt"});
    if ($sscanf(text, "tag=%*d outcome=%s bytes=%d qindex=%d lf_level=%d keyframe=%d", outcome,
                bytes, qindex, lf_level, keyframe) != 5)
      fail($sformatf("cannot read %s.status.txt", prefix));
  endtask

  // Writes the frame's outputs and compares them with the model and the decoder
  task automatic check_frame(record_t record, string prefix, string source, string name);
    string ivf, stream, recon, difference;
    int model_bytes, model_qindex, model_lf;
    ivf    = $sformatf("%s/%s.ivf", outdir, name);
    stream = $sformatf("%s/%s.vp9", outdir, name);
    recon  = $sformatf("%s/%s.recon.nv12", outdir, name);

    write_ivf_header(ivf, 1);
    append_ivf_frame(ivf, {desc[9][7:0], desc[8]}, record.bytes, 0);
    void'($system({"rm -f ", stream}));
    append_raw(stream, {desc[9][7:0], desc[8]}, record.bytes);
    dump_recon(recon, record.recon_buf, 1'b0);

    model_status(prefix, model_bytes, model_qindex, model_lf);
    if (record.bytes != model_bytes)
      note_error($sformatf("%s: %0d bytes, model %0d", name, record.bytes, model_bytes));
    if (record.qindex != model_qindex)
      note_error($sformatf("%s: qindex %0d, model %0d", name, record.qindex, model_qindex));
    if (record.lf_level != model_lf)
      note_error($sformatf("%s: lf_level %0d, model %0d", name, record.lf_level, model_lf));
    difference = compare_files(stream, {prefix, ".vp9"});
    if (difference != "") note_error($sformatf("%s: stream against model: %s", name, difference));
    else $display("%s: stream equals the model's, %0d bytes", name, record.bytes);
    difference = compare_files(recon, {prefix, ".recon.nv12"});
    if (difference != "") note_error($sformatf("%s: recon against model: %s", name, difference));
    else $display("%s: recon equals the model's", name);

    $fflush();
    if ($system($sformatf("dv/tests/top/top_decode.sh %s %s %s %0dx%0d", ivf, recon, source,
                          frame_width, frame_height)) != 0)
      note_error($sformatf("%s: decoder check failed, see above", name));
  endtask

  // Checks a record against the frame it should describe
  task automatic expect_record(record_t record, int tag, int outcome, string what);
    if (record.tag != tag || record.outcome != outcome)
      note_error($sformatf("%s: record tag %0d outcome %0d, expected tag %0d outcome %0d", what,
                           record.tag, record.outcome, tag, outcome));
  endtask

  // Cycles per SB from push to record, and the longest source fetch interval
  task automatic check_throughput(longint unsigned cycles);
    int  sbs;
    real mean;
    longint unsigned longest;
    sbs  = sb_cols * sb_rows;
    mean = real'(cycles) / sbs;
    longest = 0;
    for (int i = 4; i < sb_fetch_cycle.size(); i++)
      if (sb_fetch_cycle[i] - sb_fetch_cycle[i-1] > longest)
        longest = sb_fetch_cycle[i] - sb_fetch_cycle[i-1];
    $display("throughput: %0d cycles for %0d SBs, %.0f cycles per SB, longest SB fetch interval %0d",
             cycles, sbs, mean, longest);
    if (sbs >= 60) begin
      if (mean > 9000.0)
        note_error($sformatf("mean of %.0f cycles per SB exceeds the specification's 9,000", mean));
      if (longest > 12000)
        note_error($sformatf("SB fetch interval of %0d cycles exceeds the specification's 12,000",
                             longest));
    end else begin
      $display("throughput figures not checked below 60 SBs");
    end
  endtask

  // ===========================================================================
  // MV field values against the model
  // ===========================================================================
  // The in-frame entries of every encode pass that reached its frame end, by
  // tag, so that a restarted frame keeps its last pass
  logic [63:0] mvf_saved[int][$];

  function automatic void mvf_save_pass(longint unsigned base);
    int tag = int'(mvf_pass_cfg.tag);
    mvf_saved[tag] = {};
    for (int mi_row = 0; mi_row < int'(mvf_pass_cfg.mi_rows); mi_row++) begin
      for (int mi_col = 0; mi_col < int'(mvf_pass_cfg.mi_cols); mi_col++) begin
        logic [63:0] entry;
        for (int i = 0; i < 8; i++)
          entry[8*i+:8] = u_mem.read_byte(base + longint'(mi_row * 8 * int'(mvf_pass_cfg.sb_cols) +
                                                          mi_col) * 8 + i);
        mvf_saved[tag].push_back(entry);
      end
    end
  endfunction

  // PREFIX.mvf.bin holds one field a DONE frame, in order. Inter frames are
  // compared entry for entry, the others are all zero by the buffer checks.
  task automatic check_mv_fields(string prefix, record_t records[$]);
    int          fd, mi_cols, mi_rows, entries, index, bad;
    logic [63:0] field[$];
    fd = $fopen({prefix, ".mvf.bin"}, "rb");
    if (fd == 0) begin
      note_error({"cannot read the model's MV fields ", prefix, ".mvf.bin"});
      return;
    end
    mi_cols = (frame_width + 7) / 8;
    mi_rows = (frame_height + 7) / 8;
    entries = 64 * sb_cols * sb_rows;
    index = 0;
    foreach (records[i]) begin
      if (records[i].outcome != OUTCOME_DONE) continue;
      field.delete();
      for (int e = 0; e < entries; e++) begin
        logic [63:0] entry;
        for (int b = 0; b < 8; b++) begin
          int c = $fgetc(fd);
          if (c < 0) begin
            note_error($sformatf("model MV fields end before frame %0d", i));
            $fclose(fd);
            return;
          end
          entry[8*b+:8] = c[7:0];
        end
        field.push_back(entry);
      end
      if (records[i].frame_type != 1) continue;
      if (!mvf_saved.exists(int'(records[i].tag))) begin
        note_error($sformatf("frame %0d (tag %0d): no MV field pass was saved", i, records[i].tag));
        continue;
      end
      bad = 0;
      index = 0;
      for (int mi_row = 0; mi_row < mi_rows; mi_row++) begin
        for (int mi_col = 0; mi_col < mi_cols; mi_col++) begin
          logic [63:0] expected_entry = field[mi_row * 8 * sb_cols + mi_col];
          logic [63:0] seen_entry = mvf_saved[int'(records[i].tag)][index++];
          if (seen_entry != expected_entry && bad++ < 4)
            note_error($sformatf("frame %0d (tag %0d): MV field entry mi (%0d, %0d) is %h, model %h", i,
                                 records[i].tag, mi_row, mi_col, seen_entry, expected_entry));
        end
      end
      if (bad == 0) $display("frame %0d (tag %0d): MV field equals the model's", i, records[i].tag);
    end
    $fclose(fd);
  endtask

  // Cycles per SB of a run of frames, from the first frame start to the
  // last record, against the specification's mean of 9,000
  task automatic check_run_throughput(longint unsigned cycles, int frames);
    int  sbs;
    real mean;
    sbs  = sb_cols * sb_rows * frames;
    mean = real'(cycles) / sbs;
    $display("throughput: %0d cycles for %0d frames of %0d SBs, %.0f cycles per SB", cycles,
             frames, sb_cols * sb_rows, mean);
    if (sb_cols * sb_rows >= 60) begin
      if (mean > 9000.0)
        note_error($sformatf("mean of %.0f cycles per SB exceeds the specification's 9,000", mean));
    end else begin
      $display("throughput figures not checked below 60 SBs a frame");
    end
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================
  function automatic logic [31:0] pattern(logic [11:0] addr, bit invert);
    logic [31:0] value;
    value = 32'hA53C_0000 ^ {addr, 4'h0, addr, 4'h9};
    return invert ? ~value : value;
  endfunction

  // Bits that hold a value, and bits whose reading is specified
  function automatic logic [31:0] check_mask(logic [11:0] addr);
    if (addr == REG_IRQ_ENABLE) return 32'hF;
    if (addr == 12'h044 || addr == 12'h050 || addr == 12'h05C || addr == 12'h068) return 32'hFF;
    return '1;
  endfunction

  function automatic logic [31:0] rw_mask(logic [11:0] addr);
    int word;
    if (addr == REG_IRQ_ENABLE) return 32'hF;
    if (addr >= 12'h040 && addr <= 12'h06C) begin
      if (addr == 12'h044 || addr == 12'h050 || addr == 12'h05C || addr == 12'h068) return 32'hFF;
      return '1;
    end
    word = int'(addr - REG_DESC0) / 4;
    if (!TLAYER_EN && word >= 17 && word <= 28) return '0;
    if (!ROI_EN && word >= 29 && word <= 43) return '0;
    return '1;
  endfunction

  task automatic test_regs();
    logic [11:0] rw_regs[$];
    logic [11:0] unmapped[$];
    logic [31:0] value, status;
    longint unsigned push_edge, irq_edge, target;
    int latency;
    record_t record;

    apply_reset();
    wait_cycles(2);

    // Identity and reset values
    reg_expect(REG_ID, ID_VALUE, "ID");
    reg_expect(REG_VERSION, VERSION_VALUE, "VERSION");
    reg_expect(REG_CMD, 0, "CMD");
    reg_expect(REG_STATUS, 0, "STATUS after reset");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
    for (int w = 0; w < 5; w++) reg_expect(REG_STAT_WORD0 + 12'(4 * w), 0, "STAT_WORD, empty");

    // Read-write registers
    rw_regs.push_back(REG_IRQ_ENABLE);
    for (int g = 0; g < GLOBAL_WORDS; g++) rw_regs.push_back(REG_GLOBAL0 + 12'(4 * g));
    for (int w = 0; w < DESC_WORDS; w++) rw_regs.push_back(REG_DESC0 + 12'(4 * w));
    foreach (rw_regs[i]) reg_expect(rw_regs[i], 0, "reset value");
    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      foreach (rw_regs[i]) begin
        if (rw_regs[i] != REG_IRQ_ENABLE) reg_write(rw_regs[i], pattern(rw_regs[i], pass_index));
      end
      foreach (rw_regs[i]) begin
        if (rw_regs[i] != REG_IRQ_ENABLE)
          reg_expect(rw_regs[i], pattern(rw_regs[i], pass_index) & rw_mask(rw_regs[i]),
                     "read-write pattern", check_mask(rw_regs[i]));
      end
    end
    for (int v = 0; v < 16; v++) begin
      reg_write(REG_IRQ_ENABLE, 32'(v));
      reg_expect(REG_IRQ_ENABLE, 32'(v), "IRQ_ENABLE");
    end
    reg_write(REG_IRQ_ENABLE, 0);

    // Byte strobes
    reg_write(REG_DESC0 + 12'd52, 32'hFFFF_FFFF);
    reg_write(REG_DESC0 + 12'd52, 32'h1122_3344, 4'b0101);
    reg_expect(REG_DESC0 + 12'd52, 32'hFF22_FF44, "WSTRB 0101");
    reg_write(REG_GLOBAL0 + 12'd8, 32'h0000_0000);
    reg_write(REG_GLOBAL0 + 12'd8, 32'hAABB_CCDD, 4'b1000);
    reg_expect(REG_GLOBAL0 + 12'd8, 32'hAA00_0000, "WSTRB 1000");

    // Read-only registers ignore writes
    reg_write(REG_ID, 32'hFFFF_FFFF);
    reg_write(REG_VERSION, 32'h0);
    reg_write(REG_STATUS, 32'hFFFF_FFFF);
    for (int w = 0; w < 5; w++) reg_write(REG_STAT_WORD0 + 12'(4 * w), 32'hFFFF_FFFF);
    reg_expect(REG_ID, ID_VALUE, "ID after write");
    reg_expect(REG_VERSION, VERSION_VALUE, "VERSION after write");
    reg_expect(REG_STATUS, 0, "STATUS after write");
    for (int w = 0; w < 5; w++) reg_expect(REG_STAT_WORD0 + 12'(4 * w), 0, "STAT_WORD after write");

    // Unmapped addresses
    unmapped = '{12'h018, 12'h01C, 12'h034, 12'h038, 12'h03C, 12'h070, 12'h080, 12'h0FC, 12'h1C0,
                 12'h1FC, 12'h200, 12'h800, 12'hFFC};
    foreach (unmapped[i]) reg_write(unmapped[i], 32'hFFFF_FFFF);
    foreach (unmapped[i]) reg_expect(unmapped[i], 0, "unmapped");
    reg_expect(REG_GLOBAL0 + 12'd44, pattern(REG_GLOBAL0 + 12'd44, 1), "STG_SIZE after unmapped writes");
    reg_expect(REG_DESC0 + 12'd188, pattern(REG_DESC0 + 12'd188, 1), "DESC47 after unmapped writes");
    reg_expect(REG_STATUS, 0, "STATUS after unmapped writes");

    // Read and write of one address in one cycle
    reg_write(REG_IRQ_ENABLE, 32'h5);
    reg_write_read(REG_IRQ_ENABLE, 32'hA, REG_IRQ_ENABLE, value);
    if (lite_aw_cycle != lite_ar_cycle)
      note_error($sformatf("write and read raised together were taken at %0d and %0d",
                           lite_aw_cycle, lite_ar_cycle));
    if (value !== 32'h5) note_error($sformatf("read with a write of IRQ_ENABLE gave %h, expected 5", value));
    reg_expect(REG_IRQ_ENABLE, 32'hA, "IRQ_ENABLE after collision");
    reg_write_read(REG_DESC0 + 12'd4, 32'h1234_5678, REG_DESC0 + 12'd4, value);
    if (value !== pattern(REG_DESC0 + 12'd4, 1))
      note_error($sformatf("read with a write of DESC1 gave %h", value));
    reg_write(REG_IRQ_ENABLE, 0);

    // Interrupt causes from a descriptor that fails its checks
    load_description(CONFIG_ERROR_FRAME);
    program_globals();
    program_descriptor();
    push();
    wait_records(1, 5000);
    wait_cycles(4);
    reg_expect(REG_IRQ_STATUS, IRQ_FRAME_DONE | IRQ_FRAME_ERR, "IRQ_STATUS after CONFIG_ERROR");
    if (irq_o !== 1'b0) note_error("irq_o high with IRQ_ENABLE 0");

    // Enable gating
    for (int v = 0; v < 16; v++) begin
      reg_write(REG_IRQ_ENABLE, 32'(v));
      wait_cycles(2);
      if (irq_o !== |(32'(v) & 32'h3)) note_error($sformatf("irq_o %b with IRQ_ENABLE %h", irq_o, v));
      reg_read(REG_IRQ_STATUS, value);
    end

    // Write one to clear
    reg_write(REG_IRQ_ENABLE, 32'hF);
    reg_write(REG_IRQ_STATUS, 32'h0);
    reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after writing 0");
    reg_write(REG_IRQ_STATUS, IRQ_FRAME_DONE);
    reg_expect(REG_IRQ_STATUS, IRQ_FRAME_ERR, "IRQ_STATUS after clearing FRAME_DONE");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing all");
    wait_cycles(2);
    if (irq_o !== 1'b0) note_error("irq_o high after all causes cleared");
    pop_record(record);
    expect_record(record, 0, OUTCOME_CONFIG_ERROR, "config error record");

    // Set-wins rule. The record's push edge is found from irq_o, which follows the bit by a
    // cycle, and then a clear is aimed one edge before, at and one edge after it.
    reg_write(REG_IRQ_ENABLE, IRQ_FRAME_DONE);
    push();
    push_edge = lite_aw_cycle;
    while (irq_o !== 1'b1) begin
      @(posedge clk);
      if (cycle - push_edge > 5000) fail("no FRAME_DONE interrupt");
    end
    irq_edge = cycle;
    latency = int'(irq_edge - push_edge) - 2;
    $display("record pushed %0d edges after the PUSH handshake", latency);
    reg_write(REG_IRQ_STATUS, '1);
    pop_record(record);
    for (int offset = -1; offset <= 1; offset++) begin
      logic expect_set;
      expect_set = (offset <= 0);
      reg_write(REG_IRQ_STATUS, '1);
      push();
      push_edge = lite_aw_cycle;
      target = push_edge + longint'(latency + offset);
      if (cycle >= target) fail("PUSH took too long to aim a clear at the record");
      while (cycle + 1 < target) @(posedge clk);
      reg_write(REG_IRQ_STATUS, IRQ_FRAME_DONE);
      if (lite_aw_cycle != target)
        fail($sformatf("clear aimed at edge %0d was taken at %0d", target, lite_aw_cycle));
      while (cycle < push_edge + latency + 2) @(posedge clk);
      wait_cycles(3);
      reg_read(REG_IRQ_STATUS, value);
      if (value[0] !== expect_set)
        note_error($sformatf("clear %0d edges from the set left FRAME_DONE %b, expected %b", offset,
                             value[0], expect_set));
      wait_records(1, 2000);
      pop_record(record);
    end

    reg_write(REG_IRQ_STATUS, '1);
    reg_write(REG_IRQ_ENABLE, 0);
    read_status(status);
    if (status[12:8] != 0) note_error($sformatf("STATUS %h, records left", status));
    if (axi_ar != 0 || axi_aw != 0) note_error("AXI transactions during the register test");
  endtask

  // ===========================================================================
  // Command queue
  // ===========================================================================
  task automatic test_queue();
    int          queue_model [$];
    int          record_model[$];
    logic [31:0] status, causes;
    record_t     record;
    int          tag;

    start_block();
    load_description(CONFIG_ERROR_FRAME);
    program_globals();
    program_descriptor();

    // Sixteen records stop further starts
    for (int i = 0; i < 16; i++) begin
      reg_write(REG_DESC0, 32'(i));
      push();
      record_model.push_back(i);
    end
    wait_records(16, 20000);
    wait_cycles(50);
    read_status(status);
    if (status[3:0] != 0 || status[12:8] != 16)
      note_error($sformatf("STATUS %h after 16 records, expected queue 0, 16 records", status));

    // Eight descriptors fill the queue
    for (int i = 16; i < 24; i++) begin
      reg_write(REG_DESC0, 32'(i));
      push();
      queue_model.push_back(i);
    end
    wait_cycles(100);
    read_status(status);
    if (status[3:0] != 8 || !status[4] || status[12:8] != 16)
      note_error($sformatf("STATUS %h, expected a full queue of 8 and 16 records", status));
    reg_read(REG_IRQ_STATUS, causes);
    if (causes & IRQ_QUEUE_OVF) note_error("QUEUE_OVF set before the queue overflowed");
    reg_write(REG_IRQ_STATUS, '1);

    // A ninth is refused
    reg_write(REG_DESC0, 32'd99);
    push();
    wait_cycles(20);
    reg_read(REG_IRQ_STATUS, causes);
    if (!(causes & IRQ_QUEUE_OVF)) note_error("push on a full queue did not set QUEUE_OVF");
    read_status(status);
    if (status[3:0] != 8) note_error($sformatf("STATUS %h after a refused push", status));
    reg_write(REG_IRQ_STATUS, '1);

    // A pop lets one frame start while a push arrives
    for (int delay = -1; delay <= 8; delay++) begin
      bit accepted;
      tag = 100 + delay + 1;
      reg_write(REG_DESC0, 32'(tag));
      read_record(record);
      expect_record(record, record_model[0], OUTCOME_CONFIG_ERROR, "head record");
      void'(record_model.pop_front());
      if (delay < 0) begin
        reg_write(REG_CMD, CMD_STAT_POP | CMD_PUSH);
      end else begin
        reg_write(REG_CMD, CMD_STAT_POP);
        wait_cycles(delay);
        reg_write(REG_CMD, CMD_PUSH);
      end
      record_model.push_back(queue_model.pop_front());
      wait_cycles(300);
      reg_read(REG_IRQ_STATUS, causes);
      accepted = !(causes & IRQ_QUEUE_OVF);
      if (accepted) queue_model.push_back(tag);
      read_status(status);
      $display("pop then push after %0d cycles: push %s, STATUS %h", delay,
               accepted ? "taken" : "refused", status);
      if (status[3:0] != queue_model.size() || status[12:8] != 16)
        note_error($sformatf("STATUS %h, expected queue %0d and 16 records", status,
                             queue_model.size()));
      reg_write(REG_IRQ_STATUS, '1);
      if (!accepted) begin
        reg_write(REG_DESC0, 32'(tag + 50));
        push();
        queue_model.push_back(tag + 50);
        wait_cycles(20);
        reg_read(REG_IRQ_STATUS, causes);
        if (causes & IRQ_QUEUE_OVF) note_error("push on a queue of 7 refused");
      end
    end

    // Flush keeps the records
    reg_write(REG_CMD, CMD_FLUSH);
    wait_cycles(5);
    queue_model.delete();
    read_status(status);
    if (status[3:0] != 0 || status[4] || status[12:8] != 16)
      note_error($sformatf("STATUS %h after FLUSH, expected an empty queue and 16 records", status));

    // Flush and push in one write
    for (int i = 200; i < 203; i++) begin
      reg_write(REG_DESC0, 32'(i));
      if (i < 202) push();
      else reg_write(REG_CMD, CMD_FLUSH | CMD_PUSH);
    end
    queue_model.push_back(202);
    wait_cycles(30);
    read_status(status);
    if (status[3:0] != 1) note_error($sformatf("STATUS %h after FLUSH with PUSH, expected queue 1", status));

    // Drain, checking every tag once and in order
    while (record_model.size() != 0) begin
      wait_records(1, 5000);
      read_record(record);
      expect_record(record, record_model[0], OUTCOME_CONFIG_ERROR, "drained record");
      if (record.word[1] != 0 || record.word[2] != 0 || record.word[3] != 0 ||
          record.word[4] != 0 || record.word[0][31:19] != 0)
        note_error($sformatf("CONFIG_ERROR record with fields set: %h %h %h %h %h", record.word[0],
                             record.word[1], record.word[2], record.word[3], record.word[4]));
      void'(record_model.pop_front());
      reg_write(REG_CMD, CMD_STAT_POP);
      if (queue_model.size() != 0) record_model.push_back(queue_model.pop_front());
    end
    wait_cycles(100);
    read_status(status);
    if (status != 0) note_error($sformatf("STATUS %h after draining, expected 0", status));
    reg_write(REG_CMD, CMD_STAT_POP);
    wait_cycles(5);
    reg_expect(REG_STATUS, 0, "STATUS after a pop of an empty FIFO");
    for (int w = 0; w < 5; w++) reg_expect(REG_STAT_WORD0 + 12'(4 * w), 0, "STAT_WORD, empty");
    if (axi_ar != 0 || axi_aw != 0)
      note_error($sformatf("%0d reads and %0d writes on AXI for CONFIG_ERROR frames", axi_ar, axi_aw));
  endtask

  // ===========================================================================
  // Descriptor checks
  // ===========================================================================
  task automatic test_config_err();
    string   cases[$];
    string   names[$];
    logic [31:0] causes;
    record_t record;

    names.push_back("odd width");
    cases.push_back("width=63\nheight=64\n");
    names.push_back("misaligned SRC_Y");
    cases.push_back($sformatf("width=64\nheight=64\nsrc_y_lo=0x%h\n", SRC_BASE + 8));
    names.push_back("tile_cols_log2 1 at 64 wide");
    cases.push_back("width=64\nheight=64\ntile_cols_log2=1\n");
    names.push_back("tile_cols_log2 4");
    cases.push_back("width=1024\nheight=64\ntile_cols_log2=4\n");
    names.push_back("base_qindex 0");
    cases.push_back("width=64\nheight=64\nbase_qindex=0\n");

    start_block();
    foreach (cases[i]) begin
      load_description({"base_qindex=100\nfixed_part=3\nkf_req=1\n", cases[i],
                        $sformatf("tag=%0d\n", 10 + i)});
      program_globals();
      program_descriptor();
      push();
      wait_irq(causes, 10000);
      if (causes != (IRQ_FRAME_DONE | IRQ_FRAME_ERR))
        note_error($sformatf("%s: interrupt causes %h, expected 3", names[i], causes));
      pop_record(record);
      expect_record(record, 10 + i, OUTCOME_CONFIG_ERROR, names[i]);
      if (record.word[1] != 0 || record.word[2] != 0 || record.word[3] != 0 ||
          record.word[4] != 0 || record.word[0][31:19] != 0)
        note_error($sformatf("%s: record fields set: %h %h %h %h %h", names[i], record.word[0],
                             record.word[1], record.word[2], record.word[3], record.word[4]));
    end
    wait_cycles(2000);
    if (axi_ar != 0 || axi_aw != 0)
      note_error($sformatf("%0d reads and %0d writes on AXI for CONFIG_ERROR frames", axi_ar, axi_aw));

    // The same description without a fault must pass the checks
    load_description("base_qindex=100\nfixed_part=3\nkf_req=1\nwidth=64\nheight=64\ntag=20\n");
    program_globals();
    program_descriptor();
    push();
    wait_irq(causes, 1_000_000);
    pop_record(record);
    expect_record(record, 20, OUTCOME_DONE, "control frame");
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  task automatic test_reset();
    string       cfg_path, prefix, source;
    logic [31:0] value, id_value, causes;
    longint unsigned release_cycle;
    record_t     record;

    cfg_path = {outdir, "/frame.cfg"};
    begin
      int fd;
      fd = $fopen(cfg_path, "w");
      $fwrite(fd, "tag=5\nwidth=128\nheight=128\nbase_qindex=100\nfixed_part=3\nkf_req=1\n");
      $fclose(fd);
    end
    load_description(read_text(cfg_path));
    prefix = {outdir, "/model"};
    prepare_frame(cfg_path, "testsrc2", prefix, source);

    start_block();
    program_globals();
    program_descriptor();
    load_nv12(source);
    push();

    // Wait for reads in flight, then reset during a register read
    while (!(axi_ar >= 6 && axi_outstanding() != 0)) begin
      @(posedge clk);
      if (cycle - push_cycle > 200000) fail("no AXI traffic before the reset");
    end
    $display("reset with %0d AXI transactions outstanding", axi_outstanding());
    fork
      begin
        forever reg_read(REG_STATUS, value);
      end
    join_none
    wait_cycles(3);
    apply_reset(10);
    disable fork;

    // First cycle after release: a read and a write together
    release_cycle = cycle;
    reg_write_read(REG_IRQ_ENABLE, 32'hF, REG_ID, id_value);
    if (lite_cut_by_reset) fail("access after reset was cut");
    if (id_value !== ID_VALUE) note_error($sformatf("ID read right after reset gave %h", id_value));
    if (lite_b_cycle - release_cycle > 6)
      note_error($sformatf("first access after reset took %0d cycles", lite_b_cycle - release_cycle));
    irq_enable_shadow = 32'hF;
    reg_expect(REG_IRQ_ENABLE, 32'hF, "IRQ_ENABLE written right after reset");
    reg_expect(REG_STATUS, 0, "STATUS after reset");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    for (int w = 0; w < 5; w++) reg_expect(REG_STAT_WORD0 + 12'(4 * w), 0, "STAT_WORD after reset");
    for (int g = 0; g < GLOBAL_WORDS; g++) reg_expect(REG_GLOBAL0 + 12'(4 * g), 0, "global after reset");
    for (int w = 0; w < DESC_WORDS; w++) reg_expect(REG_DESC0 + 12'(4 * w), 0, "descriptor after reset");
    wait_cycles(500);
    if (axi_ar != 0 || axi_aw != 0) note_error("AXI transactions after reset with an empty queue");

    // The next frame encodes as the model does
    sb_fetch_cycle.delete();
    program_globals();
    program_descriptor();
    push();
    wait_irq(causes);
    pop_record(record);
    expect_record(record, 5, OUTCOME_DONE, "frame after reset");
    if (record.outcome == OUTCOME_DONE) check_frame(record, prefix, source, "after_reset");
    if (reset_port_errors) note_error("ports were active in reset");
  endtask

  // ===========================================================================
  // Write bursts seen by the memory model
  // ===========================================================================
  // A coded frame writes at least its stream, so a run without an AW handshake would leave the
  // memory model's W gap check unarmed and must not pass
  task automatic check_write_bursts(bit coded);
    string       one_beat;
    logic [15:0] one_beat_ids;
    $display("memory model: %0d write bursts, %0d W beats, %0d cycles with beats owed", u_mem.aw_count,
             u_mem.w_beats, u_mem.w_owed_cycles);
    if (coded && u_mem.aw_count == 0) note_error("the memory model saw no write burst");

    // One-beat bursts by AWID, required on the IDs of +one_beat_writes
    one_beat = "";
    foreach (u_mem.aw_one_beat[id])
      if (u_mem.aw_one_beat[id] != 0)
        one_beat = {one_beat, (one_beat == "") ? "" : ",",
                    $sformatf(" %0d on AWID %0d", u_mem.aw_one_beat[id], id)};
    $display("memory model: one-beat write bursts:%s", (one_beat == "") ? " none" : one_beat);
    if ($value$plusargs("one_beat_writes=%h", one_beat_ids)) begin
      foreach (u_mem.aw_one_beat[id])
        if (one_beat_ids[id] && u_mem.aw_one_beat[id] == 0)
          note_error($sformatf("no one-beat write burst on AWID %0d", id));
    end
  endtask

  // ===========================================================================
  // Keyframe encode against the model and the decoder
  // ===========================================================================
  task automatic test_encode();
    string       cfg_path, clip, prefix, source;
    logic [31:0] causes;
    record_t     record;
    longint unsigned cycles;

    if (!$value$plusargs("cfg=%s", cfg_path)) fail("no +cfg given");
    if (!$value$plusargs("clip=%s", clip)) clip = "testsrc2";
    load_description(read_text(cfg_path));
    if (frame_width == 0) fail($sformatf("no frame size in %s", cfg_path));
    prefix = {outdir, "/model"};
    prepare_frame(cfg_path, clip, prefix, source);

    start_block();
    program_globals();
    program_descriptor();
    load_nv12(source);
    sb_fetch_cycle.delete();
    push();
    wait_irq(causes);
    cycles = irq_cycle - push_cycle;
    if (causes != IRQ_FRAME_DONE) note_error($sformatf("interrupt causes %h, expected 1", causes));
    pop_record(record);
    expect_record(record, int'(desc[0][15:0]), OUTCOME_DONE, "frame");
    if (record.outcome != OUTCOME_DONE) fail("frame did not end DONE");
    if (record.keyframe != 1 || record.frame_type != 0)
      note_error($sformatf("keyframe %0d frame_type %0d, expected a keyframe", record.keyframe,
                           record.frame_type));
    check_frame(record, prefix, source, "rtl");
    check_throughput(cycles);
    check_write_bursts(1'b1);
    if (u_mem.protocol_errors != 0)
      note_error($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));
  endtask

  // ===========================================================================
  // Abort with a changed frame queued behind
  // ===========================================================================
  // Last cycle with AXI work before the record, frozen once irq_o rises
  bit              idle_watch = 1'b0;
  longint unsigned last_busy_cycle = 0;

  always @(posedge clk) begin
    if (idle_watch && irq_o !== 1'b1) begin
      if (axi_outstanding() != 0 || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)
        last_busy_cycle <= cycle;
    end
  end

  // Two frames, the second with its own qindex and a keyframe request
  task automatic setup_two_frames(output string prefix_b, output string source);
    string cfg_a, cfg_b, prefix_a, text_a, text_b;
    int fd;
    text_a = "tag=1\nwidth=128\nheight=128\nbase_qindex=100\nfixed_part=3\n";
    text_b = "tag=2\nwidth=128\nheight=128\nbase_qindex=60\nfixed_part=3\nkf_req=1\n";
    cfg_b = {outdir, "/frame_b.cfg"};
    fd = $fopen(cfg_b, "w");
    $fwrite(fd, "%s", text_b);
    $fclose(fd);
    load_description(text_b);
    prefix_b = {outdir, "/model_b"};
    prepare_frame(cfg_b, "mandelbrot", prefix_b, source);

    start_block();
    load_description(text_a);
    program_globals();
    program_descriptor();
    load_nv12(source);
    push();
    load_description(text_b);
    program_descriptor();
    push();
  endtask

  task automatic test_abort();
    string       phase, prefix_b, source;
    logic [31:0] status, causes;
    longint unsigned abort_cycle, start, delay;
    record_t     record;

    if (!$value$plusargs("phase=%s", phase)) phase = "mid";
    if (!$value$plusargs("abort_delay=%d", delay)) delay = 3000;
    setup_two_frames(prefix_b, source);

    // Reach the phase
    start = cycle;
    case (phase)
      "start": begin
        do begin
          read_status(status);
          if (cycle - start > 100000) fail("frame never entered its encode phase");
        end while (!status[6]);
      end
      "mid": begin
        while (axi_ar == 0) begin
          @(posedge clk);
          if (cycle - start > 100000) fail("no AXI read after the push");
        end
        wait_cycles(int'(delay));
        read_status(status);
        if (!status[6]) note_error($sformatf("STATUS %h, frame no longer in its encode phase", status));
      end
      "busy": begin
        while (axi_outstanding() < 4) begin
          @(posedge clk);
          if (cycle - start > 100000) fail("never four AXI transactions outstanding");
        end
      end
      "write": begin
        do begin
          read_status(status);
          if (cycle - start > 5_000_000) fail("frame never entered its write phase");
        end while (!status[7]);
      end
      default: fail($sformatf("unknown abort phase %s", phase));
    endcase
    $display("abort in phase %s, %0d AXI transactions outstanding", phase, axi_outstanding());

    // Abort and measure on the AXI ports
    reg_write(REG_CMD, CMD_ABORT);
    abort_cycle = lite_b_cycle;
    last_busy_cycle = abort_cycle;
    idle_watch = 1'b1;
    wait_irq(causes, 20000);
    idle_watch = 1'b0;
    $display("abort response at %0d, last AXI activity at %0d, record pushed at %0d", abort_cycle,
             last_busy_cycle, irq_cycle - 2);
    if (last_busy_cycle + 1 - abort_cycle > 3000)
      note_error($sformatf("AXI busy %0d cycles after the abort response",
                           last_busy_cycle + 1 - abort_cycle));
    if (last_busy_cycle >= irq_cycle - 2)
      note_error($sformatf("AXI busy at %0d, when the ABORTED record was pushed at %0d",
                           last_busy_cycle, irq_cycle - 2));
    if (irq_cycle - 2 - abort_cycle > 3000)
      note_error($sformatf("ABORTED record %0d cycles after the abort response",
                           irq_cycle - 2 - abort_cycle));
    pop_record(record);
    expect_record(record, 1, OUTCOME_ABORTED, "aborted frame");
    if (record.bytes != 0) note_error("ABORTED record with a byte count");

    // Slow memory serves the abort bound, and the next frame runs on it only when asked
    if (!$test$plusargs("keep_latency")) u_mem.set_latency(4, 12, 2, 8);

    // The queued frame runs with its own settings
    wait_records(1, 5_000_000);
    wait_cycles(2);
    reg_read(REG_IRQ_STATUS, causes);
    reg_write(REG_IRQ_STATUS, causes);
    pop_record(record);
    expect_record(record, 2, OUTCOME_DONE, "frame after the abort");
    if (record.qindex != 60 || record.keyframe != 1)
      note_error($sformatf("frame after the abort has qindex %0d keyframe %0d, expected 60 and 1",
                           record.qindex, record.keyframe));
    if (record.outcome == OUTCOME_DONE) check_frame(record, prefix_b, source, "after_abort");
  endtask

  // ===========================================================================
  // SLVERR on a source read or a bitstream write
  // ===========================================================================
  task automatic test_bus_err();
    string       where, prefix_b, source;
    logic [31:0] status, causes;
    int unsigned ar_before, aw_before;
    bit          halted_seen;
    logic [31:0] status_before;
    record_t     record;

    if (!$value$plusargs("where=%s", where)) where = "src";
    setup_two_frames(prefix_b, source);
    case (where)
      "src":   u_mem.add_error(src_y_addr, src_y_addr + 64'h3FFF, 2'b10, 1'b0);
      "out":   u_mem.add_error(OUT_BASE, OUT_BASE + OUT_SIZE - 1, 2'b10, 1'b1);
      default: fail($sformatf("unknown error place %s", where));
    endcase

    wait_irq(causes, 5_000_000);
    if ((causes & (IRQ_FRAME_DONE | IRQ_FRAME_ERR)) != (IRQ_FRAME_DONE | IRQ_FRAME_ERR))
      note_error($sformatf("interrupt causes %h after a bus error", causes));
    halted_seen = causes[3];
    wait_cycles(10);
    reg_read(REG_IRQ_STATUS, causes);
    halted_seen |= causes[3];
    if (!halted_seen) note_error("IRQ_STATUS.HALTED not set after a bus error");
    reg_write(REG_IRQ_STATUS, '1);
    pop_record(record);
    expect_record(record, 1, OUTCOME_BUS_ERROR, "frame with the error");
    if (record.bytes != 0) note_error("BUS_ERROR record with a byte count");

    // Halted: nothing starts
    while (axi_outstanding() != 0) @(posedge clk);
    ar_before = axi_ar;
    aw_before = axi_aw;
    read_status(status_before);
    if (!status_before[5]) note_error($sformatf("STATUS %h, not halted after BUS_ERROR", status_before));
    wait_cycles(5000);
    read_status(status);
    if (!status[5] || status[3:0] != status_before[3:0] || status[12:8] != 0)
      note_error($sformatf("STATUS %h while halted (before %h), expected HALTED, the same queue and no record",
                           status, status_before));
    if (axi_ar != ar_before || axi_aw != aw_before)
      note_error($sformatf("%0d reads and %0d writes while halted", axi_ar - ar_before,
                           axi_aw - aw_before));

    // Clear and run the queued frame
    u_mem.clear_errors();
    reg_write(REG_CMD, CMD_ERR_CLEAR);
    wait_cycles(5);
    read_status(status);
    if (status[5]) note_error($sformatf("STATUS %h, still halted after ERR_CLEAR", status));
    wait_irq(causes, 5_000_000);
    pop_record(record);
    expect_record(record, 2, OUTCOME_DONE, "frame after ERR_CLEAR");
    if (record.qindex != 60 || record.keyframe != 1)
      note_error($sformatf("frame after ERR_CLEAR has qindex %0d keyframe %0d, expected 60 and 1",
                           record.qindex, record.keyframe));
    if (record.outcome == OUTCOME_DONE) check_frame(record, prefix_b, source, "after_error");
  endtask

  // ===========================================================================
  // Frame sequences against the model and the decoder
  // ===========================================================================
  // Testbench events of one descriptor. abort is the phase in which the frame
  // is aborted (1 start, 2 encode, 3 write, 4 encode with four or more AXI
  // transactions outstanding), kf_reg writes CMD.KF_REQ after the previous
  // frame has resolved, and hold pushes the descriptor only when every earlier
  // frame has its record.
  typedef struct {
    int abort_phase;
    bit kf_reg;
    bit hold;
  } frame_events_t;

  typedef struct {
    int    tag;
    string outcome;
    int    bytes;
    int    qindex;
    int    lf_level;
    int    keyframe;
    int    frame_type;
    int    layer;
    int    show;
    int    refresh;
  } model_record_t;

  localparam string OUTCOME_NAMES[6] = '{"DONE", "DROPPED", "ABORTED", "CONFIG_ERROR", "BUS_ERROR",
                                         "OVERFLOW"};

  function automatic string outcome_name(int outcome);
    return (outcome >= 0 && outcome < 6) ? OUTCOME_NAMES[outcome] : $sformatf("outcome %0d", outcome);
  endfunction

  task automatic read_model_records(string prefix, ref model_record_t expected[$]);
    string text, line;
    int    start;
    expected.delete();
    text = read_text({prefix, ".status.txt"});
    start = 0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "\n") begin
        model_record_t entry;
        line = text.substr(start, i - 1);
        start = i + 1;
        if ($sscanf(line, "tag=%d outcome=%s bytes=%d qindex=%d lf_level=%d keyframe=%d frame_type=%d layer=%d show=%d refresh=%d",
                    entry.tag, entry.outcome, entry.bytes, entry.qindex, entry.lf_level, entry.keyframe,
                    entry.frame_type, entry.layer, entry.show, entry.refresh) != 10)
          fail($sformatf("cannot read model status line '%s'", line));
        expected.push_back(entry);
      end
    end
  endtask

  task automatic part_events(string part, output frame_events_t events);
    string           keys  [$];
    longint unsigned values[$];
    events = '{abort_phase: 0, kf_reg: 1'b0, hold: 1'b0};
    split_description(part, keys, values);
    foreach (keys[k]) begin
      case (keys[k])
        "abort":  events.abort_phase = int'(values[k]);
        "kf_reg": events.kf_reg = values[k] != 0;
        "hold":   events.hold = values[k] != 0;
        default:  ;
      endcase
    end
    if (events.abort_phase > 5) fail($sformatf("abort phase %0d", events.abort_phase));
  endtask

  bit abort_in_walk;

  // Aborts the oldest frame in flight and checks the idle bound at the ports.
  // Returns 0 when a record arrived first, so the abort was not written.
  task automatic abort_oldest(string what, output bit written);
    logic [31:0] status, causes;
    longint unsigned abort_cycle;
    written = 1'b0;
    reg_write(REG_IRQ_STATUS, '1);
    wait_cycles(2);
    read_status(status);
    if (status[12:8] != 0) return;
    $display("%s: abort with %0d AXI transactions outstanding, STATUS %h", what, axi_outstanding(),
             status);
    reg_write(REG_CMD, CMD_ABORT);
    written = 1'b1;
    abort_cycle = lite_b_cycle;
    abort_in_walk = tb_top_stage_pkg::walk_active;
    if (tb_top_stage_pkg::walk_monitor)
      $display("%s: stage M walk %s at the abort response, %0d cycles into the SB", what,
               abort_in_walk ? "running" : "idle", tb_top_stage_pkg::walk_elapsed);
    last_busy_cycle = abort_cycle;
    idle_watch = 1'b1;
    wait_irq(causes, 20000);
    idle_watch = 1'b0;
    $display("%s: abort response at %0d, last AXI activity at %0d, record pushed at %0d", what,
             abort_cycle, last_busy_cycle, irq_cycle - 2);
    if (last_busy_cycle + 1 - abort_cycle > 3000)
      note_error($sformatf("%s: AXI busy %0d cycles after the abort response", what,
                           last_busy_cycle + 1 - abort_cycle));
    if (last_busy_cycle >= irq_cycle - 2)
      note_error($sformatf("%s: AXI busy at %0d, when the ABORTED record was pushed at %0d", what,
                           last_busy_cycle, irq_cycle - 2));
    if (irq_cycle - 2 - abort_cycle > 3000)
      note_error($sformatf("%s: ABORTED record %0d cycles after the abort response", what,
                           irq_cycle - 2 - abort_cycle));
  endtask

  // One-byte frame header that shows the lowest slot of a refresh mask
  task automatic append_show_existing(string path, int refresh, int index);
    int fd;
    int slot;
    slot = 0;
    while (slot < 7 && !refresh[slot]) slot++;
    fd = $fopen(path, "ab");
    if (fd == 0) fail($sformatf("cannot write %s", path));
    put_le(fd, 1, 4);
    put_le(fd, index, 8);
    $fwrite(fd, "%c", 8'h88 | 8'(slot));
    $fclose(fd);
  endtask

  // Compares one record with the model's line for the frame
  task automatic check_sequence_record(int index, record_t record, model_record_t expected,
                                       int abort_phase);
    string what;
    what = $sformatf("frame %0d (tag %0d)", index, expected.tag);
    if (record.tag != expected.tag || outcome_name(record.outcome) != expected.outcome) begin
      note_error($sformatf("%s: record tag %0d %s, model tag %0d %s", what, record.tag,
                           outcome_name(record.outcome), expected.tag, expected.outcome));
      return;
    end
    case (expected.outcome)
      "DONE", "DROPPED": begin
        if (record.bytes != expected.bytes || record.qindex != expected.qindex ||
            record.lf_level != expected.lf_level || record.keyframe != expected.keyframe ||
            record.frame_type != expected.frame_type || int'(record.word[0][21:20]) != expected.layer)
          note_error($sformatf(
                     "%s: bytes %0d qindex %0d lf %0d key %0d type %0d layer %0d, model %0d %0d %0d %0d %0d %0d",
                     what, record.bytes, record.qindex, record.lf_level, record.keyframe,
                     record.frame_type, record.word[0][21:20], expected.bytes, expected.qindex,
                     expected.lf_level, expected.keyframe, expected.frame_type, expected.layer));
      end
      "ABORTED": begin
        if (record.bytes != 0) note_error($sformatf("%s: ABORTED record with %0d bytes", what, record.bytes));
        // A frame aborted in its write phase was resolved and granted in full
        if (abort_phase == 3 &&
            (record.qindex != expected.qindex || record.lf_level != expected.lf_level ||
             record.keyframe != expected.keyframe || record.frame_type != expected.frame_type ||
             int'(record.word[0][21:20]) != expected.layer))
          note_error($sformatf(
                     "%s: aborted in its write phase with qindex %0d lf %0d key %0d type %0d layer %0d, model %0d %0d %0d %0d %0d",
                     what, record.qindex, record.lf_level, record.keyframe, record.frame_type,
                     record.word[0][21:20], expected.qindex, expected.lf_level, expected.keyframe,
                     expected.frame_type, expected.layer));
      end
      "CONFIG_ERROR": begin
        if (record.word[1] != 0 || record.word[2] != 0 || record.word[3] != 0 ||
            record.word[4] != 0 || record.word[0][31:19] != 0)
          note_error($sformatf("%s: CONFIG_ERROR record fields set: %h %h %h %h %h", what,
                               record.word[0], record.word[1], record.word[2], record.word[3],
                               record.word[4]));
      end
      default: note_error($sformatf("%s: model outcome %s not checked", what, expected.outcome));
    endcase
  endtask

  // Decodes, for every layer L below the top layer of the coded frames, the
  // stream of the frames of layers 0 to L and compares it with their recon
  task automatic check_layer_streams(record_t records[$], model_record_t expected[$],
                                     longint unsigned out_addrs[$], string source);
    int top_layer;
    top_layer = 0;
    foreach (records[i])
      if (records[i].outcome == OUTCOME_DONE && int'(records[i].word[0][21:20]) > top_layer)
        top_layer = int'(records[i].word[0][21:20]);
    if (top_layer == 0) note_error("layer streams: no frame above layer 0");
    for (int limit = 0; limit < top_layer; limit++) begin
      string sub_ivf, sub_recon, list;
      int    count, index;
      bit    hidden;
      sub_ivf   = $sformatf("%s/rtl.layers%0d.ivf", outdir, limit);
      sub_recon = $sformatf("%s/rtl.layers%0d.nv12", outdir, limit);
      count = 0;
      foreach (records[i])
        if (records[i].outcome == OUTCOME_DONE && int'(records[i].word[0][21:20]) <= limit)
          count += (records[i].frame_type == 2 && expected[i].refresh != 0) ? 2 : 1;
      void'($system({"rm -f ", sub_recon}));
      write_ivf_header(sub_ivf, count);
      index = 0;
      list = "";
      foreach (records[i]) begin
        if (records[i].outcome != OUTCOME_DONE || int'(records[i].word[0][21:20]) > limit) continue;
        hidden = records[i].frame_type == 2;
        append_ivf_frame(sub_ivf, out_addrs[i], records[i].bytes, index++);
        if (hidden && expected[i].refresh != 0) append_show_existing(sub_ivf, expected[i].refresh, index++);
        if (!hidden || expected[i].refresh != 0) begin
          void'($system($sformatf("cat %s/frame%0d.recon.nv12 >> %s", outdir, i, sub_recon)));
          list = {list, (list == "") ? "" : ",", $sformatf("%0d", i)};
        end
      end
      $display("layer streams: layers 0 to %0d keep source frames %s", limit, list);
      $fflush();
      if ($system($sformatf("dv/tests/top/top_decode.sh %s %s %s %0dx%0d %s", sub_ivf, sub_recon,
                            source, frame_width, frame_height, list)) != 0)
        note_error($sformatf("layer streams: decoder check of layers 0 to %0d failed, see above", limit));
    end
  endtask

  task automatic test_frames();
    string           cfg_path, clip, prefix, source, text, acc, shown_list;
    string           parts[$];
    string           descriptions[$];
    frame_events_t   events[$];
    model_record_t   expected[$];
    record_t         records[$];
    longint unsigned out_addrs[$];
    longint unsigned started_cycle[$];
    bit              aborted[$];
    logic [31:0]     status, causes;
    int              frames, pushed, started, done_count, index;
    longint unsigned start, abort_delay, abort_walk_delay;
    string           ivf, check_ivf, stream, recon_all, shown, difference;
    int              random_seed;
    int              check_count, check_index;
    bit              layer_streams;

    if ($value$plusargs("random_seed=%d", random_seed)) begin
      string size;
      if (!$value$plusargs("frames=%d", frames)) frames = 12;
      if (!$value$plusargs("size=%s", size)) size = "64x64";
      cfg_path = {outdir, "/random.cfg"};
      run_script($sformatf("dv/tests/top/top_random_seq.sh %0d %0d %s %s %s%s", random_seed, frames,
                           size, cfg_path, $test$plusargs("random_inter") ? "inter" : "intra",
                           $test$plusargs("random_roi") ? " roi" : ""),
                 "random sequence");
      $display("random sequence of %0d frames from seed %0d in %s", frames, random_seed, cfg_path);
    end else if (!$value$plusargs("cfg=%s", cfg_path)) fail("no +cfg given");
    if (!$value$plusargs("clip=%s", clip)) clip = "testsrc2";
    if (!$value$plusargs("abort_delay=%d", abort_delay)) abort_delay = 3000;
    if (!$value$plusargs("abort_walk_delay=%d", abort_walk_delay)) abort_walk_delay = 500;
    text = read_text(cfg_path);
    if (text == "") fail($sformatf("cannot read %s", cfg_path));
    split_frames(text, parts);
    layer_streams = 1'b0;
    if (parts.size() > 0) begin
      string           keys  [$];
      longint unsigned values[$];
      split_description(parts[0], keys, values);
      foreach (keys[k]) if (keys[k] == "layer_streams") layer_streams = values[k] != 0;
    end
    if (!$value$plusargs("frames=%d", frames)) frames = parts.size();
    if (frames < parts.size()) fail($sformatf("%0d frames for %0d descriptors", frames, parts.size()));

    // Descriptor i is parts 0 to i. The last one repeats, without its events.
    acc = "";
    for (int i = 0; i < frames; i++) begin
      frame_events_t frame_events;
      frame_events = '{abort_phase: 0, kf_reg: 1'b0, hold: 1'b0};
      if (i < parts.size()) begin
        acc = {acc, parts[i]};
        part_events(parts[i], frame_events);
      end
      descriptions.push_back(acc);
      events.push_back(frame_events);
      aborted.push_back(1'b0);
    end
    glob_width = 0;
    glob_height = 0;
    foreach (descriptions[i]) begin
      load_description(descriptions[i], i);
      if (frame_width == 0) fail($sformatf("frame %0d has no size", i));
      if (i > 0 && (frame_width != glob_width || frame_height != glob_height))
        fail("frame sizes differ within a sequence, which the clip renderer does not support");
      glob_width = frame_width;
      glob_height = frame_height;
    end

    // Source frames and the model's stream, recon and records
    prefix = {outdir, "/model"};
    source = $sformatf("%s/%s_%0dx%0d_%0d.nv12", outdir, clip, frame_width, frame_height, frames);
    run_script($sformatf("dv/tests/top/top_clip.sh %s %0dx%0d %s %0d", clip, frame_width,
                         frame_height, source, frames), "clip");
    run_script($sformatf("dv/tests/top/top_model.sh %s %s %s", cfg_path, source, prefix), "model");
    read_model_records(prefix, expected);
    if (expected.size() != frames)
      fail($sformatf("model gave %0d records for %0d frames", expected.size(), frames));

    start_block();
    foreach (descriptions[i]) begin
      load_description(descriptions[i], i);
      out_addrs.push_back({desc[9][7:0], desc[8]});
      load_nv12(source, i);
    end
    load_description(descriptions[0], 0);
    program_globals();

    // Push, abort and collect records in one polling loop
    pushed = 0;
    start = cycle;
    while (records.size() < frames) begin
      int oldest;
      read_status(status);
      started = pushed - int'(status[3:0]);
      while (started_cycle.size() < started) started_cycle.push_back(cycle);

      if (status[12:8] != 0) begin
        record_t record;
        pop_record(record);
        reg_read(REG_IRQ_STATUS, causes);
        reg_write(REG_IRQ_STATUS, causes);
        if (record.outcome == OUTCOME_DONE)
          dump_recon($sformatf("%s/frame%0d.recon.nv12", outdir, records.size()), record.recon_buf, 1'b0);
        $display("record: frame %0d tag %0d %s at %0d", records.size(), record.tag,
                 outcome_name(record.outcome), cycle);
        $fflush();
        records.push_back(record);
        continue;
      end

      oldest = records.size();
      if (oldest < started && events[oldest].abort_phase != 0 && !aborted[oldest]) begin
        bit ready;
        case (events[oldest].abort_phase)
          1: ready = pushed > oldest + 1 || pushed == frames || events[oldest+1].hold;
          2: ready = status[6] && !status[7] && cycle - started_cycle[oldest] >= abort_delay;
          3: ready = status[7];
          4: ready = status[6] && !status[7] && axi_outstanding() >= 4;
          default: begin
            if (!tb_top_stage_pkg::walk_monitor) fail("abort=5 needs the walk monitor (tb_top_stage.f)");
            ready = status[6] && !status[7] && cycle - started_cycle[oldest] >= abort_delay &&
                tb_top_stage_pkg::walk_active && tb_top_stage_pkg::walk_elapsed >= abort_walk_delay;
          end
        endcase
        if (ready) begin
          bit written;
          abort_oldest($sformatf("frame %0d phase %0d", oldest, events[oldest].abort_phase), written);
          aborted[oldest] = written;
          if (written && events[oldest].abort_phase == 5 && !abort_in_walk)
            note_error($sformatf("frame %0d: the walk had ended when the abort was written", oldest));
          continue;
        end
      end

      if (pushed < frames && status[3:0] < 8) begin
        bit ready;
        ready = !events[pushed].hold || records.size() == pushed;
        if (events[pushed].kf_reg && pushed > 0)
          ready &= started == pushed && records.size() >= pushed - 1 &&
              cycle - started_cycle[pushed-1] >= 100;
        if (ready) begin
          if (events[pushed].kf_reg) reg_write(REG_CMD, CMD_KF_REQ);
          load_description(descriptions[pushed], pushed);
          program_descriptor();
          push();
          pushed++;
          continue;
        end
      end

      if (cycle - start > watchdog_limit) fail("sequence did not finish");
      wait_cycles(8);
    end
    if ($test$plusargs("throughput")) check_run_throughput(cycle - started_cycle[0], frames);
    if ($test$plusargs("stage_limits")) check_stage_limits();
    foreach (events[i])
      if (events[i].abort_phase != 0 && !aborted[i])
        note_error($sformatf("frame %0d: abort in phase %0d never written", i, events[i].abort_phase));

    // Records against the model
    done_count = 0;
    foreach (records[i]) begin
      check_sequence_record(i, records[i], expected[i], events[i].abort_phase);
      if (records[i].outcome == OUTCOME_DONE) done_count++;
    end

    // Stream and recon against the model. The check stream adds a
    // show_existing_frame header behind every hidden frame that refreshes a
    // slot, so that the decoder shows it too.
    ivf       = {outdir, "/rtl.ivf"};
    check_ivf = {outdir, "/rtl.check.ivf"};
    stream    = {outdir, "/rtl.vp9"};
    recon_all = {outdir, "/rtl.recon.nv12"};
    shown     = {outdir, "/rtl.check.nv12"};
    void'($system({"rm -f ", stream, " ", recon_all, " ", shown}));
    check_count = done_count;
    foreach (records[i])
      if (records[i].outcome == OUTCOME_DONE && records[i].frame_type == 2 && expected[i].refresh != 0)
        check_count++;
    write_ivf_header(ivf, done_count);
    write_ivf_header(check_ivf, check_count);
    index = 0;
    check_index = 0;
    shown_list = "";
    foreach (records[i]) begin
      string frame_recon;
      bit    hidden;
      if (records[i].outcome != OUTCOME_DONE) continue;
      frame_recon = $sformatf("%s/frame%0d.recon.nv12", outdir, i);
      hidden = records[i].frame_type == 2;
      append_ivf_frame(ivf, out_addrs[i], records[i].bytes, index);
      append_ivf_frame(check_ivf, out_addrs[i], records[i].bytes, check_index++);
      append_raw(stream, out_addrs[i], records[i].bytes);
      void'($system({"cat ", frame_recon, " >> ", recon_all}));
      if (hidden && expected[i].refresh != 0) append_show_existing(check_ivf, expected[i].refresh, check_index++);
      if (!hidden || expected[i].refresh != 0) begin
        void'($system({"cat ", frame_recon, " >> ", shown}));
        shown_list = {shown_list, (shown_list == "") ? "" : ",", $sformatf("%0d", i)};
      end
      index++;
    end
    $display("sequence: %0d frames, %0d coded, source frames %s shown by the check stream", frames,
             done_count, shown_list);
    if (done_count == 0) begin
      if (read_text({prefix, ".vp9"}) != "") note_error("the model coded frames and the RTL none");
    end else begin
      difference = compare_files(stream, {prefix, ".vp9"});
      if (difference != "") note_error($sformatf("stream against model: %s", difference));
      else $display("sequence: stream equals the model's");
      difference = compare_files(recon_all, {prefix, ".recon.nv12"});
      if (difference != "") note_error($sformatf("recon against model: %s", difference));
      else $display("sequence: recon equals the model's");
      if (shown_list == "") note_error("no frame for the decoder to show");
      else begin
        $fflush();
        if ($system($sformatf("dv/tests/top/top_decode.sh %s %s %s %0dx%0d %s", check_ivf, shown,
                              source, frame_width, frame_height, shown_list)) != 0)
          note_error("decoder check failed, see above");
      end
      if (layer_streams) check_layer_streams(records, expected, out_addrs, source);
      check_mv_fields(prefix, records);
    end
    check_write_bursts(done_count != 0);
    if (u_mem.protocol_errors != 0)
      note_error($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));
  endtask
