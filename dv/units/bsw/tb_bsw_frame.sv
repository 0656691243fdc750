// =============================================================================
// tb_bsw_frame.sv : writer frames parsed back record for record
// =============================================================================

module tb_bsw_frame;
  import wv_pkg::*;
  import wv_bsw_pkg::*;

  import "DPI-C" function void bsw_ref_cfg(
    input int frame_type,
    input int show_frame,
    input int error_res,
    input int reset_ctx,
    input int refresh_ctx,
    input int frame_parallel,
    input int frame_ctx_idx,
    input int width,
    input int height,
    input int tile_cols_log2,
    input int refresh_flags,
    input int lf_level,
    input int base_q,
    input int seg_enable,
    input int seg_q_low,
    input int seg_q_high
  );
  import "DPI-C" function void bsw_ref_slots(
    input int last,
    input int golden,
    input int altref
  );
  import "DPI-C" function void bsw_ref_keep();
  import "DPI-C" function void bsw_ref_record(
    input int tile,
    input int record
  );
  import "DPI-C" function void bsw_ref_byte(input int value);
  import "DPI-C" function int bsw_ref_check();
  import "DPI-C" function int bsw_ref_updates();
  import "DPI-C" function int bsw_ref_code_classes();
  import "DPI-C" function int bsw_ref_inter_missing();
  import "DPI-C" function int prob_ref_default(input int index);
  import "DPI-C" function void per_set_pre(
    input int index,
    input int value
  );
  import "DPI-C" function void per_set_count(
    input int word,
    input int index,
    input int value
  );
  import "DPI-C" function void per_clear_counts();
  import "DPI-C" function int per_upd_tx(input int size);
  import "DPI-C" function void per_run(
    input int adaptation,
    input int after_key,
    input int inter
  );
  import "DPI-C" function int bsw_ref_write_ivf(input string path);
  import "DPI-C" function int bsw_ref_ffmpeg_flat(
    input string ivf,
    input string yuv,
    input int frames,
    input int value
  );

  localparam longint unsigned SYM_BASE = 64'h1000_0000;
  localparam longint unsigned STG_BASE = 64'h2000_0000;
  localparam longint unsigned OUT_BASE = 64'h3000_0000;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;

  logic clk;
  logic rst_n;
  int unsigned cycles;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Design
  // ===========================================================================
  wv_frame_cfg_t cfg;
  logic stop;
  logic bsw_start;
  logic bsw_done;
  logic [31:0] bsw_bytes;
  logic bsw_overflow;
  logic [MAX_TILE_COLS-1:0][31:0] tile_beats;
  logic prob_setup;
  logic prob_setup_done;
  logic prob_end;
  logic prob_end_done;
  logic [1:0] prob_rd_en;
  logic [1:0][PROB_ADDR_W-1:0] prob_rd_addr;
  logic [1:0][7:0] prob_rd_data;
  logic prob_upd_en;
  logic [PROB_ADDR_W-1:0] prob_upd_addr;
  logic [8:0] prob_upd_data;
  logic [3:0] prob_upd_tx;
  logic cnt_en;
  logic [9:0] cnt_addr;
  logic [119:0] cnt_data;

  logic sym_cmd_valid, sym_cmd_ready, sym_rd_valid, sym_rd_ready;
  wv_dma_cmd_t   sym_cmd;
  wv_dma_rdata_t sym_rd_data;
  logic stgr_cmd_valid, stgr_cmd_ready, stgr_rd_valid, stgr_rd_ready;
  wv_dma_cmd_t   stgr_cmd;
  wv_dma_rdata_t stgr_rd_data;
  logic stgw_cmd_valid, stgw_cmd_ready, stgw_valid, stgw_ready, stgw_idle;
  wv_dma_cmd_t   stgw_cmd;
  wv_dma_wdata_t stgw_data;
  logic bs_cmd_valid, bs_cmd_ready, bs_valid, bs_ready, bs_idle;
  wv_dma_cmd_t bs_cmd;
  wv_dma_wdata_t bs_data;

  // Count store stand-in, one cycle of read latency
  logic [119:0] count_mem[1024];

  always @(posedge clk) begin
    if (cnt_en) cnt_data <= count_mem[cnt_addr];
  end

  logic [SEGMENTS-2:0][7:0] seg_tree;

  wv_prob u_prob (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .fctl_prob_stop_i      (stop),
      .fctl_prob_setup_i     (prob_setup),
      .fctl_prob_enc_cfg_i   (cfg),
      .prob_fctl_setup_done_o(prob_setup_done),
      .fctl_prob_end_i       (prob_end),
      .prob_fctl_end_done_o  (prob_end_done),
      .fctl_prob_commit_i    (1'b0),
      .fctl_prob_commit_cfg_i(cfg),
      .fctl_prob_discard_i   (1'b0),
      .prob_tok_cnt_en_o     (cnt_en),
      .prob_tok_cnt_addr_o   (cnt_addr),
      .tok_prob_cnt_data_i   (cnt_data),
      .bsw_prob_rd_en_i      (prob_rd_en),
      .bsw_prob_rd_addr_i    (prob_rd_addr),
      .prob_bsw_rd_data_o    (prob_rd_data),
      .bsw_prob_upd_en_i     (prob_upd_en),
      .bsw_prob_upd_addr_i   (prob_upd_addr),
      .prob_bsw_upd_data_o   (prob_upd_data),
      .prob_bsw_upd_tx_o     (prob_upd_tx),
      .md_prob_cost_en_i     (1'b0),
      .md_prob_cost_addr_i   ('0),
      .prob_md_cost_o        (),
      .ie_prob_cost_en_i     (1'b0),
      .ie_prob_cost_addr_i   ('0),
      .prob_ie_cost_o        (),
      .tq_prob_cost_en_i     (1'b0),
      .tq_prob_cost_addr_i   ('0),
      .prob_tq_cost_o        (),
      .md_prob_seg_count_i   ('0),
      .prob_bsw_seg_tree_o   (seg_tree)
  );

  wv_bsw u_bsw (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .fctl_bsw_stop_i           (stop),
      .fctl_bsw_start_i          (bsw_start),
      .fctl_bsw_wr_cfg_i         (cfg),
      .bsw_fctl_done_o           (bsw_done),
      .bsw_fctl_bytes_o          (bsw_bytes),
      .bsw_fctl_overflow_o       (bsw_overflow),
      .tok_bsw_tile_beats_i      (tile_beats),
      .bsw_prob_rd_en_o          (prob_rd_en),
      .bsw_prob_rd_addr_o        (prob_rd_addr),
      .prob_bsw_rd_data_i        (prob_rd_data),
      .bsw_prob_upd_en_o         (prob_upd_en),
      .bsw_prob_upd_addr_o       (prob_upd_addr),
      .prob_bsw_upd_data_i       (prob_upd_data),
      .prob_bsw_upd_tx_i         (prob_upd_tx),
      .prob_bsw_seg_tree_i       (seg_tree),
      .bsw_mem_sym_rd_cmd_valid_o(sym_cmd_valid),
      .mem_bsw_sym_rd_cmd_ready_i(sym_cmd_ready),
      .bsw_mem_sym_rd_cmd_o      (sym_cmd),
      .mem_bsw_sym_rd_valid_i    (sym_rd_valid),
      .bsw_mem_sym_rd_ready_o    (sym_rd_ready),
      .mem_bsw_sym_rd_data_i     (sym_rd_data),
      .bsw_mem_stg_rd_cmd_valid_o(stgr_cmd_valid),
      .mem_bsw_stg_rd_cmd_ready_i(stgr_cmd_ready),
      .bsw_mem_stg_rd_cmd_o      (stgr_cmd),
      .mem_bsw_stg_rd_valid_i    (stgr_rd_valid),
      .bsw_mem_stg_rd_ready_o    (stgr_rd_ready),
      .mem_bsw_stg_rd_data_i     (stgr_rd_data),
      .bsw_mem_stg_wr_cmd_valid_o(stgw_cmd_valid),
      .mem_bsw_stg_wr_cmd_ready_i(stgw_cmd_ready),
      .bsw_mem_stg_wr_cmd_o      (stgw_cmd),
      .bsw_mem_stg_wr_valid_o    (stgw_valid),
      .mem_bsw_stg_wr_ready_i    (stgw_ready),
      .bsw_mem_stg_wr_data_o     (stgw_data),
      .mem_bsw_stg_wr_idle_i     (stgw_idle),
      .bsw_mem_bs_wr_cmd_valid_o (bs_cmd_valid),
      .mem_bsw_bs_wr_cmd_ready_i (bs_cmd_ready),
      .bsw_mem_bs_wr_cmd_o       (bs_cmd),
      .bsw_mem_bs_wr_valid_o     (bs_valid),
      .mem_bsw_bs_wr_ready_i     (bs_ready),
      .bsw_mem_bs_wr_data_o      (bs_data),
      .mem_bsw_bs_wr_idle_i      (bs_idle)
  );

  // ===========================================================================
  // Memory stand-in: writes land at their B response, which comes late
  // ===========================================================================
  byte unsigned mem[longint unsigned];
  int unsigned ready_percent;

  // Bins of coder 1 from its expander, the coder that takes tile 0
  int unsigned exp_bins;
  longint unsigned exp_first;
  longint unsigned exp_last;

  always @(posedge clk) begin
    if (bsw_start) begin
      exp_bins  <= 0;
      exp_first <= 0;
      exp_last  <= 0;
    end else if (u_bsw.exp_cmd_valid[1] && u_bsw.exp_cmd_ready[1]) begin
      exp_bins <= exp_bins + 1;
      if (exp_bins == 0) exp_first <= cycles;
      exp_last <= cycles;
    end
  end

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
  } cmd_t;

  typedef struct {
    longint unsigned addr;
    logic [127:0] data;
    logic [15:0] strb;
    int unsigned due;
  } pending_t;

  cmd_t sym_q[$];
  cmd_t stgr_q[$];
  cmd_t stgw_q[$];
  cmd_t bs_q[$];
  pending_t stg_pend[$];
  pending_t bs_pend[$];
  int unsigned sym_beat;
  int unsigned stgr_beat;
  int unsigned stgw_beat;
  int unsigned bs_beat;

  function automatic logic [127:0] read_beat(input longint unsigned addr);
    logic [127:0] data;
    for (int i = 0; i < 16; i++) begin
      data[i*8+:8] = mem.exists(addr + i) ? mem[addr+i] : 8'hEE;
    end
    return data;
  endfunction

  // Handshake inputs change on the falling edge
  always @(negedge clk) begin
    sym_cmd_ready  = ($urandom_range(99) < ready_percent);
    stgr_cmd_ready = ($urandom_range(99) < ready_percent);
    stgw_cmd_ready = ($urandom_range(99) < ready_percent);
    bs_cmd_ready   = ($urandom_range(99) < ready_percent);
    stgw_ready     = (stgw_q.size() != 0) && ($urandom_range(99) < ready_percent);
    bs_ready       = (bs_q.size() != 0) && ($urandom_range(99) < ready_percent);
    sym_rd_valid   = (sym_q.size() != 0) && ($urandom_range(99) < ready_percent);
    stgr_rd_valid  = (stgr_q.size() != 0) && ($urandom_range(99) < ready_percent);
    if (sym_q.size() != 0) begin
      sym_rd_data.data = read_beat(sym_q[0].addr + 16 * sym_beat);
      sym_rd_data.last = (sym_beat + 1 == sym_q[0].beats);
    end
    if (stgr_q.size() != 0) begin
      stgr_rd_data.data = read_beat(stgr_q[0].addr + 16 * stgr_beat);
      stgr_rd_data.last = (stgr_beat + 1 == stgr_q[0].beats);
    end
    stgw_idle = (stgw_q.size() == 0) && (stg_pend.size() == 0);
    bs_idle   = (bs_q.size() == 0) && (bs_pend.size() == 0);
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $error("watchdog");
      $finish;
    end
    // The memory engine drops the traffic of a stopped unit
    if (rst_n && stop) begin
      sym_q.delete();
      stgr_q.delete();
      stgw_q.delete();
      bs_q.delete();
      sym_beat  = 0;
      stgr_beat = 0;
      stgw_beat = 0;
      bs_beat   = 0;
    end else if (rst_n) begin
      if (sym_cmd_valid && sym_cmd_ready) sym_q.push_back('{sym_cmd.addr, sym_cmd.beats});
      if (stgr_cmd_valid && stgr_cmd_ready) stgr_q.push_back('{stgr_cmd.addr, stgr_cmd.beats});
      if (stgw_cmd_valid && stgw_cmd_ready) stgw_q.push_back('{stgw_cmd.addr, stgw_cmd.beats});
      if (bs_cmd_valid && bs_cmd_ready) bs_q.push_back('{bs_cmd.addr, bs_cmd.beats});
      if (sym_rd_valid && sym_rd_ready) begin
        sym_beat++;
        if (sym_beat == sym_q[0].beats) begin
          void'(sym_q.pop_front());
          sym_beat = 0;
        end
      end
      if (stgr_rd_valid && stgr_rd_ready) begin
        stgr_beat++;
        if (stgr_beat == stgr_q[0].beats) begin
          void'(stgr_q.pop_front());
          stgr_beat = 0;
        end
      end
      if (stgw_valid && stgw_ready) begin
        if (stgw_data.last != (stgw_beat + 1 == stgw_q[0].beats)) begin
          errors++;
          $display("staging write last flag wrong");
        end
        stg_pend.push_back('{stgw_q[0].addr + 16 * stgw_beat, stgw_data.data, stgw_data.strb,
                           cycles + $urandom_range(60, 5)});
        stgw_beat++;
        if (stgw_beat == stgw_q[0].beats) begin
          void'(stgw_q.pop_front());
          stgw_beat = 0;
        end
      end
      if (bs_valid && bs_ready) begin
        bs_pend.push_back('{bs_q[0].addr + 16 * bs_beat, bs_data.data, bs_data.strb,
                          cycles + $urandom_range(60, 5)});
        bs_beat++;
        if (bs_beat == bs_q[0].beats) begin
          void'(bs_q.pop_front());
          bs_beat = 0;
        end
      end
      while (stg_pend.size() != 0 && stg_pend[0].due <= cycles) begin
        for (int i = 0; i < 16; i++) begin
          if (stg_pend[0].strb[i]) mem[stg_pend[0].addr+i] = stg_pend[0].data[i*8+:8];
        end
        void'(stg_pend.pop_front());
      end
      while (bs_pend.size() != 0 && bs_pend[0].due <= cycles) begin
        for (int i = 0; i < 16; i++) begin
          if (bs_pend[0].strb[i]) mem[bs_pend[0].addr+i] = bs_pend[0].data[i*8+:8];
        end
        void'(bs_pend.pop_front());
      end
    end
  end

  // Progress trace with +trace
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_bsw.u_out.state_q != $past(u_bsw.u_out.state_q))
        $display("%0d out state %0d tile %0d", cycles, u_bsw.u_out.state_q, u_bsw.u_out.tile_q);
      if (u_bsw.coding_q != $past(u_bsw.coding_q))
        $display(
            "%0d coding %b half %b staged %b",
            cycles,
            u_bsw.coding_q,
            u_bsw.half_busy_q,
            u_bsw.tile_staged_q
        );
      if (u_bsw.chdr_active_q != $past(u_bsw.chdr_active_q))
        $display("%0d chdr active %0d", cycles, u_bsw.chdr_active_q);
      if (u_bsw.coder_done != 0) $display("%0d coder done %b", cycles, u_bsw.coder_done);
      if (u_bsw.coder_cmd_valid[0] && u_bsw.coder_cmd_ready[0])
        $display("%0d coder0 cmd %p", cycles, u_bsw.coder_cmd[0]);
      if (u_bsw.chdr_pack_valid)
        $display("%0d chdr write %0d %h", cycles, u_bsw.chdr_waddr_q, u_bsw.chdr_pack_data);
      if (u_bsw.chdr_re) $display("%0d chdr read %0d", cycles, u_bsw.chdr_raddr);
      if (u_bsw.coder_byte_valid[0] && u_bsw.coder_byte_ready[0])
        $display("%0d coder0 byte %h", cycles, u_bsw.coder_byte[0]);
      if (bs_cmd_valid && bs_cmd_ready)
        $display("%0d bs cmd %h %0d", cycles, bs_cmd.addr, bs_cmd.beats);
      if (bs_valid && bs_ready)
        $display(
            "%0d bs beat %h strb %h last %0d", cycles, bs_data.data, bs_data.strb, bs_data.last
        );
      if (prob_setup_done || prob_end_done) $display("%0d prob done", cycles);
      if (u_bsw.u_uhdr.field_q != $past(u_bsw.u_uhdr.field_q))
        $display(
            "%0d uhdr field %0d count %0d", cycles, u_bsw.u_uhdr.field_q, u_bsw.u_uhdr.acc_count_q
        );
    end
  end

  // Cycles on which each coder finished a stream
  int unsigned coder_end[2][$];

  always @(posedge clk) begin
    for (int coder = 0; coder < 2; coder++) begin
      if (rst_n && u_bsw.coder_done[coder]) coder_end[coder].push_back(cycles);
    end
  end

  // ===========================================================================
  // Frame set-up
  // ===========================================================================
  logic [31:0] records[MAX_TILE_COLS][$];

  function automatic logic [31:0] rec(input int kind, input int ctx, input int value);
    return {16'(value), 12'(ctx), 4'(kind)};
  endfunction

  // Superblocks of a flat keyframe: 64x64 NONE, skip, DC luma and chroma
  task automatic flat_tile(input int tile, input int sbs);
    for (int sb = 0; sb < sbs; sb++) begin
      records[tile].push_back(rec(SYM_PARTITION, 0, PARTITION_NONE));
      records[tile].push_back(rec(SYM_SKIP, (sb == 0) ? 0 : 1, 1));
      records[tile].push_back(rec(SYM_KF_Y_MODE, 0, DC_PRED));
      records[tile].push_back(rec(SYM_UV_MODE, DC_PRED, DC_PRED));
    end
  endtask

  // Flat 64x64 intra blocks of an inter frame in one SB row, with the
  // contexts the decoder forms: no row above, a left neighbour after the
  // first SB of the tile
  task automatic flat_inter_tile(input int tile, input int sbs);
    for (int sb = 0; sb < sbs; sb++) begin
      records[tile].push_back(rec(SYM_PARTITION, 0, PARTITION_NONE));
      records[tile].push_back(rec(SYM_SKIP, (sb == 0) ? 0 : 1, 1));
      records[tile].push_back(rec(SYM_INTRA_INTER, (sb == 0) ? 0 : 2, 0));
      records[tile].push_back(rec(SYM_Y_MODE, 3, DC_PRED));
      records[tile].push_back(rec(SYM_UV_MODE, DC_PRED, DC_PRED));
    end
  endtask

  // A vector component of class 0 to 10 in eighth pels, even and nonzero
  function automatic logic [15:0] mv_component(input int mv_class, input bit negative);
    int integer_part;
    int magnitude;
    integer_part = (mv_class == 0) ? $urandom_range(1) : $urandom_range((1 << mv_class) - 1);
    magnitude = ((mv_class == 0) ? 0 : (8 << mv_class)) +
        ((integer_part << 3) | ($urandom_range(3) << 1) | 1) + 1;
    return negative ? 16'(-magnitude) : 16'(magnitude);
  endfunction

  // Records of one inter block: reference, inter mode, and for NEWMV the
  // joint and its components. Without a given class, the class of each
  // component walks through 0 to 10 and the sign flips every eleven.
  int class_cursor[2];

  task automatic inter_block(input int tile, input int mv_class = -1);
    int mode;
    int joint;
    mode = $urandom_range(1) ? 3 : $urandom_range(2);
    records[tile].push_back(rec(SYM_REF_FRAME, {$urandom_range(4), 3'($urandom_range(4))},
                                $urandom_range(3, 1)));
    records[tile].push_back(rec(SYM_INTER_MODE, $urandom_range(6), mode));
    if (mode == 3) begin
      joint = (mv_class >= 0) ? 3 : $urandom_range(3);
      records[tile].push_back(rec(SYM_MV, 0, joint));
      for (int comp = 0; comp < 2; comp++) begin
        if (joint[1-comp] && mv_class >= 0) begin
          records[tile].push_back(rec(SYM_MV, 1 + comp, mv_component(mv_class,
                                                                     1'($urandom_range(1)))));
        end else if (joint[1-comp]) begin
          records[tile].push_back(rec(SYM_MV, 1 + comp, mv_component(
                                      class_cursor[comp] % 11, 1'((class_cursor[comp] / 11) % 2))));
          class_cursor[comp]++;
        end
      end
    end
  endtask

  // Any record sequence the writer can code, with extreme coefficient levels.
  // Inter frames code y modes by size group, intra_inter bins and the records
  // of inter blocks.
  task automatic random_tile(input int tile, input int count, input bit seg);
    bit inter;
    inter = (cfg.frame_type == FRAME_INTER);
    for (int i = 0; i < count; i++) begin
      int pick;
      int ctx;
      bit sign;
      bit no_eob;
      pick   = $urandom_range(99);
      ctx    = $urandom_range(575, 0);
      sign   = 1'($urandom_range(1));
      no_eob = 1'($urandom_range(1));
      if (inter && $urandom_range(99) < 12) inter_block(tile);
      if (pick < 40) begin
        int level;
        level = $urandom_range(99) < 10 ? $urandom_range(16450, 67) :
            $urandom_range(99) < 40 ? $urandom_range(66, 2) : $urandom_range(1, 0);
        records[tile].push_back(rec(SYM_COEF, {sign, no_eob, 10'(ctx)}, level));
      end else if (pick < 50) begin
        records[tile].push_back(rec(SYM_EOB, ctx, 0));
      end else if (pick < 60) begin
        records[tile].push_back(rec(SYM_SKIP, $urandom_range(2), $urandom_range(1)));
      end else if (pick < 70) begin
        // Edge codes carry only the two partitions the decoder can read
        int code;
        int part;
        code = $urandom_range(2);
        part = $urandom_range(3);
        if (code == int'(PART_CODE_HORZ))
          part = $urandom_range(1) ? PARTITION_SPLIT : PARTITION_HORZ;
        if (code == int'(PART_CODE_VERT))
          part = $urandom_range(1) ? PARTITION_SPLIT : PARTITION_VERT;
        records[tile].push_back(rec(SYM_PARTITION, {2'(code), 4'($urandom_range(15))}, part));
      end else if (pick < 75 && inter) begin
        records[tile].push_back(rec(SYM_INTRA_INTER, $urandom_range(3), $urandom_range(1)));
      end else if (pick < 80 && inter) begin
        records[tile].push_back(rec(SYM_Y_MODE, $urandom_range(3), $urandom_range(9)));
      end else if (pick < 80) begin
        records[tile].push_back(rec(SYM_KF_Y_MODE, $urandom_range(99), $urandom_range(9)));
      end else if (pick < 90 || !seg) begin
        records[tile].push_back(rec(SYM_UV_MODE, $urandom_range(9), $urandom_range(9)));
      end else begin
        records[tile].push_back(rec(SYM_SEG_ID, 0, $urandom_range(7)));
      end
    end
  endtask

  // Symbol regions in memory, padded to whole beats
  task automatic load_symbols(input int tiles);
    longint unsigned region;
    region = longint'(cfg.sym_half_size >> cfg.tile_cols_log2);
    tile_beats = '0;
    for (int tile = 0; tile < tiles; tile++) begin
      int count;
      records[tile].push_back(rec(SYM_TILE_END, 0, 0));
      count = records[tile].size();
      while (records[tile].size() % 4 != 0) records[tile].push_back(32'(SYM_PAD));
      for (int i = 0; i < records[tile].size(); i++) begin
        for (int b = 0; b < 4; b++) begin
          mem[SYM_BASE+region*tile+4*i+b] = records[tile][i][b*8+:8];
        end
        if (i < count) bsw_ref_record(tile, int'(records[tile][i]));
      end
      tile_beats[tile] = records[tile].size() / 4;
    end
  endtask

  function automatic void set_cfg(input wv_frame_type_e frame_type, input int width,
                                  input int height, input int tile_log2, input bit seg);
    cfg                = '0;
    cfg.frame_type     = frame_type;
    cfg.show_frame     = (frame_type != FRAME_INTRA_ONLY);
    cfg.error_res      = 1'b0;
    cfg.reset_ctx      = (frame_type == FRAME_INTRA_ONLY) ? 2'd3 : 2'd0;
    cfg.refresh_ctx    = 1'b0;
    cfg.frame_parallel = 1'b1;
    cfg.width          = DIM_W'(width);
    cfg.height         = DIM_W'(height);
    cfg.mi_cols        = MI_COL_W'((width + 7) / 8);
    cfg.mi_rows        = MI_ROW_W'((height + 7) / 8);
    cfg.sb_cols        = (SB_COL_W + 1)'((width + 63) / 64);
    cfg.sb_rows        = (SB_ROW_W + 1)'((height + 63) / 64);
    cfg.tile_cols_log2 = TILE_LOG2_W'(tile_log2);
    cfg.refresh_flags  = 8'h05;
    cfg.ref_slot[0]    = 3'($urandom_range(7));
    cfg.ref_slot[1]    = 3'($urandom_range(7));
    cfg.ref_slot[2]    = 3'($urandom_range(7));
    cfg.base_qindex    = QINDEX_W'($urandom_range(255, 1));
    cfg.lf_level       = LF_LEVEL_W'($urandom_range(63));
    cfg.seg_enable     = seg;
    for (int s = 0; s < SEGMENTS; s++) cfg.seg_qindex[s] = QINDEX_W'($urandom_range(255));
    cfg.out_base      = AXI_ADDR_W'(OUT_BASE);
    cfg.out_size      = 32'h0010_0000;
    cfg.sym_base      = AXI_ADDR_W'(SYM_BASE);
    cfg.sym_half_size = 32'h0010_0000;
    cfg.stg_base      = AXI_ADDR_W'(STG_BASE);
    cfg.stg_size      = 32'h0020_0000;
    bsw_ref_cfg(int'(frame_type), int'(cfg.show_frame), 0, int'(cfg.reset_ctx), 0, 1, 0, width,
                height, tile_log2, 5, int'(cfg.lf_level), int'(cfg.base_qindex), int'(seg), int'({
                cfg.seg_qindex[3], cfg.seg_qindex[2], cfg.seg_qindex[1], cfg.seg_qindex[0]}), int'({
                cfg.seg_qindex[7], cfg.seg_qindex[6], cfg.seg_qindex[5], cfg.seg_qindex[4]}));
    bsw_ref_slots(int'(cfg.ref_slot[0]), int'(cfg.ref_slot[1]), int'(cfg.ref_slot[2]));
    for (int tile = 0; tile < MAX_TILE_COLS; tile++) records[tile].delete();
  endfunction

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Counts of the frame end: none, or random counts, so that the compressed
  // header carries updates. Random counts cover every coefficient and skip
  // context, or one transform size only (only_tx 0 to 3), so that
  // update_probs is set for some sizes alone.
  task automatic set_counts(input bit random, input int only_tx = -1);
    per_clear_counts();
    for (int word = 0; word < 1024; word++) begin
      int fields  [5];
      bit in_size;
      in_size = (only_tx < 0) || (word / 144 == only_tx);
      for (int f = 0; f < 5; f++) fields[f] = 0;
      if (random && in_size && word < 576 && $urandom_range(99) < 60) begin
        for (int f = 0; f < 4; f++)
        fields[f] = $urandom_range(($urandom_range(3) == 0) ? 200000 : 60);
        fields[4] = fields[3] + $urandom_range(400);
      end else if (random && word >= 576 && word < 579) begin
        fields[0] = $urandom_range(5000);
        fields[1] = $urandom_range(5000);
      end else if (random && word >= 579 && word < 673 && $urandom_range(99) < 70) begin
        for (int f = 0; f < 5; f++)
        fields[f] = $urandom_range(($urandom_range(3) == 0) ? 3000 : 40);
      end
      for (int f = 0; f < 5; f++) begin
        count_mem[word][f*24+:24] = 24'(fields[f]);
        per_set_count(word, f, fields[f]);
      end
    end
  endtask

  // Loads the default context into the write-phase working set, runs the
  // frame end on the counts, then writes the frame and parses it back
  task automatic run_frame(input string name);
    int status;
    pulse(prob_setup);
    while (!prob_setup_done) @(negedge clk);
    pulse(prob_end);
    while (!prob_end_done) @(negedge clk);
    for (int index = 0; index < 2048; index++) begin
      per_set_pre(index, (prob_ref_default(index) < 0) ? 0 : prob_ref_default(index));
    end
    per_run(0, 0, int'(cfg.frame_type == FRAME_INTER));
    coder_end[0].delete();
    coder_end[1].delete();
    pulse(bsw_start);
    // The next frame's tokenizer clears its beat counts once its pipeline
    // starts, which can be any time after the start.
    tile_beats = '0;
    while (!bsw_done && !bsw_overflow) @(negedge clk);
    if (bsw_overflow) begin
      errors++;
      $display("%s: unexpected overflow", name);
      return;
    end
    while (bs_pend.size() != 0) @(negedge clk);
    for (int i = 0; i < int'(bsw_bytes); i++) begin
      bsw_ref_byte(int'(mem[OUT_BASE+i]));
    end
    status = bsw_ref_check();
    if (status != 0) begin
      errors++;
      $display("%s: %0d mismatches in %0d bytes", name, status, bsw_bytes);
    end else begin
      $display("%s: %0d bytes parsed back", name, bsw_bytes);
    end
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  initial begin
    int same_cycle;
    int status;
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/bsw";
    cycles = 0;
    errors = 0;
    foreach (count_mem[word]) count_mem[word] = '0;
    per_clear_counts();
    ready_percent = 70;
    rst_n         = 1'b0;
    stop          = 1'b0;
    bsw_start     = 1'b0;
    prob_setup    = 1'b0;
    prob_end      = 1'b0;
    sym_beat      = 0;
    stgr_beat     = 0;
    stgw_beat     = 0;
    bs_beat       = 0;
    cfg           = '0;
    tile_beats    = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Flat keyframe, decoded by ffmpeg to mid-grey
    set_cfg(FRAME_KEY, 128, 64, 0, 1'b0);
    flat_tile(0, 2);
    load_symbols(1);
    run_frame("flat keyframe 128x64");
    if (bsw_ref_write_ivf({outdir, "/flat_kf.ivf"}) != 0) begin
      errors++;
      $display("cannot write %s/flat_kf.ivf", outdir);
    end else begin
      status = bsw_ref_ffmpeg_flat({outdir, "/flat_kf.ivf"}, {outdir, "/flat_kf.yuv"}, 1, 128);
      if (status != 0) begin
        errors++;
        $display("ffmpeg check failed with code %0d", status);
      end else begin
        $display("ffmpeg decodes the flat keyframe to mid-grey");
      end
    end

    // Flat keyframe in two tile columns, also through ffmpeg
    set_cfg(FRAME_KEY, 512, 64, 1, 1'b0);
    flat_tile(0, 4);
    flat_tile(1, 4);
    load_symbols(2);
    run_frame("flat keyframe 512x64, two tiles");
    if (bsw_ref_write_ivf(
            {outdir, "/flat_kf2.ivf"}
        ) != 0 || bsw_ref_ffmpeg_flat(
            {outdir, "/flat_kf2.ivf"}, {outdir, "/flat_kf2.yuv"}, 1, 128
        ) != 0) begin
      errors++;
      $display("ffmpeg check of the two-tile keyframe failed");
    end

    // The same keyframe followed by a flat inter frame of intra blocks, both
    // through ffmpeg, which reads the inter header, the inter groups of the
    // compressed header and the intra_inter and size-group mode bins
    set_cfg(FRAME_KEY, 512, 64, 1, 1'b0);
    flat_tile(0, 4);
    flat_tile(1, 4);
    load_symbols(2);
    run_frame("flat keyframe 512x64 ahead of an inter frame");
    bsw_ref_keep();
    set_cfg(FRAME_INTER, 512, 64, 1, 1'b0);
    flat_inter_tile(0, 4);
    flat_inter_tile(1, 4);
    load_symbols(2);
    run_frame("flat inter frame 512x64, two tiles");
    if (bsw_ref_write_ivf(
            {outdir, "/flat_inter.ivf"}
        ) != 0 || bsw_ref_ffmpeg_flat(
            {outdir, "/flat_inter.ivf"}, {outdir, "/flat_inter.yuv"}, 2, 128
        ) != 0) begin
      errors++;
      $display("ffmpeg check of the keyframe and inter frame failed");
    end else begin
      $display("ffmpeg decodes the keyframe and the flat inter frame to mid-grey");
    end

    // Random records in several header configurations, with counts that
    // give compressed-header updates
    set_counts(1'b1);
    set_cfg(FRAME_KEY, 642, 358, 1, 1'b1);
    random_tile(0, 900, 1'b1);
    random_tile(1, 700, 1'b1);
    load_symbols(2);
    run_frame("random keyframe 642x358, segmentation");

    set_cfg(FRAME_INTRA_ONLY, 1280, 720, 2, 1'b0);
    for (int tile = 0; tile < 4; tile++) random_tile(tile, 300 + 150 * tile, 1'b0);
    load_symbols(4);
    run_frame("random intra-only 1280x720, four tiles");

    // Updates in one transform size only
    set_counts(1'b1, 1);
    set_cfg(FRAME_KEY, 642, 358, 1, 1'b0);
    random_tile(0, 600, 1'b0);
    random_tile(1, 400, 1'b0);
    load_symbols(2);
    run_frame("random keyframe 642x358, updates of 8x8 coefficients only");
    if (per_upd_tx(0) != 0 || per_upd_tx(1) != 1 || per_upd_tx(2) != 0 || per_upd_tx(3) != 0) begin
      errors++;
      $display("the one-size case did not set update_probs for 8x8 alone");
    end
    set_counts(1'b1);

    set_cfg(FRAME_INTER, 2048, 128, 3, 1'b0);
    for (int tile = 0; tile < 8; tile++) random_tile(tile, $urandom_range(400, 20), 1'b0);
    ready_percent = 35;
    load_symbols(8);
    run_frame("random inter header 2048x128, eight tiles, slow memory");
    ready_percent = 70;
    if (bsw_ref_code_classes() != 5'h1f) begin
      errors++;
      $display("update codes of every length were not coded (lengths seen %b)",
               bsw_ref_code_classes());
    end else begin
      $display("%0d compressed-header updates parsed back", bsw_ref_updates());
    end
    set_counts(1'b0);

    // Mode records of long tree paths, which read one probability a bin,
    // must keep the expander near one bin a cycle
    ready_percent = 100;
    set_cfg(FRAME_INTER, 64, 64, 0, 1'b0);
    for (int i = 0; i < 600; i++) begin
      int mode;
      mode = $urandom_range(1) ? D153_PRED + $urandom_range(1) : D135_PRED + $urandom_range(1);
      if ($urandom_range(3) == 0) records[0].push_back(rec(SYM_UV_MODE, $urandom_range(9), mode));
      else records[0].push_back(rec(SYM_Y_MODE, $urandom_range(3), mode));
    end
    load_symbols(1);
    run_frame("inter frame of 600 long mode paths");
    begin
      longint unsigned span;
      span = exp_last - exp_first + 1;
      $display("mode paths: %0d bins in %0d cycles", exp_bins, span);
      if (longint'(exp_bins) * 100 < span * 95) begin
        errors++;
        $display("fewer than 0.95 bins a cycle on mode paths");
      end
    end
    ready_percent = 70;

    // Vector components of the largest classes hold up to 21 probabilities
    // each and must keep the expander near one bin a cycle as well
    ready_percent = 100;
    set_cfg(FRAME_INTER, 64, 64, 0, 1'b0);
    for (int i = 0; i < 150; i++) inter_block(0, 7 + $urandom_range(3));
    load_symbols(1);
    run_frame("inter frame of 150 blocks with vectors of classes 7 to 10");
    begin
      longint unsigned span;
      span = exp_last - exp_first + 1;
      $display("vector records: %0d bins in %0d cycles", exp_bins, span);
      if (longint'(exp_bins) * 100 < span * 95) begin
        errors++;
        $display("fewer than 0.95 bins a cycle on vector records");
      end
    end
    if (bsw_ref_inter_missing() != 0) begin
      errors++;
      $display("%0d inter symbols were never decoded", bsw_ref_inter_missing());
    end
    ready_percent = 70;

    // An output buffer too small for the frame raises overflow, and a stop
    // returns the writer to idle for the next frame
    set_cfg(FRAME_KEY, 642, 358, 1, 1'b0);
    random_tile(0, 500, 1'b0);
    random_tile(1, 500, 1'b0);
    load_symbols(2);
    cfg.out_size = 32'd300;
    pulse(prob_setup);
    while (!prob_setup_done) @(negedge clk);
    pulse(prob_end);
    while (!prob_end_done) @(negedge clk);
    pulse(bsw_start);
    while (!bsw_done && !bsw_overflow) @(negedge clk);
    if (!bsw_overflow) begin
      errors++;
      $display("a 300-byte output buffer did not overflow");
    end else begin
      $display("overflow raised at %0d bytes", bsw_bytes);
    end
    pulse(stop);
    repeat (200) @(negedge clk);
    while (bs_pend.size() != 0 || stg_pend.size() != 0) @(negedge clk);
    set_cfg(FRAME_KEY, 642, 358, 1, 1'b0);
    random_tile(0, 300, 1'b0);
    random_tile(1, 200, 1'b0);
    load_symbols(2);
    run_frame("frame after overflow and stop");

    // Two tile columns whose coders end on the same cycle: tile 0 starts on
    // coder 1 at once and tile 1 on coder 0 after the compressed header, so
    // tile 0 is lengthened until both streams end together
    same_cycle = 0;
    ready_percent = 100;
    for (int extra = 0; extra < 80 && same_cycle == 0; extra++) begin
      set_cfg(FRAME_KEY, 512, 64, 1, 1'b0);
      flat_tile(0, 4);
      for (int i = 0; i < extra; i++) records[0].push_back(rec(SYM_SKIP, 1, 1));
      flat_tile(1, 4);
      load_symbols(2);
      run_frame($sformatf("equal-end search, %0d extra bins", extra));
      if (coder_end[0].size() == 2 && coder_end[1].size() == 1 &&
          coder_end[0][1] == coder_end[1][0]) begin
        same_cycle = 1;
        $display("both coders ended on cycle %0d", coder_end[1][0]);
      end
    end
    ready_percent = 70;
    if (same_cycle == 0) begin
      errors++;
      $display("no run had both coders end on the same cycle");
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $error("frame mismatch");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule : tb_bsw_frame
