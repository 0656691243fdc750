// =============================================================================
// wv_bsw.sv : bitstream writer top
// =============================================================================

module wv_bsw
  import wv_pkg::*;
  import wv_bsw_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               fctl_bsw_stop_i,
    // Frame
    input  logic                                               fctl_bsw_start_i,
    input  wv_frame_cfg_t                                      fctl_bsw_wr_cfg_i,
    output logic                                               bsw_fctl_done_o,
    output logic          [             31:0]                  bsw_fctl_bytes_o,
    output logic                                               bsw_fctl_overflow_o,
    input  logic          [MAX_TILE_COLS-1:0][           31:0] tok_bsw_tile_beats_i,
    // Working probabilities
    output logic          [              1:0]                  bsw_prob_rd_en_o,
    output logic          [              1:0][PROB_ADDR_W-1:0] bsw_prob_rd_addr_o,
    input  logic          [              1:0][            7:0] prob_bsw_rd_data_i,
    output logic                                               bsw_prob_upd_en_o,
    output logic          [  PROB_ADDR_W-1:0]                  bsw_prob_upd_addr_o,
    input  logic          [  UPD_ENTRY_W-1:0]                  prob_bsw_upd_data_i,
    input  logic          [COEF_TX_SIZES-1:0]                  prob_bsw_upd_tx_i,
    input  logic          [     SEGMENTS-2:0][            7:0] prob_bsw_seg_tree_i,
    // Symbol read client
    output logic                                               bsw_mem_sym_rd_cmd_valid_o,
    input  logic                                               mem_bsw_sym_rd_cmd_ready_i,
    output wv_dma_cmd_t                                        bsw_mem_sym_rd_cmd_o,
    input  logic                                               mem_bsw_sym_rd_valid_i,
    output logic                                               bsw_mem_sym_rd_ready_o,
    input  wv_dma_rdata_t                                      mem_bsw_sym_rd_data_i,
    // Staging read client
    output logic                                               bsw_mem_stg_rd_cmd_valid_o,
    input  logic                                               mem_bsw_stg_rd_cmd_ready_i,
    output wv_dma_cmd_t                                        bsw_mem_stg_rd_cmd_o,
    input  logic                                               mem_bsw_stg_rd_valid_i,
    output logic                                               bsw_mem_stg_rd_ready_o,
    input  wv_dma_rdata_t                                      mem_bsw_stg_rd_data_i,
    // Staging write client
    output logic                                               bsw_mem_stg_wr_cmd_valid_o,
    input  logic                                               mem_bsw_stg_wr_cmd_ready_i,
    output wv_dma_cmd_t                                        bsw_mem_stg_wr_cmd_o,
    output logic                                               bsw_mem_stg_wr_valid_o,
    input  logic                                               mem_bsw_stg_wr_ready_i,
    output wv_dma_wdata_t                                      bsw_mem_stg_wr_data_o,
    input  logic                                               mem_bsw_stg_wr_idle_i,
    // Bitstream write client
    output logic                                               bsw_mem_bs_wr_cmd_valid_o,
    input  logic                                               mem_bsw_bs_wr_cmd_ready_i,
    output wv_dma_cmd_t                                        bsw_mem_bs_wr_cmd_o,
    output logic                                               bsw_mem_bs_wr_valid_o,
    input  logic                                               mem_bsw_bs_wr_ready_i,
    output wv_dma_wdata_t                                      bsw_mem_bs_wr_data_o,
    input  logic                                               mem_bsw_bs_wr_idle_i
);

  wv_frame_cfg_t                cfg;
  logic                         clear;
  logic                         intra_frame;
  logic          [TILE_IDX_W:0] tiles;
  logic          [TILE_IDX_W:0] tiles_q;

  assign cfg         = fctl_bsw_wr_cfg_i;
  assign clear       = fctl_bsw_stop_i;
  assign intra_frame = (cfg.frame_type != FRAME_INTER);
  assign tiles       = tiles_q;

  // ===========================================================================
  // Compressed header bins
  // ===========================================================================
  logic                                          chdr_active_q;
  logic                                          chdr_gen_valid;
  wv_bool_cmd_t                                  chdr_cmd;
  logic                                          chdr_cmd_valid;

  // ===========================================================================
  // Coders
  // ===========================================================================
  logic         [CODERS-1:0]                     coder_cmd_valid;
  logic         [CODERS-1:0]                     coder_cmd_ready;
  wv_bool_cmd_t [CODERS-1:0]                     coder_cmd;
  logic         [CODERS-1:0]                     coder_byte_valid;
  logic         [CODERS-1:0]                     coder_byte_ready;
  logic         [CODERS-1:0][               7:0] coder_byte;
  logic         [CODERS-1:0]                     coder_done;
  logic         [CODERS-1:0][STREAM_BYTES_W-1:0] coder_bytes;
  logic         [CODERS-1:0]                     exp_cmd_valid;
  wv_bool_cmd_t [CODERS-1:0]                     exp_cmd;
  logic         [CODERS-1:0]                     exp_cmd_ready;
  logic         [CODERS-1:0]                     sym_beat_valid;
  logic         [CODERS-1:0]                     sym_beat_ready;
  logic         [CODERS-1:0][    AXI_DATA_W-1:0] sym_beat;
  logic         [CODERS-1:0]                     tile_start;
  logic         [CODERS-1:0]                     stg_byte_valid;
  logic         [CODERS-1:0]                     stg_byte_ready;
  logic         [CODERS-1:0]                     stg_tile_end;
  logic         [CODERS-1:0]                     stg_staged;
  logic         [CODERS-1:0]                     stg_overflow;
  logic                                          chdr_byte_ready;

  for (genvar coder = 0; coder < CODERS; coder++) begin : g_coder
    wv_bsw_sym_exp u_sym_exp (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear),
        .inter_i       (!intra_frame),
        .tile_start_i  (tile_start[coder]),
        .beat_valid_i  (sym_beat_valid[coder]),
        .beat_ready_o  (sym_beat_ready[coder]),
        .beat_i        (sym_beat[coder]),
        .prob_rd_en_o  (bsw_prob_rd_en_o[coder]),
        .prob_rd_addr_o(bsw_prob_rd_addr_o[coder]),
        .prob_rd_data_i(prob_bsw_rd_data_i[coder]),
        .seg_prob_i    (prob_bsw_seg_tree_i),
        .cmd_valid_o   (exp_cmd_valid[coder]),
        .cmd_ready_i   (exp_cmd_ready[coder]),
        .cmd_o         (exp_cmd[coder])
    );

    wv_bool_enc u_bool_enc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .cmd_valid_i (coder_cmd_valid[coder]),
        .cmd_ready_o (coder_cmd_ready[coder]),
        .cmd_i       (coder_cmd[coder]),
        .byte_valid_o(coder_byte_valid[coder]),
        .byte_ready_i(coder_byte_ready[coder]),
        .byte_o      (coder_byte[coder]),
        .done_o      (coder_done[coder]),
        .done_bytes_o(coder_bytes[coder])
    );
  end

  wv_bsw_chdr u_chdr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .start_i            (fctl_bsw_start_i),
      .inter_i            (!intra_frame),
      .bsw_prob_upd_en_o  (bsw_prob_upd_en_o),
      .bsw_prob_upd_addr_o(bsw_prob_upd_addr_o),
      .prob_bsw_upd_data_i(prob_bsw_upd_data_i),
      .prob_bsw_upd_tx_i  (prob_bsw_upd_tx_i),
      .cmd_valid_o        (chdr_gen_valid),
      .cmd_ready_i        (coder_cmd_ready[0] && chdr_active_q),
      .cmd_o              (chdr_cmd)
  );

  assign chdr_cmd_valid = chdr_active_q && chdr_gen_valid;

  // Coder 0 writes the compressed header first
  always_comb begin
    coder_cmd_valid = exp_cmd_valid;
    coder_cmd       = exp_cmd;
    exp_cmd_ready   = coder_cmd_ready;
    if (chdr_active_q) begin
      coder_cmd_valid[0] = chdr_cmd_valid;
      coder_cmd[0]       = chdr_cmd;
      exp_cmd_ready[0]   = 1'b0;
    end
  end

  always_comb begin
    stg_byte_valid   = coder_byte_valid;
    coder_byte_ready = stg_byte_ready;
    stg_tile_end     = coder_done;
    if (chdr_active_q) begin
      stg_byte_valid[0]   = 1'b0;
      coder_byte_ready[0] = chdr_byte_ready;
      stg_tile_end[0]     = 1'b0;
    end
  end

  // ===========================================================================
  // Compressed header buffer
  // ===========================================================================
  logic                    chdr_pack_valid;
  logic [  AXI_DATA_W-1:0] chdr_pack_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  AXI_STRB_W-1:0] chdr_pack_strb;  // the header length is kept as a byte count
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    chdr_flushed;
  logic                    chdr_flush;
  logic [CHDR_WADDR_W-1:0] chdr_waddr_q;
  logic                    chdr_wait_q;
  logic                    chdr_ready_q;
  logic [            15:0] chdr_bytes_q;
  logic                    chdr_re;
  logic [CHDR_WADDR_W-1:0] chdr_raddr;
  logic [  AXI_DATA_W-1:0] chdr_rdata;
  logic                    chdr_overflow;
  logic                    chdr_full_q;

  assign chdr_flush = chdr_active_q && coder_done[0];

  wv_bsw_pack u_chdr_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (chdr_active_q && coder_byte_valid[0]),
      .in_ready_o (chdr_byte_ready),
      .in_data_i  (AXI_DATA_W'(coder_byte[0])),
      .in_count_i (5'd1),
      .flush_i    (chdr_flush),
      .flushed_o  (chdr_flushed),
      .out_valid_o(chdr_pack_valid),
      .out_ready_i(1'b1),
      .out_data_o (chdr_pack_data),
      .out_strb_o (chdr_pack_strb)
  );

  wv_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(CHDR_WORDS)
  ) u_chdr_ram (
      .clk_i  (clk_i),
      .we_i   (chdr_pack_valid),
      .waddr_i(chdr_waddr_q),
      .wdata_i(chdr_pack_data),
      .re_i   (chdr_re),
      .raddr_i(chdr_raddr),
      .rdata_o(chdr_rdata)
  );

  assign chdr_overflow = chdr_pack_valid && chdr_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chdr_active_q <= 1'b0;
      chdr_waddr_q  <= '0;
      chdr_wait_q   <= 1'b0;
      chdr_ready_q  <= 1'b0;
      chdr_bytes_q  <= '0;
      chdr_full_q   <= 1'b0;
    end else if (clear) begin
      chdr_full_q   <= 1'b0;
      chdr_active_q <= 1'b0;
      chdr_waddr_q  <= '0;
      chdr_wait_q   <= 1'b0;
      chdr_ready_q  <= 1'b0;
    end else begin
      chdr_ready_q <= 1'b0;
      if (fctl_bsw_start_i) begin
        chdr_active_q <= 1'b1;
        chdr_waddr_q  <= '0;
        chdr_full_q   <= 1'b0;
      end else begin
        if (chdr_pack_valid) begin
          chdr_waddr_q <= chdr_waddr_q + 1'b1;
          chdr_full_q  <= (chdr_waddr_q == '1);
        end
        if (chdr_flush) begin
          chdr_active_q <= 1'b0;
          chdr_wait_q   <= 1'b1;
          chdr_bytes_q  <= 16'(coder_bytes[0]);
        end
        if (chdr_wait_q && chdr_flushed) begin
          chdr_wait_q  <= 1'b0;
          chdr_ready_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Tile scheduler
  // ===========================================================================
  logic      [     TILE_IDX_W:0]                 next_tile_q;
  logic      [       CODERS-1:0]                 coding_q;
  logic      [       CODERS-1:0]                 half_busy_q;
  logic      [       CODERS-1:0][TILE_IDX_W-1:0] coder_tile_q;
  logic      [MAX_TILE_COLS-1:0]                 tile_coder_q;
  logic      [MAX_TILE_COLS-1:0][          31:0] tile_bytes_q;
  logic      [MAX_TILE_COLS-1:0]                 tile_staged_q;
  logic      [MAX_TILE_COLS-1:0]                 tile_moved;
  logic                                          frame_active_q;
  logic      [       CODERS-1:0]                 coder_free;
  logic                                          assign_valid;
  logic                                          assign_coder;
  axi_addr_t [       CODERS-1:0]                 sym_base;
  logic      [       CODERS-1:0][          31:0] sym_beats;
  logic      [MAX_TILE_COLS-1:0][          31:0] tile_beats_q;
  axi_addr_t [       CODERS-1:0]                 stg_base;
  axi_addr_t [MAX_TILE_COLS-1:0]                 tile_stg_addr;
  axi_addr_t                                     next_tile_base_q;
  logic      [             31:0]                 sym_region_q;
  axi_addr_t                                     out_base_q;
  logic      [             31:0]                 stg_half_q;
  axi_addr_t                                     stg_origin_q;
  logic                                          bases_ready_q;


  // The staging halves, the output base and the symbol region size are
  // fixed for the frame, so they are taken at the start, and the symbol
  // region of the next tile steps by one region a tile. No DMA address is
  // then formed from the frame configuration in the cycle it is used. The
  // staging bases settle one cycle after the start, and no tile is handed
  // out before.
  //
  // The beats of every tile are taken at the start too. The tokenizer clears
  // them when the next frame's pipeline starts, which can come before a late
  // tile is handed to a coder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_origin_q     <= '0;
      stg_half_q       <= '0;
      stg_base         <= '0;
      bases_ready_q    <= 1'b0;
      out_base_q       <= '0;
      sym_region_q     <= '0;
      next_tile_base_q <= '0;
      tile_beats_q     <= '0;
    end else if (fctl_bsw_start_i) begin
      stg_origin_q     <= cfg.stg_base;
      stg_half_q       <= cfg.stg_size >> 1;
      bases_ready_q    <= 1'b0;
      out_base_q       <= cfg.out_base;
      sym_region_q     <= cfg.sym_half_size >> cfg.tile_cols_log2;
      next_tile_base_q <= cfg.sym_base;
      tile_beats_q     <= tok_bsw_tile_beats_i;
    end else begin
      if (!bases_ready_q) begin
        for (int coder = 0; coder < CODERS; coder++) begin
          stg_base[coder] <= stg_origin_q + AXI_ADDR_W'(32'(coder) * stg_half_q);
        end
        bases_ready_q <= 1'b1;
      end
      if (assign_valid) begin
        next_tile_base_q <= next_tile_base_q + AXI_ADDR_W'(sym_region_q);
      end
    end
  end

  for (genvar coder = 0; coder < CODERS; coder++) begin : g_free
    assign coder_free[coder] = frame_active_q && bases_ready_q && !coding_q[coder] &&
                               !half_busy_q[coder] &&
                               !((coder == 0) && chdr_active_q);
    assign sym_base[coder] = next_tile_base_q;
    assign sym_beats[coder] = tile_beats_q[TILE_IDX_W'(next_tile_q)];
  end

  for (genvar tile = 0; tile < MAX_TILE_COLS; tile++) begin : g_tile_addr
    assign tile_stg_addr[tile] = stg_base[tile_coder_q[tile]];
  end

  assign assign_valid = (next_tile_q != tiles) && (coder_free != '0);
  assign assign_coder = coder_free[0] ? 1'b0 : 1'b1;

  always_comb begin
    tile_start = '0;
    if (assign_valid) begin
      tile_start[assign_coder] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_active_q <= 1'b0;
      next_tile_q    <= '0;
      coding_q       <= '0;
      half_busy_q    <= '0;
      coder_tile_q   <= '0;
      tile_coder_q   <= '0;
      tile_bytes_q   <= '0;
      tile_staged_q  <= '0;
      tiles_q        <= '0;
    end else if (clear) begin
      frame_active_q <= 1'b0;
      next_tile_q    <= '0;
      coding_q       <= '0;
      half_busy_q    <= '0;
      tile_staged_q  <= '0;
    end else if (fctl_bsw_start_i) begin
      frame_active_q <= 1'b1;
      tiles_q        <= (TILE_IDX_W + 1)'(1) << cfg.tile_cols_log2;
      next_tile_q    <= '0;
      coding_q       <= '0;
      half_busy_q    <= '0;
      tile_staged_q  <= '0;
    end else begin
      if (bsw_fctl_done_o || bsw_fctl_overflow_o) begin
        frame_active_q <= 1'b0;
      end
      if (assign_valid) begin
        next_tile_q                            <= next_tile_q + 1'b1;
        coding_q[assign_coder]                 <= 1'b1;
        half_busy_q[assign_coder]              <= 1'b1;
        coder_tile_q[assign_coder]             <= TILE_IDX_W'(next_tile_q);
        tile_coder_q[TILE_IDX_W'(next_tile_q)] <= assign_coder;
      end
      for (int coder = 0; coder < CODERS; coder++) begin
        if (coding_q[coder] && stg_tile_end[coder]) begin
          tile_bytes_q[coder_tile_q[coder]] <= coder_bytes[coder];
        end
        if (coding_q[coder] && stg_staged[coder]) begin
          coding_q[coder]                    <= 1'b0;
          tile_staged_q[coder_tile_q[coder]] <= 1'b1;
        end
      end
      for (int tile = 0; tile < MAX_TILE_COLS; tile++) begin
        if (tile_moved[tile]) begin
          half_busy_q[tile_coder_q[tile]] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Symbol reads and staging writes
  // ===========================================================================
  logic stg_hold;
  logic out_waiting;

  wv_bsw_symfetch u_symfetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .start_i       (tile_start),
      .base_i        (sym_base),
      .beats_i       (sym_beats),
      .rd_cmd_valid_o(bsw_mem_sym_rd_cmd_valid_o),
      .rd_cmd_ready_i(mem_bsw_sym_rd_cmd_ready_i),
      .rd_cmd_o      (bsw_mem_sym_rd_cmd_o),
      .rd_valid_i    (mem_bsw_sym_rd_valid_i),
      .rd_ready_o    (bsw_mem_sym_rd_ready_o),
      .rd_data_i     (mem_bsw_sym_rd_data_i),
      .beat_valid_o  (sym_beat_valid),
      .beat_ready_i  (sym_beat_ready),
      .beat_o        (sym_beat)
  );

  // New staging writes wait while the mover waits for the B responses of a
  // finished tile, so the writes of the other coder cannot keep the client
  // busy forever
  assign stg_hold = out_waiting;

  wv_bsw_stgwr u_stgwr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .hold_i        (stg_hold),
      .tile_start_i  (tile_start),
      .base_i        (stg_base),
      .half_bytes_i  (stg_half_q),
      .byte_valid_i  (stg_byte_valid),
      .byte_ready_o  (stg_byte_ready),
      .byte_i        (coder_byte),
      .tile_end_i    (stg_tile_end),
      .staged_o      (stg_staged),
      .overflow_o    (stg_overflow),
      .wr_cmd_valid_o(bsw_mem_stg_wr_cmd_valid_o),
      .wr_cmd_ready_i(mem_bsw_stg_wr_cmd_ready_i),
      .wr_cmd_o      (bsw_mem_stg_wr_cmd_o),
      .wr_valid_o    (bsw_mem_stg_wr_valid_o),
      .wr_ready_i    (mem_bsw_stg_wr_ready_i),
      .wr_data_o     (bsw_mem_stg_wr_data_o)
  );

  // ===========================================================================
  // Frame assembly
  // ===========================================================================
  logic                     uhdr_valid;
  logic                     uhdr_ready;
  logic [              7:0] uhdr_byte;
  logic                     uhdr_done;
  logic [MAX_TILE_COLS-1:0] tile_ready;
  logic                     out_done;
  logic                     out_overflow;
  logic [             31:0] out_bytes;
  logic [   TILE_IDX_W-1:0] out_tile;

  wv_bsw_uhdr u_uhdr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .start_i     (chdr_ready_q),
      .cfg_i       (cfg),
      .chdr_bytes_i(chdr_bytes_q),
      .seg_tree_i  (prob_bsw_seg_tree_i),
      .byte_valid_o(uhdr_valid),
      .byte_ready_i(uhdr_ready),
      .byte_o      (uhdr_byte),
      .done_o      (uhdr_done)
  );

  assign tile_ready = tile_staged_q & {MAX_TILE_COLS{mem_bsw_stg_wr_idle_i}};
  logic out_tile_wait;

  assign out_waiting = out_tile_wait && tile_staged_q[out_tile] && !mem_bsw_stg_wr_idle_i;

  wv_bsw_out u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .start_i           (chdr_ready_q),
      .out_base_i        (out_base_q),
      .out_size_i        (cfg.out_size),
      .tiles_i           (tiles),
      .uhdr_valid_i      (uhdr_valid),
      .uhdr_ready_o      (uhdr_ready),
      .uhdr_byte_i       (uhdr_byte),
      .uhdr_done_i       (uhdr_done),
      .chdr_bytes_i      (chdr_bytes_q),
      .chdr_re_o         (chdr_re),
      .chdr_raddr_o      (chdr_raddr),
      .chdr_rdata_i      (chdr_rdata),
      .tile_ready_i      (tile_ready),
      .tile_bytes_i      (tile_bytes_q),
      .tile_addr_i       (tile_stg_addr),
      .tile_moved_o      (tile_moved),
      .tile_wait_o       (out_tile_wait),
      .tile_index_o      (out_tile),
      .stg_rd_cmd_valid_o(bsw_mem_stg_rd_cmd_valid_o),
      .stg_rd_cmd_ready_i(mem_bsw_stg_rd_cmd_ready_i),
      .stg_rd_cmd_o      (bsw_mem_stg_rd_cmd_o),
      .stg_rd_valid_i    (mem_bsw_stg_rd_valid_i),
      .stg_rd_ready_o    (bsw_mem_stg_rd_ready_o),
      .stg_rd_data_i     (mem_bsw_stg_rd_data_i),
      .bs_wr_cmd_valid_o (bsw_mem_bs_wr_cmd_valid_o),
      .bs_wr_cmd_ready_i (mem_bsw_bs_wr_cmd_ready_i),
      .bs_wr_cmd_o       (bsw_mem_bs_wr_cmd_o),
      .bs_wr_valid_o     (bsw_mem_bs_wr_valid_o),
      .bs_wr_ready_i     (mem_bsw_bs_wr_ready_i),
      .bs_wr_data_o      (bsw_mem_bs_wr_data_o),
      .bs_wr_idle_i      (mem_bsw_bs_wr_idle_i),
      .done_o            (out_done),
      .bytes_o           (out_bytes),
      .overflow_o        (out_overflow)
  );

  // ===========================================================================
  // Frame end
  // ===========================================================================
  logic overflow_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_seen_q <= 1'b0;
    end else if (clear || fctl_bsw_start_i) begin
      overflow_seen_q <= 1'b0;
    end else if (bsw_fctl_overflow_o) begin
      overflow_seen_q <= 1'b1;
    end
  end

  assign bsw_fctl_done_o = out_done;
  assign bsw_fctl_bytes_o = out_bytes;
  assign bsw_fctl_overflow_o = !overflow_seen_q && frame_active_q &&
                               (out_overflow || (stg_overflow != '0) || chdr_overflow);

endmodule : wv_bsw
