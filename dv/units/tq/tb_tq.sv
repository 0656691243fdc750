// =============================================================================
// tb_tq.sv : transform unit testbench against the C reference
// =============================================================================

module tb_tq;

  import wv_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  import "DPI-C" function void tq_ref_set(
    input int index,
    input int src,
    input int pred
  );
  import "DPI-C" function void tq_ref_set_level(
    input int index,
    input int level
  );
  import "DPI-C" function void tq_ref_encode(
    input int size,
    input int kind,
    input int qindex
  );
  import "DPI-C" function void tq_ref_decode(
    input int size,
    input int kind,
    input int qindex
  );
  import "DPI-C" function int tq_ref_level(input int index);
  import "DPI-C" function int tq_ref_recon(input int index);
  import "DPI-C" function int tq_ref_eob();
  import "DPI-C" function longint tq_ref_sse();
  import "DPI-C" function int tq_ref_scan_pos(
    input int size,
    input int kind,
    input int raster
  );
  import "DPI-C" function int tq_ref_dc_q(input int qindex);
  import "DPI-C" function int tq_ref_ac_q(input int qindex);

  // Rate of a block under the default context, from the encoder model
  import "DPI-C" function int wv_model_txb_rate(
    input int      tx_size,
    input int      tx_type,
    input int      plane,
    input int      nz_ctx,
    input int      is_inter,
    input shortint levels  [1024]
  );

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  typedef struct {
    int     size;
    int     kind;
    int     qindex;
    int     tag;
    int     src[1024];
    int     pred[1024];
    int     level[1024];
    int     recon[1024];
    int     eob;
    longint sse;
    int     chroma;
    int     nz_ctx;
    int     is_inter;
    int     rate;
    int     dut_level[1024];
    int     dut_recon[1024];
  } block_t;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic                                  clk;
  logic                                  rst_n;
  logic                                  stop;
  logic                                  req_valid;
  logic                                  req_ready;
  wv_tq_req_t                            req;
  logic                                  beat_valid;
  logic                                  beat_ready;
  logic       [TQ_LANES-1:0][       7:0] src;
  logic       [TQ_LANES-1:0][       7:0] pred;
  logic                                  rec_valid;
  logic                                  rec_ready;
  logic       [TQ_LANES-1:0][       7:0] rec;
  logic                                  coef_valid;
  logic                                  coef_ready;
  logic       [TQ_LANES-1:0][COEF_W-1:0] coef;
  logic                                  rsp_valid;
  logic                                  rsp_ready;
  wv_tq_rsp_t                            rsp;
  logic                                  cost_en;
  logic       [         6:0]             cost_addr;
  logic       [      1187:0]             cost_data;

  initial clk = 1'b0;
  always #5 clk = !clk;

  wv_tq u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .fctl_tq_stop_i       (stop),
      .fctl_tq_frame_start_i(1'b0),
      .md_tq_req_valid_i    (req_valid),
      .tq_md_req_ready_o    (req_ready),
      .md_tq_req_i          (req),
      .md_tq_beat_valid_i   (beat_valid),
      .tq_md_beat_ready_o   (beat_ready),
      .md_tq_src_i          (src),
      .md_tq_pred_i         (pred),
      .tq_md_rec_valid_o    (rec_valid),
      .md_tq_rec_ready_i    (rec_ready),
      .tq_md_rec_o          (rec),
      .tq_md_coef_valid_o   (coef_valid),
      .md_tq_coef_ready_i   (coef_ready),
      .tq_md_coef_o         (coef),
      .tq_md_rsp_valid_o    (rsp_valid),
      .md_tq_rsp_ready_i    (rsp_ready),
      .tq_md_rsp_o          (rsp),
      .tq_prob_cost_en_o    (cost_en),
      .tq_prob_cost_addr_o  (cost_addr),
      .prob_tq_cost_i       (cost_data)
  );

  // ===========================================================================
  // Cost tables of the default context
  // ===========================================================================
  // The tables keep their own reset, so a reset of the unit leaves them built.
  logic         cost_rst_n;
  logic         rom_en;
  logic [  6:0] rom_addr;
  logic [127:0] rom_data;
  logic         load_we;
  logic [  6:0] load_word;
  logic         load_done;
  logic         build_done;
  logic         tables_built;

  wv_prob_default_rom u_rom (
      .clk_i (clk),
      .en_i  (rom_en),
      .addr_i(rom_addr),
      .data_o(rom_data)
  );

  wv_prob_cost u_cost (
      .clk_i         (clk),
      .rst_ni        (cost_rst_n),
      .stop_i        (1'b0),
      .setup_i       (1'b0),
      .frame_intra_i (1'b1),
      .load_we_i     (load_we),
      .load_word_i   (load_word),
      .load_data_i   (rom_data),
      .load_done_i   (load_done),
      .build_done_o  (build_done),
      .md_cost_en_i  (1'b0),
      .md_cost_addr_i('0),
      .md_cost_o     (),
      .ie_cost_en_i  (1'b0),
      .ie_cost_addr_i('0),
      .ie_cost_o     (),
      .tq_cost_en_i  (cost_en),
      .tq_cost_addr_i(cost_addr),
      .tq_cost_o     (cost_data)
  );

  task automatic build_tables();
    cost_rst_n = 1'b0;
    rom_en     = 1'b0;
    load_we    = 1'b0;
    load_done  = 1'b0;
    rom_addr   = '0;
    load_word  = '0;
    repeat (2) @(posedge clk);
    cost_rst_n <= 1'b1;
    @(posedge clk);
    for (int word = 0; word <= 128; word++) begin
      rom_en    <= (word < 128);
      rom_addr  <= 7'(word);
      load_we   <= (word > 0);
      load_word <= 7'(word - 1);
      @(posedge clk);
    end
    rom_en    <= 1'b0;
    load_we   <= 1'b0;
    load_done <= 1'b1;
    @(posedge clk);
    load_done <= 1'b0;
    while (!build_done) @(posedge clk);
    tables_built = 1'b1;
  endtask

  // ===========================================================================
  // Test state
  // ===========================================================================
  string  test_case;
  int     errors;
  int     ready_percent;
  int     valid_percent;
  longint cycle;
  block_t blocks        [$];
  int     req_index;
  int     beat_index;
  int     coef_block;
  int     coef_beat;
  int     rec_block;
  int     rec_beat;
  int     rsp_block;
  longint req_cycle     [$];
  longint rsp_cycle     [$];
  bit     checking;
  int     rates_checked;
  int     rates_nonzero;
  bit     fixed_slice;

  function automatic int beats_of(int size);
    return size == 0 ? 1 : size == 1 ? 2 : size == 2 ? 8 : 32;
  endfunction

  function automatic int points_of(int size);
    return 4 << size;
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $display("ERROR: %s", text);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic void make_block(int size, int kind, int qindex, int pattern);
    block_t block;
    int n_pts;
    n_pts        = points_of(size);
    block.size   = size;
    block.kind   = kind;
    block.qindex = qindex;
    block.tag    = blocks.size() % 256;
    for (int i = 0; i < 1024; i++) begin
      int row;
      int col;
      row = i / n_pts;
      col = i % n_pts;
      case (pattern)
        0: begin
          block.src[i]  = $urandom_range(255);
          block.pred[i] = $urandom_range(255);
        end
        1: begin
          block.pred[i] = $urandom_range(255);
          block.src[i]  = block.pred[i] + $urandom_range(40) - 20;
          if (block.src[i] < 0) block.src[i] = 0;
          if (block.src[i] > 255) block.src[i] = 255;
        end
        2: begin
          block.src[i]  = 255;
          block.pred[i] = 0;
        end
        3: begin
          block.src[i]  = 0;
          block.pred[i] = 255;
        end
        4: begin
          block.src[i]  = ((row + col) % 2 == 1) ? 255 : 0;
          block.pred[i] = 0;
        end
        5: begin
          block.src[i]  = ((row + col) % 2 == 1) ? 0 : 255;
          block.pred[i] = 128;
        end
        default: begin
          block.src[i]  = (row * 7 + col * 3) % 256;
          block.pred[i] = (row * 5) % 256;
        end
      endcase
      if (i >= n_pts * n_pts) begin
        block.src[i]  = 0;
        block.pred[i] = 0;
      end
    end

    for (int i = 0; i < n_pts * n_pts; i++) tq_ref_set(i, block.src[i], block.pred[i]);
    tq_ref_encode(size, kind, qindex);
    for (int i = 0; i < n_pts * n_pts; i++) begin
      block.level[i] = tq_ref_level(i);
      block.recon[i] = tq_ref_recon(i);
    end
    block.eob = tq_ref_eob();
    block.sse = tq_ref_sse();
    begin
      shortint levels[1024];
      for (int i = 0; i < 1024; i++)
      levels[i] = (i < n_pts * n_pts) ? shortint'(block.level[i]) : 0;
      block.chroma = fixed_slice ? 0 : $urandom_range(1);
      block.nz_ctx = $urandom_range(2);
      block.is_inter = fixed_slice ? 0 : $urandom_range(1);
      block.rate =
          wv_model_txb_rate(size, kind, block.chroma, block.nz_ctx, block.is_inter, levels);
      if (block.rate < 0) fail("model refused the block");
    end
    blocks.push_back(block);
  endfunction

  // Requests
  always @(posedge clk) begin
    if (!rst_n || stop) begin
      req_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        req_cycle.push_back(cycle);
        req_index++;
      end
      if (!(req_valid && !req_ready)) begin
        if (req_index < blocks.size() && $urandom_range(99) < valid_percent) begin
          req_valid      <= 1'b1;
          req.tx_size    <= wv_tx_size_e'(blocks[req_index].size);
          req.tx_type    <= wv_tx_type_e'(blocks[req_index].kind);
          req.chroma     <= 1'(blocks[req_index].chroma);
          req.nz_ctx     <= 2'(blocks[req_index].nz_ctx);
          req.is_inter   <= 1'(blocks[req_index].is_inter);
          req.qindex     <= 8'(blocks[req_index].qindex);
          req.final_pass <= 1'b0;
          req.tag        <= 8'(blocks[req_index].tag);
        end else begin
          req_valid <= 1'b0;
        end
      end
    end
  end

  // Beats
  int beat_in_block;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      beat_valid <= 1'b0;
      beat_in_block = 0;
    end else begin
      if (beat_valid && beat_ready) begin
        if (beat_in_block == beats_of(blocks[beat_index].size) - 1) begin
          beat_in_block = 0;
          beat_index++;
        end else begin
          beat_in_block++;
        end
      end
      if (!(beat_valid && !beat_ready)) begin
        if (beat_index < blocks.size() && $urandom_range(99) < valid_percent) begin
          beat_valid <= 1'b1;
          for (int lane = 0; lane < 32; lane++) begin
            int i;
            i = beat_in_block * 32 + lane;
            if (blocks[beat_index].size == 0 && lane >= 16) begin
              src[lane]  <= 8'($urandom_range(255));
              pred[lane] <= 8'($urandom_range(255));
            end else begin
              src[lane]  <= 8'(blocks[beat_index].src[i]);
              pred[lane] <= 8'(blocks[beat_index].pred[i]);
            end
          end
        end else begin
          beat_valid <= 1'b0;
        end
      end
    end
  end

  // Output readies
  always @(posedge clk) begin
    rec_ready  <= $urandom_range(99) < ready_percent;
    coef_ready <= $urandom_range(99) < ready_percent;
    rsp_ready  <= $urandom_range(99) < ready_percent;
  end

  // ===========================================================================
  // Checkers
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && !stop) begin
      if (coef_valid && coef_ready) begin
        if (coef_block >= blocks.size()) begin
          fail("level beat without a block");
        end else begin
          for (int lane = 0; lane < 32; lane++) begin
            int i;
            int got;
            i   = coef_beat * 32 + lane;
            got = int'($signed(coef[lane]));
            if (blocks[coef_block].size == 0 && lane >= 16) begin
              if (got != 0) fail($sformatf("block %0d level lane %0d not zero", coef_block, lane));
            end else begin
              blocks[coef_block].dut_level[i] = got;
              if (checking && got != blocks[coef_block].level[i]) begin
                fail($sformatf(
                     "block %0d size %0d type %0d q %0d level[%0d] %0d, expected %0d",
                     coef_block,
                     blocks[coef_block].size,
                     blocks[coef_block].kind,
                     blocks[coef_block].qindex,
                     i,
                     got,
                     blocks[coef_block].level[i]
                     ));
              end
            end
          end
          if (coef_beat == beats_of(blocks[coef_block].size) - 1) begin
            coef_beat = 0;
            coef_block++;
          end else begin
            coef_beat++;
          end
        end
      end

      if (rec_valid && rec_ready) begin
        if (rec_block >= blocks.size()) begin
          fail("recon beat without a block");
        end else begin
          for (int lane = 0; lane < 32; lane++) begin
            int i;
            int got;
            i   = rec_beat * 32 + lane;
            got = int'(rec[lane]);
            if (blocks[rec_block].size == 0 && lane >= 16) begin
              if (got != 0) fail($sformatf("block %0d recon lane %0d not zero", rec_block, lane));
            end else begin
              blocks[rec_block].dut_recon[i] = got;
              if (checking && got != blocks[rec_block].recon[i]) begin
                fail($sformatf(
                     "block %0d size %0d type %0d q %0d recon[%0d] %0d, expected %0d",
                     rec_block,
                     blocks[rec_block].size,
                     blocks[rec_block].kind,
                     blocks[rec_block].qindex,
                     i,
                     got,
                     blocks[rec_block].recon[i]
                     ));
              end
            end
          end
          if (rec_beat == beats_of(blocks[rec_block].size) - 1) begin
            rec_beat = 0;
            rec_block++;
          end else begin
            rec_beat++;
          end
        end
      end

      if (rsp_valid && rsp_ready) begin
        if (rsp_block >= blocks.size()) begin
          fail("result without a block");
        end else begin
          rsp_cycle.push_back(cycle);
          if (checking && (int'(rsp.tag) != blocks[rsp_block].tag ||
                           int'(rsp.eob) != blocks[rsp_block].eob ||
                           longint'(rsp.sse) != blocks[rsp_block].sse ||
                           int'(rsp.rate) != blocks[rsp_block].rate)) begin
            fail($sformatf(
                 "block %0d size %0d type %0d result tag %0d eob %0d sse %0d rate %0d, expected %0d %0d %0d %0d",
                 rsp_block,
                 blocks[rsp_block].size,
                 blocks[rsp_block].kind,
                 rsp.tag,
                 rsp.eob,
                 rsp.sse,
                 rsp.rate,
                 blocks[rsp_block].tag,
                 blocks[rsp_block].eob,
                 blocks[rsp_block].sse,
                 blocks[rsp_block].rate
                 ));
          end
          if (checking) begin
            rates_checked++;
            if (blocks[rsp_block].rate != 0) rates_nonzero++;
          end
          rsp_block++;
        end
      end
    end
  end

  // Recon of the unit against the decoder inverse of the unit's own levels
  task automatic round_trip_check();
    for (int b = 0; b < blocks.size(); b++) begin
      int n_pts;
      n_pts = points_of(blocks[b].size);
      for (int i = 0; i < n_pts * n_pts; i++) begin
        tq_ref_set(i, blocks[b].src[i], blocks[b].pred[i]);
        tq_ref_set_level(i, blocks[b].dut_level[i]);
      end
      tq_ref_decode(blocks[b].size, blocks[b].kind, blocks[b].qindex);
      for (int i = 0; i < n_pts * n_pts; i++) begin
        if (tq_ref_recon(i) != blocks[b].dut_recon[i]) begin
          fail($sformatf(
               "round trip block %0d recon[%0d] %0d, decoder gives %0d",
               b,
               i,
               blocks[b].dut_recon[i],
               tq_ref_recon(
                   i
               )
               ));
          break;
        end
      end
    end
  endtask

  // Raster index at a scan position, from the tables the tokenizer reads
  function automatic int scan_raster(int size, int kind, int position);
    case (size)
      0:
      case (kind)
        1:       return int'(wv_scan_pkg::SCAN_4X4_ROW[position]);
        2:       return int'(wv_scan_pkg::SCAN_4X4_COL[position]);
        default: return int'(wv_scan_pkg::SCAN_4X4_DEFAULT[position]);
      endcase
      1:
      case (kind)
        1:       return int'(wv_scan_pkg::SCAN_8X8_ROW[position]);
        2:       return int'(wv_scan_pkg::SCAN_8X8_COL[position]);
        default: return int'(wv_scan_pkg::SCAN_8X8_DEFAULT[position]);
      endcase
      2:
      case (kind)
        1:       return int'(wv_scan_pkg::SCAN_16X16_ROW[position]);
        2:       return int'(wv_scan_pkg::SCAN_16X16_COL[position]);
        default: return int'(wv_scan_pkg::SCAN_16X16_DEFAULT[position]);
      endcase
      default: return int'(wv_scan_pkg::SCAN_32X32_DEFAULT[position]);
    endcase
  endfunction

  // Tables of the unit against the reference's own transcriptions
  task automatic table_check();
    for (int q = 0; q < 256; q++) begin
      if (int'(wv_quant_pkg::dc_q(8'(q))) != tq_ref_dc_q(q)) fail($sformatf("dc_q(%0d)", q));
      if (int'(wv_quant_pkg::ac_q(8'(q))) != tq_ref_ac_q(q)) fail($sformatf("ac_q(%0d)", q));
    end
    for (int size = 0; size < 4; size++) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int raster = 0; raster < points_of(size) * points_of(size); raster++) begin
          int got;
          got = int'(wv_tq_pkg::scan_pos(wv_tx_size_e'(size), wv_tx_type_e'(kind), 10'(raster)));
          if (scan_raster(size, kind, got) != raster) begin
            fail($sformatf(
                 "scan size %0d type %0d position %0d is not raster %0d", size, kind, got, raster));
          end
          if (got != tq_ref_scan_pos(size, kind, raster)) begin
            fail($sformatf(
                 "scan size %0d type %0d raster %0d: %0d, expected %0d",
                 size,
                 kind,
                 raster,
                 got,
                 tq_ref_scan_pos(
                     size, kind, raster
                 )
                 ));
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================
  always @(posedge clk) cycle <= cycle + 1;

  task automatic reset_counters();
    blocks.delete();
    req_cycle.delete();
    rsp_cycle.delete();
    req_index  = 0;
    beat_index = 0;
    coef_block = 0;
    coef_beat  = 0;
    rec_block  = 0;
    rec_beat   = 0;
    rsp_block  = 0;
  endtask

  task automatic wait_done(longint limit);
    longint start;
    start = cycle;
    while (rsp_block < blocks.size() || coef_block < blocks.size() || rec_block < blocks.size()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "watchdog: %0d of %0d results after %0d cycles", rsp_block, blocks.size(), limit));
        break;
      end
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic measure(int size);
    longint first_rsp;
    longint last_rsp;
    longint latency;
    int     count;
    reset_counters();
    valid_percent = 100;
    ready_percent = 100;
    // One slice, as the blocks of one size and plane of a frame use
    fixed_slice   = 1'b1;
    make_block(size, 0, 100, 1);
    wait_done(longint'(WATCHDOG_CYCLES));
    latency = rsp_cycle[0] - req_cycle[0];
    reset_counters();
    count = 32 / beats_of(size) * 16;
    for (int b = 0; b < count; b++) make_block(size, b % 4, 100, 1);
    wait_done(longint'(WATCHDOG_CYCLES));
    first_rsp = rsp_cycle[0];
    last_rsp  = rsp_cycle[count-1];
    $display("PERF size %0dx%0d latency %0d cycles, %0d blocks back to back, %0.1f samples a cycle",
             points_of(size), points_of(size), latency, count, real'((count - 1) * points_of(size
             ) * points_of(size)) / real'(last_rsp - first_rsp));
  endtask

  initial begin
    errors        = 0;
    cycle         = 0;
    checking      = 1'b1;
    ready_percent = 100;
    valid_percent = 100;
    stop          = 1'b0;
    rst_n         = 1'b0;
    req_valid     = 1'b0;
    beat_valid    = 1'b0;
    reset_counters();
    rates_checked = 0;
    rates_nonzero = 0;
    fixed_slice   = 1'b0;
    tables_built  = 1'b0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    build_tables();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_case)
      "random": begin
        ready_percent = 70;
        valid_percent = 80;
        for (int b = 0; b < 48; b++) begin
          make_block($urandom_range(3), $urandom_range(3), $urandom_range(255), $urandom_range(1));
        end
        wait_done(longint'(WATCHDOG_CYCLES));
      end
      "extreme": begin
        ready_percent = 60;
        valid_percent = 90;
        for (int size = 0; size < 4; size++) begin
          for (int pattern = 2; pattern < 7; pattern++) begin
            make_block(size, $urandom_range(3), (pattern % 2 == 0) ? 0 : 255, pattern);
            make_block(size, $urandom_range(3), $urandom_range(255), pattern);
          end
        end
        for (int q = 0; q < 256; q++) make_block(0, $urandom_range(3), q, 0);
        wait_done(longint'(WATCHDOG_CYCLES));
      end
      "mixed": begin
        ready_percent = 50;
        valid_percent = 100;
        for (int b = 0; b < 80; b++) begin
          int size;
          size = ($urandom_range(3) == 0) ? 3 : $urandom_range(2);
          make_block(size, $urandom_range(3), $urandom_range(255), $urandom_range(6));
        end
        wait_done(longint'(WATCHDOG_CYCLES));
      end
      "stop": begin
        // Two stops into traffic with stalled outputs, each followed at once by
        // checked blocks
        ready_percent = 60;
        for (int round = 0; round < 2; round++) begin
          checking = 1'b0;
          reset_counters();
          for (int b = 0; b < 12; b++) make_block($urandom_range(3), 0, 60, 1);
          repeat (100 + $urandom_range(100)) @(posedge clk);
          // Counters are cleared in the stop cycle, while the drivers are idle
          stop <= 1'b1;
          @(posedge clk);
          reset_counters();
          stop <= 1'b0;
          checking = 1'b1;
          for (int b = 0; b < 16; b++) begin
            make_block($urandom_range(3), $urandom_range(3), $urandom_range(255), 1);
          end
          @(posedge clk);
          if (rec_valid || coef_valid || rsp_valid) fail("output valid after stop");
          wait_done(longint'(WATCHDOG_CYCLES));
        end
      end
      "reset": begin
        // Reset into traffic with stalled outputs, then a request offered in
        // the first cycle after the reset ends
        ready_percent = 60;
        checking = 1'b0;
        for (int b = 0; b < 12; b++) make_block($urandom_range(3), 0, 60, 1);
        repeat (100 + $urandom_range(100)) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        reset_counters();
        checking = 1'b1;
        for (int b = 0; b < 16; b++) begin
          make_block($urandom_range(3), $urandom_range(3), $urandom_range(255), 1);
        end
        repeat (3) @(posedge clk);
        if (req_ready || beat_ready) fail("request or beat taken in reset");
        rst_n <= 1'b1;
        wait_done(longint'(WATCHDOG_CYCLES));
      end
      "tables": begin
        table_check();
      end
      "perf": begin
        for (int size = 0; size < 4; size++) measure(size);
      end
      default: fail($sformatf("unknown case %s", test_case));
    endcase

    if (test_case != "perf" && test_case != "tables") round_trip_check();
    $display("case %s: %0d blocks, %0d results, %0d cycles, %0d rates checked (%0d nonzero)",
             test_case, blocks.size(), rsp_block, cycle, rates_checked, rates_nonzero);
    if (test_case != "tables" && rates_checked == 0) fail("no rate checked");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors);
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10 * 4);
    $error("watchdog expired");
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule : tb_tq
