// =============================================================================
// wv_bsw_out.sv : frame assembly, tile mover and bitstream writes
// =============================================================================

module wv_bsw_out
  import wv_pkg::*;
  import wv_bsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic start_i,
    input axi_addr_t out_base_i,
    input logic [31:0] out_size_i,
    input logic [TILE_IDX_W:0] tiles_i,
    // Uncompressed header bytes
    input logic uhdr_valid_i,
    output logic uhdr_ready_o,
    input logic [7:0] uhdr_byte_i,
    input logic uhdr_done_i,
    // Compressed header buffer
    input logic [15:0] chdr_bytes_i,
    output logic chdr_re_o,
    output logic [CHDR_WADDR_W-1:0] chdr_raddr_o,
    input logic [AXI_DATA_W-1:0] chdr_rdata_i,
    // Staged tiles
    input logic [MAX_TILE_COLS-1:0] tile_ready_i,
    input logic [MAX_TILE_COLS-1:0][31:0] tile_bytes_i,
    input axi_addr_t [MAX_TILE_COLS-1:0] tile_addr_i,
    output logic [MAX_TILE_COLS-1:0] tile_moved_o,
    output logic tile_wait_o,
    output logic [TILE_IDX_W-1:0] tile_index_o,
    // Staging read client
    output logic stg_rd_cmd_valid_o,
    input logic stg_rd_cmd_ready_i,
    output wv_dma_cmd_t stg_rd_cmd_o,
    input logic stg_rd_valid_i,
    output logic stg_rd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input wv_dma_rdata_t stg_rd_data_i,  // beats are counted, last is not needed
    /* verilator lint_on UNUSEDSIGNAL */
    // Bitstream write client
    output logic bs_wr_cmd_valid_o,
    input logic bs_wr_cmd_ready_i,
    output wv_dma_cmd_t bs_wr_cmd_o,
    output logic bs_wr_valid_o,
    input logic bs_wr_ready_i,
    output wv_dma_wdata_t bs_wr_data_o,
    input logic bs_wr_idle_i,
    // Frame end
    output logic done_o,
    output logic [31:0] bytes_o,
    output logic overflow_o
);

  // 28 beats of 144 bits stay within the 4,096-bit limit for flop storage
  // and still hold a whole burst while the next one fills
  localparam int unsigned FIFO_DEPTH = 28;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BURST = 16;
  localparam int unsigned BURST_W = $clog2(BURST + 1);
  localparam int unsigned READ_CHUNK = 1024;

  typedef enum logic [3:0] {
    O_IDLE,
    O_UHDR,
    O_CHDR,
    O_TILE_WAIT,
    O_SIZE,
    O_TILE_READ,
    O_FLUSH,
    O_DRAIN,
    O_DONE,
    O_OVERFLOW
  } out_state_e;

  out_state_e                    state_q;
  logic                          bs_idle_local;
  logic       [  TILE_IDX_W-1:0] tile_q;
  logic       [            31:0] total_q;
  logic       [            15:0] chdr_left_q;
  logic       [CHDR_WADDR_W-1:0] chdr_word_q;
  logic                          chdr_data_valid_q;
  logic       [            31:0] read_left_q;
  logic       [            31:0] recv_left_q;
  axi_addr_t                     read_addr_q;

  // ===========================================================================
  // Packer input select
  // ===========================================================================
  logic                          pack_valid;
  logic                          pack_ready;
  logic       [  AXI_DATA_W-1:0] pack_data;
  logic       [             4:0] pack_count;
  logic                          pack_flush;
  logic                          pack_flushed;
  logic                          pack_fire;
  logic                          would_overflow;
  logic       [            31:0] tile_bytes;
  logic                          last_tile;

  assign tile_bytes = tile_bytes_i[tile_q];
  assign last_tile  = (32'(tile_q) + 1 == 32'(tiles_i));

  always_comb begin
    pack_valid = 1'b0;
    pack_data  = '0;
    pack_count = 5'd0;
    unique case (state_q)
      O_UHDR: begin
        pack_valid = uhdr_valid_i;
        pack_data  = AXI_DATA_W'(uhdr_byte_i);
        pack_count = 5'd1;
      end
      O_CHDR: begin
        pack_valid = chdr_data_valid_q;
        pack_data  = chdr_rdata_i;
        pack_count = (chdr_left_q >= 16'd16) ? 5'd16 : 5'(chdr_left_q);
      end
      O_SIZE: begin
        // Big-endian tile size
        pack_valid = 1'b1;
        pack_data = AXI_DATA_W'({
          tile_bytes[7:0], tile_bytes[15:8], tile_bytes[23:16], tile_bytes[31:24]
        });
        pack_count = 5'd4;
      end
      O_TILE_READ: begin
        pack_valid = stg_rd_valid_i && (recv_left_q != '0);
        pack_data  = stg_rd_data_i.data;
        pack_count = (recv_left_q >= 32'd16) ? 5'd16 : 5'(recv_left_q);
      end
      default: begin
        pack_valid = 1'b0;
      end
    endcase
  end

  assign would_overflow = pack_valid && (total_q + 32'(pack_count) > out_size_i);
  assign pack_fire      = pack_valid && pack_ready && !would_overflow;
  assign uhdr_ready_o   = (state_q == O_UHDR) && pack_ready && !would_overflow;
  assign stg_rd_ready_o = (state_q == O_TILE_READ) && pack_ready && !would_overflow;
  assign pack_flush     = (state_q == O_FLUSH);

  // Compressed header words are read one at a time ahead of the packer
  assign chdr_re_o      = (state_q == O_CHDR) && !chdr_data_valid_q && (chdr_left_q != '0);
  assign chdr_raddr_o   = chdr_word_q;

  // ===========================================================================
  // Staging reads of the current tile
  // ===========================================================================
  logic [31:0] read_beats;

  assign read_beats         = (read_left_q > 32'(READ_CHUNK)) ? 32'(READ_CHUNK) : read_left_q;
  assign stg_rd_cmd_valid_o = (state_q == O_TILE_READ) && (read_left_q != '0);
  assign stg_rd_cmd_o       = '{addr: read_addr_q, beats: DMA_BEATS_W'(read_beats)};

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= O_IDLE;
      tile_q            <= '0;
      total_q           <= '0;
      chdr_left_q       <= '0;
      chdr_word_q       <= '0;
      chdr_data_valid_q <= 1'b0;
      read_left_q       <= '0;
      recv_left_q       <= '0;
      read_addr_q       <= '0;
      tile_moved_o      <= '0;
    end else if (clear_i) begin
      state_q           <= O_IDLE;
      tile_q            <= '0;
      total_q           <= '0;
      chdr_data_valid_q <= 1'b0;
      read_left_q       <= '0;
      recv_left_q       <= '0;
      tile_moved_o      <= '0;
    end else begin
      tile_moved_o <= '0;
      if (pack_fire) begin
        total_q <= total_q + 32'(pack_count);
      end
      if (would_overflow && pack_ready && (state_q != O_OVERFLOW)) begin
        state_q <= O_OVERFLOW;
      end else begin
        unique case (state_q)
          O_IDLE: begin
            if (start_i) begin
              state_q     <= O_UHDR;
              tile_q      <= '0;
              total_q     <= '0;
              chdr_left_q <= chdr_bytes_i;
              chdr_word_q <= '0;
            end
          end
          O_UHDR: begin
            if (uhdr_done_i) begin
              state_q <= O_CHDR;
            end
          end
          O_CHDR: begin
            if (chdr_re_o) begin
              chdr_data_valid_q <= 1'b1;
              chdr_word_q       <= chdr_word_q + 1'b1;
            end
            if (pack_fire) begin
              chdr_data_valid_q <= 1'b0;
              chdr_left_q       <= chdr_left_q - 16'(pack_count);
            end
            if (chdr_left_q == '0) begin
              state_q <= O_TILE_WAIT;
            end
          end
          O_TILE_WAIT: begin
            if (tile_ready_i[tile_q]) begin
              state_q     <= last_tile ? O_TILE_READ : O_SIZE;
              read_left_q <= (tile_bytes + 32'd15) >> 4;
              recv_left_q <= tile_bytes;
              read_addr_q <= tile_addr_i[tile_q];
            end
          end
          O_SIZE: begin
            if (pack_fire) begin
              state_q <= O_TILE_READ;
            end
          end
          O_TILE_READ: begin
            if (stg_rd_cmd_valid_o && stg_rd_cmd_ready_i) begin
              read_left_q <= read_left_q - read_beats;
              read_addr_q <= read_addr_q + AXI_ADDR_W'(read_beats * AXI_BEAT_BYTES);
            end
            if (pack_fire) begin
              recv_left_q <= recv_left_q - 32'(pack_count);
              if (recv_left_q == 32'(pack_count)) begin
                tile_moved_o[tile_q] <= 1'b1;
                tile_q               <= tile_q + 1'b1;
                state_q              <= last_tile ? O_FLUSH : O_TILE_WAIT;
              end
            end
          end
          O_FLUSH: begin
            state_q <= O_DRAIN;
          end
          O_DRAIN: begin
            if (pack_flushed && bs_idle_local && bs_wr_idle_i) begin
              state_q <= O_DONE;
            end
          end
          O_DONE: begin
            state_q <= O_IDLE;
          end
          default: begin
            state_q <= O_IDLE;
          end
        endcase
      end
    end
  end

  assign tile_wait_o  = (state_q == O_TILE_WAIT);
  assign tile_index_o = tile_q;
  assign done_o       = (state_q == O_DONE);
  assign bytes_o      = total_q;
  assign overflow_o   = (state_q == O_OVERFLOW);

  // ===========================================================================
  // Packer, beat FIFO and bitstream writes
  // ===========================================================================
  logic                         beat_valid;
  logic                         beat_ready;
  logic        [AXI_DATA_W-1:0] beat_data;
  logic        [AXI_STRB_W-1:0] beat_strb;
  logic                         fifo_valid;
  logic                         fifo_ready;
  logic        [AXI_DATA_W-1:0] fifo_data;
  logic        [   LEVEL_W-1:0] level;
  logic                         busy_q;
  logic        [   BURST_W-1:0] left_q;
  logic        [          31:0] beat_offset_q;
  logic        [   BURST_W-1:0] burst;
  logic                         final_q;
  logic                         cmd_fire;
  logic                         cmd_latch;
  logic                         cmd_valid_q;
  wv_dma_cmd_t                  cmd_q;

  wv_bsw_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (pack_valid && !would_overflow),
      .in_ready_o (pack_ready),
      .in_data_i  (pack_data),
      .in_count_i (pack_count),
      .flush_i    (pack_flush),
      .flushed_o  (pack_flushed),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat_data),
      .out_strb_o (beat_strb)
  );

  // Data and strobes are queued apart and move together, so that neither
  // flop array passes 4,096 bits, above which an array must be a macro.
  logic [AXI_STRB_W-1:0] fifo_strb;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  strb_push_ready;
  logic                  strb_pop_valid;
  logic [   LEVEL_W-1:0] strb_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wv_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(beat_valid),
      .push_ready_o(beat_ready),
      .push_data_i (beat_data),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_ready),
      .pop_data_o  (fifo_data),
      .level_o     (level)
  );

  wv_fifo #(
      .WIDTH(AXI_STRB_W),
      .DEPTH(FIFO_DEPTH)
  ) u_strb_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(beat_valid),
      .push_ready_o(strb_push_ready),
      .push_data_i (beat_strb),
      .pop_valid_o (strb_pop_valid),
      .pop_ready_i (fifo_ready),
      .pop_data_o  (fifo_strb),
      .level_o     (strb_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= 1'b0;
    end else if (clear_i || start_i) begin
      final_q <= 1'b0;
    end else if (state_q == O_FLUSH) begin
      final_q <= 1'b1;
    end
  end

  // A command is latched before it is offered, so it holds while it waits
  assign burst = (level >= LEVEL_W'(BURST)) ? BURST_W'(BURST) : BURST_W'(level);
  assign cmd_latch = !busy_q && !cmd_valid_q &&
                     ((level >= LEVEL_W'(BURST)) || (final_q && pack_flushed && (level != '0)));
  assign bs_wr_cmd_valid_o = cmd_valid_q;
  assign bs_wr_cmd_o = cmd_q;
  assign cmd_fire = cmd_valid_q && bs_wr_cmd_ready_i;

  assign bs_wr_valid_o = busy_q && fifo_valid;
  assign bs_wr_data_o.data = fifo_data;
  assign bs_wr_data_o.strb = fifo_strb;
  assign bs_wr_data_o.last = (left_q == BURST_W'(1));
  assign fifo_ready = busy_q && bs_wr_ready_i;
  assign bs_idle_local = !busy_q && !cmd_valid_q && (level == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      left_q        <= '0;
      beat_offset_q <= '0;
      cmd_valid_q   <= 1'b0;
      cmd_q         <= '0;
    end else if (clear_i || start_i) begin
      busy_q        <= 1'b0;
      left_q        <= '0;
      beat_offset_q <= '0;
      cmd_valid_q   <= 1'b0;
    end else begin
      if (cmd_latch) begin
        cmd_valid_q <= 1'b1;
        cmd_q <= '{
            addr: out_base_i + AXI_ADDR_W'(beat_offset_q * AXI_BEAT_BYTES),
            beats: DMA_BEATS_W'(burst)
        };
        beat_offset_q <= beat_offset_q + 32'(burst);
      end else if (cmd_fire) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_fire) begin
        busy_q <= 1'b1;
        left_q <= BURST_W'(cmd_q.beats);
      end else if (bs_wr_valid_o && bs_wr_ready_i) begin
        left_q <= left_q - 1'b1;
        if (left_q == BURST_W'(1)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

endmodule : wv_bsw_out
