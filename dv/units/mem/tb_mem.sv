// =============================================================================
// tb_mem.sv : memory engine unit testbench
// =============================================================================

module tb_mem;

  import wv_pkg::*;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned STOP_BOUND = 3000;  // the specification's abort bound

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned cycles = 0;
  int unsigned errors = 0;
  string       test_case = "split";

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

  // DUT inputs change by nonblocking assignment after a rising edge, and
  // DUT outputs are sampled at the falling edge before the edge that uses them.
  // Per-client signals are unpacked arrays because several processes assign
  // elements of them in one time step.
  task automatic step(int unsigned count = 1);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // DUT and memory
  // ===========================================================================
  logic          [              AXI_ID_W-1:0] axi_awid;
  axi_addr_t                                  axi_awaddr;
  logic          [             AXI_LEN_W-1:0] axi_awlen;
  logic          [                       2:0] axi_awsize;
  logic          [                       1:0] axi_awburst;
  logic                                       axi_awlock;
  logic          [                       3:0] axi_awcache;
  logic          [                       2:0] axi_awprot;
  logic                                       axi_awvalid;
  logic                                       axi_awready;
  axi_data_t                                  axi_wdata;
  axi_strb_t                                  axi_wstrb;
  logic                                       axi_wlast;
  logic                                       axi_wvalid;
  logic                                       axi_wready;
  logic          [              AXI_ID_W-1:0] axi_bid;
  logic          [                       1:0] axi_bresp;
  logic                                       axi_bvalid;
  logic                                       axi_bready;
  logic          [              AXI_ID_W-1:0] axi_arid;
  axi_addr_t                                  axi_araddr;
  logic          [             AXI_LEN_W-1:0] axi_arlen;
  logic          [                       2:0] axi_arsize;
  logic          [                       1:0] axi_arburst;
  logic                                       axi_arlock;
  logic          [                       3:0] axi_arcache;
  logic          [                       2:0] axi_arprot;
  logic                                       axi_arvalid;
  logic                                       axi_arready;
  logic          [              AXI_ID_W-1:0] axi_rid;
  axi_data_t                                  axi_rdata;
  logic          [                       1:0] axi_rresp;
  logic                                       axi_rlast;
  logic                                       axi_rvalid;
  logic                                       axi_rready;

  logic                                       rd_cmd_valid      [RD_CLIENTS];
  logic                                       rd_cmd_ready      [RD_CLIENTS];
  wv_dma_cmd_t                                rd_cmd            [RD_CLIENTS];
  logic                                       rd_valid          [RD_CLIENTS];
  logic                                       rd_ready          [RD_CLIENTS];
  wv_dma_rdata_t                              rd_data           [RD_CLIENTS];
  logic                                       wr_cmd_valid      [WR_CLIENTS];
  logic                                       wr_cmd_ready      [WR_CLIENTS];
  wv_dma_cmd_t                                wr_cmd            [WR_CLIENTS];
  logic                                       wr_valid          [WR_CLIENTS];
  logic                                       wr_ready          [WR_CLIENTS];
  wv_dma_wdata_t                              wr_data           [WR_CLIENTS];
  logic                                       wr_idle           [WR_CLIENTS];

  logic                                       stop = 1'b0;
  logic                                       pipe_start = 1'b0;
  wv_frame_cfg_t                              cfg;
  logic                                       done;
  logic                                       idle;
  logic                                       enc_wr_idle;
  logic                                       wr_wr_idle;
  logic                                       rd_err;
  logic                                       wr_err;
  logic          [              AXI_ID_W-1:0] err_id;
  logic          [SRC_BANK_W+SRC_WADDR_W-1:0] ie_addr;
  logic                                       ie_en = 1'b0;
  axi_data_t                                  ie_data;
  logic                                       ie_valid;
  logic          [            SRC_BANK_W-1:0] ie_bank;
  logic                                       ie_done = 1'b0;
  logic          [SRC_BANK_W+SRC_WADDR_W-1:0] md_addr;
  logic                                       md_en = 1'b0;
  axi_data_t                                  md_data;
  logic                                       md_valid;
  logic          [            SRC_BANK_W-1:0] md_bank;
  logic                                       md_done = 1'b0;
  logic                                       rec_valid = 1'b0;
  logic                                       rec_ready;
  wv_rec_word_t                               rec_word;

  wv_mem u_dut (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .fctl_mem_stop_i             (stop),
      .fctl_mem_pipe_start_i       (pipe_start),
      .fctl_mem_enc_cfg_i          (cfg),
      .mem_fctl_done_o             (done),
      .mem_fctl_idle_o             (idle),
      .mem_fctl_enc_wr_idle_o      (enc_wr_idle),
      .mem_fctl_wr_wr_idle_o       (wr_wr_idle),
      .mem_fctl_rd_err_o           (rd_err),
      .mem_fctl_wr_err_o           (wr_err),
      .mem_fctl_err_id_o           (err_id),
      .ie_mem_src_addr_i           (ie_addr),
      .ie_mem_src_en_i             (ie_en),
      .mem_ie_src_data_o           (ie_data),
      .mem_ie_src_valid_o          (ie_valid),
      .mem_ie_src_bank_o           (ie_bank),
      .ie_mem_src_done_i           (ie_done),
      .fctl_mem_me_en_i            (1'b0),
      .me_mem_src_addr_i           ('0),
      .me_mem_src_en_i             (1'b0),
      .mem_me_src_data_o           (),
      .mem_me_src_valid_o          (),
      .mem_me_src_bank_o           (),
      .me_mem_src_done_i           (1'b0),
      .md_mem_src_addr_i           (md_addr),
      .md_mem_src_en_i             (md_en),
      .mem_md_src_data_o           (md_data),
      .mem_md_src_valid_o          (md_valid),
      .mem_md_src_bank_o           (md_bank),
      .md_mem_src_done_i           (md_done),
      .lf_mem_rec_valid_i          (rec_valid),
      .mem_lf_rec_ready_o          (rec_ready),
      .lf_mem_rec_i                (rec_word),
      .winlast_mem_rd_cmd_valid_i  (rd_cmd_valid[RID_WIN_LAST]),
      .mem_winlast_rd_cmd_ready_o  (rd_cmd_ready[RID_WIN_LAST]),
      .winlast_mem_rd_cmd_i        (rd_cmd[RID_WIN_LAST]),
      .mem_winlast_rd_valid_o      (rd_valid[RID_WIN_LAST]),
      .winlast_mem_rd_ready_i      (rd_ready[RID_WIN_LAST]),
      .mem_winlast_rd_data_o       (rd_data[RID_WIN_LAST]),
      .wingolden_mem_rd_cmd_valid_i(rd_cmd_valid[RID_WIN_GOLDEN]),
      .mem_wingolden_rd_cmd_ready_o(rd_cmd_ready[RID_WIN_GOLDEN]),
      .wingolden_mem_rd_cmd_i      (rd_cmd[RID_WIN_GOLDEN]),
      .mem_wingolden_rd_valid_o    (rd_valid[RID_WIN_GOLDEN]),
      .wingolden_mem_rd_ready_i    (rd_ready[RID_WIN_GOLDEN]),
      .mem_wingolden_rd_data_o     (rd_data[RID_WIN_GOLDEN]),
      .winaltref_mem_rd_cmd_valid_i(rd_cmd_valid[RID_WIN_ALTREF]),
      .mem_winaltref_rd_cmd_ready_o(rd_cmd_ready[RID_WIN_ALTREF]),
      .winaltref_mem_rd_cmd_i      (rd_cmd[RID_WIN_ALTREF]),
      .mem_winaltref_rd_valid_o    (rd_valid[RID_WIN_ALTREF]),
      .winaltref_mem_rd_ready_i    (rd_ready[RID_WIN_ALTREF]),
      .mem_winaltref_rd_data_o     (rd_data[RID_WIN_ALTREF]),
      .mvf_mem_rd_cmd_valid_i      (rd_cmd_valid[RID_MVF]),
      .mem_mvf_rd_cmd_ready_o      (rd_cmd_ready[RID_MVF]),
      .mvf_mem_rd_cmd_i            (rd_cmd[RID_MVF]),
      .mem_mvf_rd_valid_o          (rd_valid[RID_MVF]),
      .mvf_mem_rd_ready_i          (rd_ready[RID_MVF]),
      .mem_mvf_rd_data_o           (rd_data[RID_MVF]),
      .sym_mem_rd_cmd_valid_i      (rd_cmd_valid[RID_SYM]),
      .mem_sym_rd_cmd_ready_o      (rd_cmd_ready[RID_SYM]),
      .sym_mem_rd_cmd_i            (rd_cmd[RID_SYM]),
      .mem_sym_rd_valid_o          (rd_valid[RID_SYM]),
      .sym_mem_rd_ready_i          (rd_ready[RID_SYM]),
      .mem_sym_rd_data_o           (rd_data[RID_SYM]),
      .stg_mem_rd_cmd_valid_i      (rd_cmd_valid[RID_STG]),
      .mem_stg_rd_cmd_ready_o      (rd_cmd_ready[RID_STG]),
      .stg_mem_rd_cmd_i            (rd_cmd[RID_STG]),
      .mem_stg_rd_valid_o          (rd_valid[RID_STG]),
      .stg_mem_rd_ready_i          (rd_ready[RID_STG]),
      .mem_stg_rd_data_o           (rd_data[RID_STG]),
      .mvf_mem_wr_cmd_valid_i      (wr_cmd_valid[WID_MVF]),
      .mem_mvf_wr_cmd_ready_o      (wr_cmd_ready[WID_MVF]),
      .mvf_mem_wr_cmd_i            (wr_cmd[WID_MVF]),
      .mvf_mem_wr_valid_i          (wr_valid[WID_MVF]),
      .mem_mvf_wr_ready_o          (wr_ready[WID_MVF]),
      .mvf_mem_wr_data_i           (wr_data[WID_MVF]),
      .mem_mvf_wr_idle_o           (wr_idle[WID_MVF]),
      .sym_mem_wr_cmd_valid_i      (wr_cmd_valid[WID_SYM]),
      .mem_sym_wr_cmd_ready_o      (wr_cmd_ready[WID_SYM]),
      .sym_mem_wr_cmd_i            (wr_cmd[WID_SYM]),
      .sym_mem_wr_valid_i          (wr_valid[WID_SYM]),
      .mem_sym_wr_ready_o          (wr_ready[WID_SYM]),
      .sym_mem_wr_data_i           (wr_data[WID_SYM]),
      .mem_sym_wr_idle_o           (wr_idle[WID_SYM]),
      .stg_mem_wr_cmd_valid_i      (wr_cmd_valid[WID_STG]),
      .mem_stg_wr_cmd_ready_o      (wr_cmd_ready[WID_STG]),
      .stg_mem_wr_cmd_i            (wr_cmd[WID_STG]),
      .stg_mem_wr_valid_i          (wr_valid[WID_STG]),
      .mem_stg_wr_ready_o          (wr_ready[WID_STG]),
      .stg_mem_wr_data_i           (wr_data[WID_STG]),
      .mem_stg_wr_idle_o           (wr_idle[WID_STG]),
      .bs_mem_wr_cmd_valid_i       (wr_cmd_valid[WID_BS]),
      .mem_bs_wr_cmd_ready_o       (wr_cmd_ready[WID_BS]),
      .bs_mem_wr_cmd_i             (wr_cmd[WID_BS]),
      .bs_mem_wr_valid_i           (wr_valid[WID_BS]),
      .mem_bs_wr_ready_o           (wr_ready[WID_BS]),
      .bs_mem_wr_data_i            (wr_data[WID_BS]),
      .mem_bs_wr_idle_o            (wr_idle[WID_BS]),
      .m_axi_awid                  (axi_awid),
      .m_axi_awaddr                (axi_awaddr),
      .m_axi_awlen                 (axi_awlen),
      .m_axi_awsize                (axi_awsize),
      .m_axi_awburst               (axi_awburst),
      .m_axi_awlock                (axi_awlock),
      .m_axi_awcache               (axi_awcache),
      .m_axi_awprot                (axi_awprot),
      .m_axi_awvalid               (axi_awvalid),
      .m_axi_awready               (axi_awready),
      .m_axi_wdata                 (axi_wdata),
      .m_axi_wstrb                 (axi_wstrb),
      .m_axi_wlast                 (axi_wlast),
      .m_axi_wvalid                (axi_wvalid),
      .m_axi_wready                (axi_wready),
      .m_axi_bid                   (axi_bid),
      .m_axi_bresp                 (axi_bresp),
      .m_axi_bvalid                (axi_bvalid),
      .m_axi_bready                (axi_bready),
      .m_axi_arid                  (axi_arid),
      .m_axi_araddr                (axi_araddr),
      .m_axi_arlen                 (axi_arlen),
      .m_axi_arsize                (axi_arsize),
      .m_axi_arburst               (axi_arburst),
      .m_axi_arlock                (axi_arlock),
      .m_axi_arcache               (axi_arcache),
      .m_axi_arprot                (axi_arprot),
      .m_axi_arvalid               (axi_arvalid),
      .m_axi_arready               (axi_arready),
      .m_axi_rid                   (axi_rid),
      .m_axi_rdata                 (axi_rdata),
      .m_axi_rresp                 (axi_rresp),
      .m_axi_rlast                 (axi_rlast),
      .m_axi_rvalid                (axi_rvalid),
      .m_axi_rready                (axi_rready)
  );

  wv_axi_mem_model u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(axi_awid),
      .s_axi_awaddr(axi_awaddr),
      .s_axi_awlen(axi_awlen),
      .s_axi_awsize(axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_awlock(axi_awlock),
      .s_axi_awcache(axi_awcache),
      .s_axi_awprot(axi_awprot),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_wdata(axi_wdata),
      .s_axi_wstrb(axi_wstrb),
      .s_axi_wlast(axi_wlast),
      .s_axi_wvalid(axi_wvalid),
      .s_axi_wready(axi_wready),
      .s_axi_bid(axi_bid),
      .s_axi_bresp(axi_bresp),
      .s_axi_bvalid(axi_bvalid),
      .s_axi_bready(axi_bready),
      .s_axi_arid(axi_arid),
      .s_axi_araddr(axi_araddr),
      .s_axi_arlen(axi_arlen),
      .s_axi_arsize(axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_arlock(axi_arlock),
      .s_axi_arcache(axi_arcache),
      .s_axi_arprot(axi_arprot),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_rid(axi_rid),
      .s_axi_rdata(axi_rdata),
      .s_axi_rresp(axi_rresp),
      .s_axi_rlast(axi_rlast),
      .s_axi_rvalid(axi_rvalid),
      .s_axi_rready(axi_rready)
  );

  // ===========================================================================
  // Generic clients
  // ===========================================================================
  // Each client owns a disjoint 1 MB region so that commands never overlap.
  localparam longint unsigned REGION_BASE = 64'h00_4000_0000;
  localparam longint unsigned REGION_SIZE = 64'h10_0000;

  int unsigned     ready_pct = 80;  // client data ready or valid probability
  longint unsigned rd_next                                                     [RD_CLIENTS];
  longint unsigned wr_next                                                     [WR_CLIENTS];
  int unsigned     rd_cmds_done                                                [RD_CLIENTS];
  int unsigned     rd_beat_index                                               [RD_CLIENTS];
  bit              traffic_done;
  bit              clients_run = 1'b1;  // cleared to model a stop of the units
  byte unsigned    expect_mem                                                  [longint unsigned];
  int unsigned     max_beats = 300;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
  } rd_expect_t;
  rd_expect_t rd_expect[RD_CLIENTS][$];

  function automatic longint unsigned rd_region(int client);
    return REGION_BASE + longint'(client) * REGION_SIZE;
  endfunction

  function automatic longint unsigned wr_region(int client);
    return REGION_BASE + longint'(8 + client) * REGION_SIZE;
  endfunction

  task automatic clear_clients();
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_cmd_valid[c] <= 1'b0;
      rd_ready[c] <= 1'b0;
      rd_cmd[c] <= '0;
      rd_expect[c].delete();
      rd_beat_index[c] = 0;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_cmd_valid[c] <= 1'b0;
      wr_valid[c] <= 1'b0;
      wr_cmd[c] <= '0;
      wr_data[c] <= '0;
    end
    step();
  endtask

  // Random command inside a client region, 16-byte aligned, often across 4 KB
  function automatic wv_dma_cmd_t random_cmd(longint unsigned next, longint unsigned base);
    wv_dma_cmd_t cmd;
    int unsigned beats;
    longint unsigned addr;
    beats = $urandom_range(max_beats, 1);
    addr  = next + 16 * $urandom_range(40, 0);
    if (addr + beats * 16 > base + REGION_SIZE) addr = base;
    cmd.addr  = AXI_ADDR_W'(addr);
    cmd.beats = DMA_BEATS_W'(beats);
    return cmd;
  endfunction

  task automatic fill_random(longint unsigned addr, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) u_memory.write_byte(addr + i, 8'($urandom));
  endtask

  // Issue count read commands, the receiver checks every beat
  task automatic read_client(int client, int count);
    for (int n = 0; n < count && clients_run; n++) begin
      wv_dma_cmd_t cmd;
      cmd = random_cmd(rd_next[client], rd_region(client));
      rd_next[client] = longint'(cmd.addr) + cmd.beats * 16;
      issue_read(client, cmd);
    end
  endtask

  task automatic issue_read(int client, wv_dma_cmd_t cmd);
    rd_expect[client].push_back('{addr: cmd.addr, beats: cmd.beats});
    rd_cmd[client] <= cmd;
    rd_cmd_valid[client] <= 1'b1;
    forever begin
      bit fire;
      @(negedge clk);
      fire = rd_cmd_ready[client];
      step();
      if (fire || !clients_run) break;
    end
    // At least one idle cycle, so that no two assignments to the valid bit
    // meet in one time step
    rd_cmd_valid[client] <= 1'b0;
    step($urandom_range(3, 1));
  endtask

  task automatic read_receiver(int client);
    forever begin
      bit fire;
      wv_dma_rdata_t data;
      rd_ready[client] <= clients_run && ($urandom_range(99) < ready_pct);
      @(negedge clk);
      fire = rd_valid[client] && rd_ready[client];
      data = rd_data[client];
      step();
      if (fire) begin
        if (rd_expect[client].size() == 0) begin
          note_error($sformatf("client %0d read beat with no command", client));
        end else begin
          rd_expect_t head;
          axi_data_t expected;
          automatic int unsigned beat = rd_beat_index[client];
          head = rd_expect[client][0];
          for (int b = 0; b < 16; b++)
          expected[b*8+:8] = u_memory.read_byte(head.addr + beat * 16 + b);
          if (data.data !== expected)
            note_error($sformatf(
                       "client %0d beat %0d of %h: %h, expected %h",
                       client,
                       beat,
                       head.addr,
                       data.data,
                       expected
                       ));
          if (data.last !== (beat == head.beats - 1))
            note_error($sformatf(
                       "client %0d beat %0d of %0d: last %0b", client, beat, head.beats, data.last
                       ));
          rd_beat_index[client]++;
          if (beat + 1 == head.beats) begin
            rd_beat_index[client] = 0;
            void'(rd_expect[client].pop_front());
            rd_cmds_done[client]++;
          end
        end
      end
    end
  endtask

  // Write commands with their data, expected bytes kept in expect_mem
  task automatic write_client(int client, int count);
    for (int n = 0; n < count && clients_run; n++) begin
      wv_dma_cmd_t cmd;
      cmd = random_cmd(wr_next[client], wr_region(client));
      wr_next[client] = longint'(cmd.addr) + cmd.beats * 16;
      issue_write(client, cmd, 1'b1);
    end
  endtask

  task automatic issue_write(int client, wv_dma_cmd_t cmd, bit random_strobes);
    wr_cmd[client] <= cmd;
    wr_cmd_valid[client] <= 1'b1;
    forever begin
      bit fire;
      @(negedge clk);
      fire = wr_cmd_ready[client];
      step();
      if (fire || !clients_run) break;
    end
    wr_cmd_valid[client] <= 1'b0;
    step();
    for (int unsigned beat = 0; beat < cmd.beats && clients_run;) begin
      wv_dma_wdata_t word;
      bit fire;
      for (int b = 0; b < 16; b++) word.data[b*8+:8] = 8'($urandom);
      word.strb = (random_strobes && $urandom_range(3) == 0) ? 16'($urandom) : '1;
      word.last = (beat == cmd.beats - 1);
      wr_data[client]  <= word;
      wr_valid[client] <= ($urandom_range(99) < ready_pct);
      @(negedge clk);
      fire = wr_valid[client] && wr_ready[client];
      step();
      if (fire) begin
        for (int b = 0; b < 16; b++) begin
          if (word.strb[b]) expect_mem[longint'(cmd.addr)+beat*16+b] = word.data[b*8+:8];
        end
        beat++;
      end
    end
    wr_valid[client] <= 1'b0;
  endtask

  function automatic void check_written();
    foreach (expect_mem[addr]) begin
      if (u_memory.read_byte(addr) !== expect_mem[addr]) begin
        note_error($sformatf(
                   "byte %h is %h, expected %h", addr, u_memory.read_byte(addr), expect_mem[addr]));
      end
    end
  endfunction

  task automatic wait_idle(int unsigned limit);
    int unsigned waited = 0;
    while (!(idle && enc_wr_idle && wr_wr_idle)) begin
      step();
      waited++;
      if (waited > limit)
        fail($sformatf(
             "engine not idle: idle %0b, enc_wr_idle %0b, wr_wr_idle %0b",
             idle,
             enc_wr_idle,
             wr_wr_idle
             ));
    end
  endtask

  // Run random traffic on every generic client and check it
  task automatic traffic(int rd_count, int wr_count);
    for (int c = 1; c < RD_CLIENTS; c++) begin
      rd_cmds_done[c] = 0;
      fill_random(rd_region(c), 64 * 1024);
      rd_next[c] = rd_region(c);
    end
    for (int c = 1; c < WR_CLIENTS; c++) wr_next[c] = wr_region(c);
    fork
      begin
        for (int c = 1; c < RD_CLIENTS; c++) begin
          automatic int client = c;
          fork
            read_client(client, rd_count);
          join_none
        end
        for (int c = 1; c < WR_CLIENTS; c++) begin
          automatic int client = c;
          fork
            write_client(client, wr_count);
          join_none
        end
        wait fork;
      end
    join
  endtask

  task automatic wait_reads(int rd_count);
    int unsigned waited = 0;
    forever begin
      bit all_done = 1'b1;
      for (int c = 1; c < RD_CLIENTS; c++) if (rd_cmds_done[c] < rd_count) all_done = 1'b0;
      if (all_done) break;
      step();
      if (++waited > 200000) fail("reads did not complete");
    end
  endtask

  // ===========================================================================
  // Beat rate window
  // ===========================================================================
  bit          rate_window = 1'b0;
  int unsigned rate_cycles = 0;
  int unsigned rate_r = 0;
  int unsigned rate_w = 0;

  always @(negedge clk) begin
    if (rate_window) begin
      rate_cycles++;
      if (axi_rvalid && axi_rready) rate_r++;
      if (axi_wvalid && axi_wready) rate_w++;
    end
  end

  // ===========================================================================
  // W lead over AW
  // ===========================================================================
  // W can run ahead of an AW that the memory holds back, but by no more than
  // that one burst. The memory model's count of owed beats, negative while W
  // leads, covers the cycles before this one at the falling edge.
  int unsigned w_lead_max = 0;
  int unsigned aw_onto_idle[2];  // one- and two-beat bursts meeting an empty W channel

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_memory.w_owed < 0 && !(axi_awvalid && -u_memory.w_owed <= int'(axi_awlen) + 1))
        note_error($sformatf("cycle %0d: W %0d beats ahead of AW", cycles, -u_memory.w_owed));
      if (axi_awvalid && axi_awready && u_memory.w_owed == 0 && !axi_wvalid && axi_awlen < 2)
        aw_onto_idle[axi_awlen]++;
      if (-u_memory.w_owed > int'(w_lead_max)) w_lead_max = -u_memory.w_owed;
    end
  end

  // ===========================================================================
  // Error pulse counts
  // ===========================================================================
  int unsigned rd_err_count[16];
  int unsigned wr_err_count[16];

  always @(negedge clk) begin
    if (rst_n && rd_err) rd_err_count[err_id]++;
    if (rst_n && wr_err && !rd_err) wr_err_count[err_id]++;
  end

  // ===========================================================================
  // Source fetch check
  // ===========================================================================
  int unsigned     frame_width;
  int unsigned     frame_height;
  int unsigned     frame_stride;
  longint unsigned y_base = 64'h00_1000_0000;
  longint unsigned uv_base = 64'h00_1800_0000;
  int unsigned     done_count = 0;
  int unsigned     ie_sbs = 0;
  int unsigned     md_sbs = 0;

  always @(negedge clk) if (rst_n && done) done_count++;

  function automatic axi_data_t source_word(int unsigned sb, int unsigned word);
    axi_data_t data;
    int unsigned sb_cols, sb_col, sb_row, row, x, yy, xx, chroma_w, chroma_h;
    sb_cols  = (frame_width + 63) / 64;
    sb_col   = sb % sb_cols;
    sb_row   = sb / sb_cols;
    chroma_w = (frame_width + 1) / 2;
    chroma_h = (frame_height + 1) / 2;
    for (int b = 0; b < 16; b++) begin
      if (word < 256) begin
        row = word / 4;
        x = sb_col * 64 + (word % 4) * 16 + b;
        yy = (sb_row * 64 + row < frame_height) ? sb_row * 64 + row : frame_height - 1;
        xx = (x < frame_width) ? x : frame_width - 1;
        data[b*8+:8] = u_memory.read_byte(y_base + yy * frame_stride + xx);
      end else begin
        row = (word - 256) / 4;
        x = sb_col * 64 + ((word - 256) % 4) * 16 + b;
        yy = (sb_row * 32 + row < chroma_h) ? sb_row * 32 + row : chroma_h - 1;
        xx = (x / 2 < chroma_w) ? x / 2 : chroma_w - 1;
        data[b*8+:8] = u_memory.read_byte(uv_base + yy * frame_stride + 2 * xx + x % 2);
      end
    end
    return data;
  endfunction

  task automatic bank_consumer(bit md_side, int unsigned sbs);
    for (int unsigned sb = 0; sb < sbs; sb++) begin
      logic [SRC_BANK_W-1:0] bank;
      forever begin
        @(negedge clk);
        if (md_side ? md_valid : ie_valid) break;
      end
      step();
      bank = md_side ? md_bank : ie_bank;
      step($urandom_range(20, 0));
      for (int unsigned word = 0; word <= SRC_BANK_WORDS; word++) begin
        axi_data_t got;
        if (md_side) begin
          md_en   <= (word < SRC_BANK_WORDS);
          md_addr <= {bank, SRC_WADDR_W'(word)};
        end else begin
          ie_en   <= (word < SRC_BANK_WORDS);
          ie_addr <= {bank, SRC_WADDR_W'(word)};
        end
        @(negedge clk);
        got = md_side ? md_data : ie_data;
        step();
        if (word > 0) begin
          if (got !== source_word(sb, word - 1))
            note_error($sformatf(
                       "%s SB %0d word %0d: %h, expected %h",
                       md_side ? "md" : "ie",
                       sb,
                       word - 1,
                       got,
                       source_word(
                           sb, word - 1
                       )
                       ));
        end
      end
      if (md_side) begin
        md_done <= 1'b1;
        step();
        md_done <= 1'b0;
        md_sbs++;
      end else begin
        ie_done <= 1'b1;
        step();
        ie_done <= 1'b0;
        ie_sbs++;
      end
    end
  endtask

  function automatic void base_cfg();
    cfg = '0;
    cfg.width = DIM_W'(frame_width);
    cfg.height = DIM_W'(frame_height);
    cfg.sb_cols = 7'((frame_width + 63) / 64);
    cfg.sb_rows = 7'((frame_height + 63) / 64);
    cfg.mi_cols = MI_COL_W'((frame_width + 7) / 8);
    cfg.mi_rows = MI_ROW_W'((frame_height + 7) / 8);
    cfg.src_y_base = AXI_ADDR_W'(y_base);
    cfg.src_uv_base = AXI_ADDR_W'(uv_base);
    cfg.src_stride = 16'(frame_stride);
    cfg.recon_base = 40'h00_2000_0000;
    cfg.recon_buf = 4'd3;
    cfg.recon_buf_size = 32'h0010_0000;
  endfunction

  task automatic run_source(int unsigned width, int unsigned height, int unsigned stride);
    int unsigned sbs;
    frame_width  = width;
    frame_height = height;
    frame_stride = stride;
    base_cfg();
    fill_random(y_base, stride * height);
    fill_random(uv_base, stride * ((height + 1) / 2));
    sbs = cfg.sb_cols * cfg.sb_rows;
    ie_sbs = 0;
    md_sbs = 0;
    done_count = 0;
    step();
    pipe_start <= 1'b1;
    step();
    pipe_start <= 1'b0;
    fork
      bank_consumer(1'b0, sbs);
      bank_consumer(1'b1, sbs);
    join
    step(4);
    if (done_count != 1) note_error($sformatf("done pulsed %0d times", done_count));
    if (ie_sbs != sbs || md_sbs != sbs) note_error("banks missing");
    wait_idle(1000);
  endtask

  // ===========================================================================
  // Recon write check
  // ===========================================================================
  task automatic send_rec(logic plane, int unsigned x16, int unsigned row);
    wv_rec_word_t word;
    longint unsigned addr;
    longint unsigned stride;
    stride = cfg.sb_cols * 64;
    word.plane = plane;
    word.x16 = 8'(x16);
    word.row = 12'(row);
    for (int b = 0; b < 16; b++) word.data[b*8+:8] = 8'($urandom);
    addr = cfg.recon_base + longint'(cfg.recon_buf) * cfg.recon_buf_size +
        (plane ? stride * cfg.sb_rows * 64 : 0) + row * stride + x16 * 16;
    for (int b = 0; b < 16; b++) expect_mem[addr+b] = word.data[b*8+:8];
    rec_word  <= word;
    rec_valid <= 1'b1;
    forever begin
      bit fire;
      @(negedge clk);
      fire = rec_ready;
      step();
      if (fire) break;
    end
    rec_valid <= 1'b0;
    @(negedge clk);
    if (enc_wr_idle) note_error("enc_wr_idle high with a recon word pending");
    step();
    if ($urandom_range(99) >= ready_pct) step($urandom_range(8, 1));
  endtask

  task automatic run_recon();
    int unsigned words;
    int unsigned aw_before;
    frame_width  = 192;
    frame_height = 128;
    frame_stride = 192;
    base_cfg();
    fill_random(y_base, frame_stride * frame_height);
    fill_random(uv_base, frame_stride * frame_height / 2);
    step();
    pipe_start <= 1'b1;
    step();
    pipe_start <= 1'b0;
    aw_before = u_memory.aw_count;
    // The source fetch of the same frame runs alongside
    fork
      bank_consumer(1'b0, cfg.sb_cols * cfg.sb_rows);
      bank_consumer(1'b1, cfg.sb_cols * cfg.sb_rows);
      begin
        // Luma in frame raster order, chroma SB by SB
        for (int unsigned row = 0; row < cfg.sb_rows * 64; row++)
        for (int unsigned x = 0; x < cfg.sb_cols * 4; x++) send_rec(1'b0, x, row);
        for (int unsigned sb = 0; sb < cfg.sb_cols * cfg.sb_rows; sb++)
        for (int unsigned row = 0; row < 32; row++)
        for (int unsigned x = 0; x < 4; x++)
        send_rec(1'b1, (sb % cfg.sb_cols) * 4 + x, (sb / cfg.sb_cols) * 32 + row);
      end
    join
    words = cfg.sb_cols * cfg.sb_rows * (256 + 128);
    wait_idle(20000);
    check_written();
    if (u_memory.aw_count - aw_before > words / 3)
      note_error($sformatf("%0d bursts for %0d recon words", u_memory.aw_count - aw_before, words));
    $display("recon: %0d words in %0d bursts", words, u_memory.aw_count - aw_before);
  endtask

  // ===========================================================================
  // Short writes
  // ===========================================================================
  // One in eight commands starts on the last beat of a 4 KB page, so that its
  // first burst has one beat and the next burst follows at once.
  function automatic wv_dma_cmd_t short_cmd(int client, int unsigned beats);
    wv_dma_cmd_t cmd;
    longint unsigned addr;
    addr = wr_next[client] + 16 * $urandom_range(4, 0);
    if ($urandom_range(7) == 0) addr = (addr | 64'hfff) - 15;
    if (addr + beats * 16 > wr_region(client) + REGION_SIZE) addr = wr_region(client);
    wr_next[client] = addr + beats * 16;
    cmd.addr = AXI_ADDR_W'(addr);
    cmd.beats = DMA_BEATS_W'(beats);
    return cmd;
  endfunction

  function automatic int unsigned short_beats();
    int unsigned pick;
    pick = $urandom_range(99);
    return (pick < 45) ? 1 : (pick < 80) ? 2 : $urandom_range(20, 3);
  endfunction

  // Each command waits for an idle engine, so its AW meets an empty W channel
  task automatic lone_writes(int client, int count);
    for (int n = 0; n < count; n++) begin
      issue_write(client, short_cmd(client, (n % 3 == 2) ? short_beats() : n % 3 + 1), 1'b1);
      wait_idle(2000);
      step($urandom_range(3));
    end
  endtask

  task automatic short_writers(int count);
    fork
      begin
        for (int c = 1; c < WR_CLIENTS; c++) begin
          automatic int client = c;
          fork
            for (int n = 0; n < count; n++) begin
              issue_write(client, short_cmd(client, short_beats()), 1'b1);
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  task automatic reset_dut(int unsigned hold);
    rst_n <= 1'b0;
    step(hold);
    rst_n <= 1'b1;
  endtask

  initial begin
    // Reset falls after time zero, so that it is an edge for every flop
    rst_n <= 1'b0;
    void'($value$plusargs("case=%s", test_case));
    clear_clients();
    base_cfg();
    for (int c = 1; c < RD_CLIENTS; c++)
    fork
      automatic int client = c;
      read_receiver(client);
    join_none
    step(3);
    rst_n <= 1'b1;
    step(2);

    case (test_case)
      "split": begin
        u_memory.set_latency(4, 40, 2, 30);
        u_memory.set_backpressure(30, 30, 30, 30, 30);
        traffic(10, 10);
        wait_reads(10);
        wait_idle(20000);
        check_written();
      end

      "outstanding": begin
        u_memory.set_latency(300, 400, 300, 400);
        max_beats = 64;
        traffic(8, 8);
        wait_reads(8);
        wait_idle(20000);
        check_written();
        if (u_memory.rd_outstanding_max != AXI_MAX_RD_OUT)
          note_error($sformatf("%0d reads outstanding at most", u_memory.rd_outstanding_max));
        if (u_memory.wr_outstanding_max != AXI_MAX_WR_OUT)
          note_error($sformatf("%0d writes outstanding at most", u_memory.wr_outstanding_max));
      end

      "reorder": begin
        u_memory.set_latency(1, 60, 1, 60);
        u_memory.set_reorder(1'b1);
        ready_pct = 95;
        traffic(10, 6);
        wait_reads(10);
        wait_idle(20000);
        check_written();
      end

      "raw": begin
        // Writes land only at B, so the reader waits for the writer's idle flag
        wv_dma_cmd_t cmd;
        u_memory.set_apply_at_b(1'b1);
        u_memory.set_latency(2, 10, 300, 500);
        for (int round = 0; round < 3; round++) begin
          cmd.addr  = AXI_ADDR_W'(wr_region(int'(WID_STG)) + 64'h1f80 + round * 64'h4000);
          cmd.beats = DMA_BEATS_W'(40 + round * 30);
          issue_write(int'(WID_STG), cmd, 1'b0);
          step();
          if (wr_idle[WID_STG]) note_error("stg write idle before its B");
          while (!wr_idle[WID_STG]) step();
          rd_cmds_done[RID_STG] = 0;
          issue_read(int'(RID_STG), cmd);
          while (rd_cmds_done[RID_STG] == 0) step();
        end
        check_written();
      end

      "err": begin
        wv_dma_cmd_t cmd;
        automatic int unsigned stg_rd = int'(RID_STG);
        automatic int unsigned sym_rd = int'(RID_SYM);
        u_memory.add_error(rd_region(stg_rd) + 'h1000, rd_region(stg_rd) + 'h10ff, AXI_RESP_SLVERR,
                           0);
        u_memory.add_error(rd_region(sym_rd) + 'h2000, rd_region(sym_rd) + 'h20ff, AXI_RESP_DECERR,
                           0);
        u_memory.add_error(wr_region(int'(WID_BS)) + 'h3000, wr_region(int'(WID_BS)) + 'h30ff,
                           AXI_RESP_SLVERR, 1);
        u_memory.add_error(wr_region(int'(WID_SYM)) + 'h4000, wr_region(int'(WID_SYM)) + 'h40ff,
                           AXI_RESP_DECERR, 1);
        cmd.addr  = AXI_ADDR_W'(rd_region(stg_rd) + 'h1000);
        cmd.beats = 16;
        issue_read(stg_rd, cmd);
        cmd.addr = AXI_ADDR_W'(rd_region(sym_rd) + 'h2000);
        issue_read(sym_rd, cmd);
        cmd.addr = AXI_ADDR_W'(wr_region(int'(WID_BS)) + 'h3000);
        issue_write(int'(WID_BS), cmd, 1'b0);
        cmd.addr = AXI_ADDR_W'(wr_region(int'(WID_SYM)) + 'h4000);
        issue_write(int'(WID_SYM), cmd, 1'b0);
        while (rd_expect[stg_rd].size() != 0 || rd_expect[sym_rd].size() != 0) step();
        wait_idle(5000);
        // One pulse a beat with an error response on R, one a burst on B
        if (rd_err_count[RID_STG] != 16 || rd_err_count[RID_SYM] != 16)
          note_error(
              $sformatf(
              "read errors %0d on stg, %0d on sym", rd_err_count[RID_STG], rd_err_count[RID_SYM]));
        if (wr_err_count[WID_BS] != 1 || wr_err_count[WID_SYM] != 1)
          note_error(
              $sformatf(
              "write errors %0d on bs, %0d on sym", wr_err_count[WID_BS], wr_err_count[WID_SYM]));
        for (int id = 0; id < 16; id++) begin
          if (id != int'(RID_STG) && id != int'(RID_SYM) && rd_err_count[id] != 0)
            note_error($sformatf("read error on ID %0d", id));
          if (id != int'(WID_BS) && id != int'(WID_SYM) && wr_err_count[id] != 0)
            note_error($sformatf("write error on ID %0d", id));
        end
        // The engine still works afterwards
        expect_mem.delete();
        u_memory.clear_errors();
        traffic(2, 2);
        wait_reads(2);
        wait_idle(20000);
        check_written();
      end

      "stop", "stop_slow": begin
        int unsigned waited;
        if (test_case == "stop") begin
          u_memory.set_latency(20, 200, 20, 200);
          u_memory.set_backpressure(20, 20, 20, 20, 20);
        end else begin
          // Latency close to the largest for which the bound holds
          u_memory.set_latency(2400, 2400, 2400, 2400);
        end
        traffic_done = 1'b0;
        fork
          begin
            traffic(50, 50);
            traffic_done = 1'b1;
          end
          begin
            step(test_case == "stop" ? $urandom_range(1500, 800) : $urandom_range(3400, 2600));
            stop <= 1'b1;
            clients_run = 1'b0;
            $display("stop: %0d reads and %0d writes open at the stop", u_memory.rd_outstanding,
                     u_memory.wr_outstanding);
            step();
            stop <= 1'b0;
          end
        join_any
        waited = 1;
        while (!idle) begin
          step();
          waited++;
          if (waited > 2 * STOP_BOUND) fail("no idle after stop");
        end
        $display("stop: idle %0d cycles after the stop", waited);
        if (waited > STOP_BOUND) note_error($sformatf("idle %0d cycles after the stop", waited));
        if (u_memory.rd_outstanding != 0 || u_memory.wr_outstanding != 0)
          note_error("transactions outstanding at idle");
        while (!traffic_done) step();
        // Fresh traffic after the stop
        clear_clients();
        clients_run = 1'b1;
        expect_mem.delete();
        u_memory.set_backpressure(0, 0, 0, 0, 0);
        u_memory.set_latency(4, 20, 4, 20);
        traffic(3, 3);
        wait_reads(3);
        wait_idle(20000);
        check_written();
      end

      "reset": begin
        wv_dma_cmd_t cmd;
        u_memory.set_latency(20, 100, 20, 100);
        traffic_done = 1'b0;
        fork
          begin
            traffic(50, 50);
            traffic_done = 1'b1;
          end
          begin
            step($urandom_range(1200, 600));
            clients_run = 1'b0;
            rst_n <= 1'b0;
          end
        join_any
        while (!traffic_done) step();
        clear_clients();
        // No port takes a transfer while in reset
        rd_cmd_valid[RID_SYM] <= 1'b1;
        wr_cmd_valid[WID_SYM] <= 1'b1;
        wr_valid[WID_SYM] <= 1'b1;
        rec_valid <= 1'b1;
        repeat (3) begin
          @(negedge clk);
          for (int c = 1; c < RD_CLIENTS; c++)
          if (rd_cmd_ready[c] || rd_valid[c]) note_error("read port active in reset");
          for (int c = 1; c < WR_CLIENTS; c++)
          if (wr_cmd_ready[c] || wr_ready[c]) note_error("write port ready in reset");
          if (rec_ready || ie_valid || md_valid) note_error("recon or source port active in reset");
          step();
        end
        clear_clients();
        rec_valid <= 1'b0;
        clients_run = 1'b1;
        expect_mem.delete();
        if (axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready)
          note_error("AXI active in reset");
        // A command and write data presented in the first cycle after reset
        fill_random(rd_region(int'(RID_SYM)), 4096);
        cmd.addr = AXI_ADDR_W'(rd_region(int'(RID_SYM)) + 'hf80);
        cmd.beats = 20;
        rd_cmds_done[RID_SYM] = 0;
        rst_n <= 1'b1;
        fork
          issue_read(int'(RID_SYM), cmd);
          begin
            wv_dma_cmd_t wcmd;
            wcmd.addr  = AXI_ADDR_W'(wr_region(int'(WID_BS)) + 'h1fc0);
            wcmd.beats = 9;
            issue_write(int'(WID_BS), wcmd, 1'b1);
          end
        join
        while (rd_cmds_done[RID_SYM] == 0) step();
        wait_idle(5000);
        check_written();
      end

      "rate": begin
        // R and W together, both close to one beat a cycle
        u_memory.set_latency(16, 24, 16, 24);
        ready_pct = 100;
        max_beats = 256;
        fork
          traffic(6, 8);
          begin
            step(500);
            rate_window = 1'b1;
            step(2000);
            rate_window = 1'b0;
          end
        join
        wait_reads(6);
        wait_idle(20000);
        check_written();
        $display("rate: %0d R and %0d W beats in %0d cycles", rate_r, rate_w, rate_cycles);
        if (rate_r * 10 < rate_cycles * 9 || rate_w * 10 < rate_cycles * 9)
          note_error("beat rate below 0.9 a cycle");
      end

      "files": begin
        // Backdoor file round trip, then a DMA read of the loaded copy
        string           outdir;
        string           name;
        wv_dma_cmd_t     cmd;
        longint unsigned source;
        longint unsigned copy;
        byte unsigned    bytes  [];
        if (!$value$plusargs("outdir=%s", outdir)) fail("no +outdir for the dump file");
        name   = {outdir, "/mem_dump.hex"};
        source = rd_region(int'(RID_SYM));
        copy   = source + 64'h3f00;
        bytes  = new[1000];
        foreach (bytes[i]) bytes[i] = 8'($urandom);
        u_memory.write_bytes(source, bytes);
        u_memory.dump_file(name, source, 1000);
        u_memory.load_file(name, copy);
        foreach (bytes[i]) begin
          if (u_memory.read_byte(copy + i) !== bytes[i])
            note_error(
                $sformatf(
                "loaded byte %0d is %h, expected %h", i, u_memory.read_byte(copy + i), bytes[i]));
        end
        cmd.addr = AXI_ADDR_W'(copy);
        cmd.beats = 62;
        rd_cmds_done[RID_SYM] = 0;
        issue_read(int'(RID_SYM), cmd);
        while (rd_cmds_done[RID_SYM] == 0) step();
      end

      "src642": begin
        u_memory.set_latency(4, 40, 2, 10);
        u_memory.set_backpressure(20, 20, 0, 0, 0);
        run_source(642, 358, 704);
      end

      "src64": begin
        u_memory.set_latency(4, 40, 2, 10);
        u_memory.set_backpressure(20, 20, 0, 0, 0);
        run_source(64, 64, 80);
        run_source(64, 64, 64);
      end

      "stop_src": begin
        // Stop in the middle of a source fetch, then fetch another frame
        int unsigned waited;
        u_memory.set_latency(20, 120, 2, 10);
        frame_width  = 642;
        frame_height = 358;
        frame_stride = 704;
        base_cfg();
        pipe_start <= 1'b1;
        step();
        pipe_start <= 1'b0;
        fork
          begin
            fork
              bank_consumer(1'b0, 60);
              bank_consumer(1'b1, 60);
            join
          end
          step($urandom_range(4000, 2000));
        join_any
        disable fork;
        ie_en <= 1'b0;
        md_en <= 1'b0;
        ie_done <= 1'b0;
        md_done <= 1'b0;
        stop <= 1'b1;
        step();
        stop <= 1'b0;
        waited = 1;
        while (!idle) begin
          step();
          if (++waited > STOP_BOUND) fail("no idle after stop");
        end
        if (ie_valid || md_valid) note_error("source bank held after stop");
        $display("stop: idle %0d cycles after the stop, %0d SBs taken by E", waited, ie_sbs);
        run_source(64, 64, 80);
      end

      "recon": begin
        u_memory.set_latency(4, 40, 4, 40);
        u_memory.set_backpressure(20, 0, 20, 20, 20);
        ready_pct = 90;
        run_recon();
      end

      "short_wr": begin
        // No wait states, then WREADY stalls, then AWREADY and WREADY stalls
        for (int c = 1; c < WR_CLIENTS; c++) wr_next[c] = wr_region(c);
        u_memory.set_latency(2, 10, 2, 8);
        for (int phase = 0; phase < 3; phase++) begin
          int unsigned singles;
          int unsigned doubles;
          singles = aw_onto_idle[0];
          doubles = aw_onto_idle[1];
          u_memory.set_backpressure(0, 0, (phase == 2) ? 70 : 0, (phase > 0) ? 30 : 0, 0);
          ready_pct = 100;
          lone_writes(int'(WID_BS), 12);
          lone_writes(int'(WID_MVF), 12);
          ready_pct = 60;
          lone_writes(int'(WID_SYM), 12);
          lone_writes(int'(WID_STG), 12);
          ready_pct = 100;
          short_writers(25);
          ready_pct = 70;
          short_writers(25);
          wait_idle(5000);
          check_written();
          singles = aw_onto_idle[0] - singles;
          doubles = aw_onto_idle[1] - doubles;
          $display("short_wr: phase %0d, %0d one-beat and %0d two-beat AWs onto an empty W", phase,
                   singles, doubles);
          if (phase < 2 && (singles < 8 || doubles < 8))
            note_error("too few short AWs onto an empty W");
        end
        $display("short_wr: W up to %0d beats ahead of AW", w_lead_max);
        if (w_lead_max == 0) note_error("W never ahead of AW");
      end

      default: fail({"unknown case ", test_case});
    endcase

    step(5);
    if (u_memory.protocol_errors != 0) note_error("AXI protocol errors in the memory model");
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("TEST PASSED");
    $finish;
  end

endmodule : tb_mem
