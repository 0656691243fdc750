// =============================================================================
// tb_prob_cost.sv : bit-cost table build and read ports
// =============================================================================

module tb_prob_cost;
  import wv_pkg::*;
  import wv_prob_cost_pkg::*;

  import "DPI-C" function void prob_cost_ref_set(
    input int index,
    input int value
  );
  import "DPI-C" function void prob_cost_ref_frame(input int intra);
  import "DPI-C" function int prob_cost_ref_md(input int addr);
  import "DPI-C" function int prob_cost_ref_coef(
    input int slice,
    input int band,
    input int ctx,
    input int field
  );

  localparam int unsigned FRAMES = 8;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned BUILD_CYCLES = 733;  // load end to the last write
  localparam int unsigned MD_FIRST = 18000;
  localparam int unsigned MD_LAST = 20600;

  logic                          clk;
  logic                          rst_n;
  logic                          stop;
  logic                          setup;
  logic                          frame_intra;
  logic                          load_we;
  logic        [            6:0] load_word;
  logic        [          127:0] load_data;
  logic                          load_done;
  logic                          build_done;
  logic                          md_en;
  logic        [           15:0] md_addr;
  logic        [     COST_W-1:0] md_cost;
  logic                          ie_en;
  logic        [           15:0] ie_addr;
  logic        [     COST_W-1:0] ie_cost;
  logic                          tq_en;
  logic        [BAND_ADDR_W-1:0] tq_addr;
  logic        [BAND_W-1:0] tq_cost;
  int unsigned                   cycles;
  int unsigned                   errors;
  int unsigned                   checks;

  wv_prob_cost u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .stop_i        (stop),
      .setup_i       (setup),
      .frame_intra_i (frame_intra),
      .load_we_i     (load_we),
      .load_word_i   (load_word),
      .load_data_i   (load_data),
      .load_done_i   (load_done),
      .build_done_o  (build_done),
      .md_cost_en_i  (md_en),
      .md_cost_addr_i(md_addr),
      .md_cost_o     (md_cost),
      .ie_cost_en_i  (ie_en),
      .ie_cost_addr_i(ie_addr),
      .ie_cost_o     (ie_cost),
      .tq_cost_en_i  (tq_en),
      .tq_cost_addr_i(tq_addr),
      .tq_cost_o     (tq_cost)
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

  task automatic check(input string what, input int addr, input int got, input int want);
    checks++;
    if (got != want) begin
      errors++;
      if (errors < 20) begin
        $display("MISMATCH %s at %0d: got %0d, expected %0d", what, addr, got, want);
      end
    end
  endtask

  // ===========================================================================
  // Load stream of one context
  // ===========================================================================
  // Probabilities are random in 1 to 255, with the extremes and 128 made
  // common so the table ends are exercised.
  function automatic logic [7:0] random_prob();
    int pick;
    pick = $urandom_range(0, 15);
    if (pick == 0) return 8'd1;
    if (pick == 1) return 8'd255;
    if (pick == 2) return 8'd128;
    return 8'($urandom_range(1, 255));
  endfunction

  task automatic load_frame(input bit intra);
    logic [127:0] word;
    @(negedge clk);
    setup       = 1'b1;
    frame_intra = intra;
    prob_cost_ref_frame(int'(intra));
    @(negedge clk);
    setup = 1'b0;
    for (int index = 0; index < 128; index++) begin
      for (int lane = 0; lane < 16; lane++) begin
        word[lane*8+:8] = random_prob();
        prob_cost_ref_set(index * 16 + lane, int'(word[lane*8+:8]));
      end
      // A gap now and then, which the copy must not mind
      while ($urandom_range(0, 7) == 0) @(negedge clk);
      load_we   = 1'b1;
      load_word = 7'(index);
      load_data = word;
      @(negedge clk);
      load_we = 1'b0;
    end
    load_done = 1'b1;
    @(negedge clk);
    load_done = 1'b0;
  endtask

  task automatic wait_build();
    int unsigned start;
    int unsigned took;
    start = cycles;
    while (!build_done) @(negedge clk);
    took = cycles - start + 1;
    check("build cycles", 0, int'(took), int'(BUILD_CYCLES));
    @(negedge clk);
  endtask

  // ===========================================================================
  // Port reads, back to back, checked two cycles later
  // ===========================================================================
  task automatic read_md();
    int queue [$];
    int issued[$];
    int edges;
    int addr;
    edges = 0;
    for (int index = MD_FIRST; index <= MD_LAST + 2; index++) begin
      md_en   = (index <= MD_LAST);
      md_addr = 16'(index);
      if (md_en) begin
        queue.push_back(index);
        issued.push_back(edges);
      end
      @(negedge clk);
      edges++;
      if (issued.size() > 0 && issued[0] == edges - 2) begin
        void'(issued.pop_front());
        addr = queue.pop_front();
        check("md", addr, int'(md_cost), prob_cost_ref_md(addr));
      end
    end
    md_en = 1'b0;
    // Random addresses over the whole space, with idle cycles between
    repeat (2000) begin
      addr = (($urandom_range(0, 3) == 0) ? $urandom_range(0, 65535) :
              $urandom_range(18400, 20400));
      md_en = 1'b1;
      md_addr = 16'(addr);
      @(negedge clk);
      md_en = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      check("md random", addr, int'(md_cost), prob_cost_ref_md(addr));
    end
  endtask

  task automatic read_ie();
    int addr;
    for (int index = 0; index < 60; index++) begin
      if (index < 20) addr = 18432 + index - 5;
      else if (index < 40) addr = 20032 + index - 25;
      else addr = $urandom_range(0, 65535);
      ie_en   = 1'b1;
      ie_addr = 16'(addr);
      @(negedge clk);
      ie_en = 1'b0;
      @(negedge clk);
      if ((addr >= 18432 && addr < 18442) || (addr >= 20032 && addr < 20042)) begin
        check("ie", addr, int'(ie_cost), prob_cost_ref_md(addr));
      end else begin
        check("ie other", addr, int'(ie_cost), 0);
      end
    end
  endtask

  task automatic read_tq();
    int queue[$];
    int issued[$];
    int edges;
    int band_addr;
    wv_coef_cost_t ctx_cost;
    int fields[15];
    edges = 0;
    for (int index = 0; index < COEF_SLICES * COEF_BANDS + 2; index++) begin
      tq_en   = (index < COEF_SLICES * COEF_BANDS);
      tq_addr = BAND_ADDR_W'(index);
      if (tq_en) begin
        queue.push_back(index);
        issued.push_back(edges);
      end
      @(negedge clk);
      edges++;
      if (issued.size() > 0 && issued[0] == edges - 2) begin
        void'(issued.pop_front());
        band_addr = queue.pop_front();
        for (int ctx = 0; ctx < COEF_CTXS; ctx++) begin
          if (band_addr % COEF_BANDS == 0 && ctx >= 3) continue;
          ctx_cost  = tq_cost[ctx*COEF_COST_W+:COEF_COST_W];
          fields[0] = int'(ctx_cost.eob);
          fields[1] = int'(ctx_cost.more);
          fields[2] = int'(ctx_cost.zero);
          fields[3] = int'(ctx_cost.nonzero);
          fields[4] = int'(ctx_cost.one);
          fields[5] = int'(ctx_cost.above_one);
          for (int tail = 0; tail < TAIL_TOKENS; tail++) fields[6+tail] = int'(ctx_cost.tail[tail]);
          for (int field = 0; field < 15; field++) begin
            check($sformatf("tq field %0d ctx %0d", field, ctx), band_addr, fields[field],
                  prob_cost_ref_coef(band_addr / COEF_BANDS, band_addr % COEF_BANDS, ctx, field));
          end
        end
      end
    end
    tq_en = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    cycles      = 0;
    errors      = 0;
    checks      = 0;
    rst_n       = 1'b0;
    stop        = 1'b0;
    setup       = 1'b0;
    frame_intra = 1'b1;
    load_we     = 1'b0;
    load_word   = '0;
    load_data   = '0;
    load_done   = 1'b0;
    md_en       = 1'b0;
    md_addr     = '0;
    ie_en       = 1'b0;
    ie_addr     = '0;
    tq_en       = 1'b0;
    tq_addr     = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int frame = 0; frame < FRAMES; frame++) begin
      bit intra;
      intra = (frame % 2 == 0) ^ (frame >= 4);
      load_frame(intra);

      // A stop in mid-build on the third frame, then the same frame again
      if (frame == 2) begin
        repeat (300) @(negedge clk);
        stop = 1'b1;
        @(negedge clk);
        stop = 1'b0;
        repeat (20) @(negedge clk);
        if (build_done) begin
          errors++;
          $display("build finished after a stop");
        end
        load_frame(intra);
      end

      wait_build();
      read_md();
      read_ie();
      read_tq();
      $display("frame %0d intra %0d: %0d checks, %0d errors", frame, intra, checks, errors);
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $error("mismatch");
    end
    $finish;
  end

endmodule : tb_prob_cost
