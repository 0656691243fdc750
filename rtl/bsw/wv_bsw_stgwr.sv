// =============================================================================
// wv_bsw_stgwr.sv : coder bytes to their staging halves
// =============================================================================

module wv_bsw_stgwr
  import wv_pkg::*;
  import wv_bsw_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            hold_i,
    // Per coder: tile start, bytes, end of tile
    input  logic          [CODERS-1:0]      tile_start_i,
    input  axi_addr_t     [CODERS-1:0]      base_i,
    input  logic          [      31:0]      half_bytes_i,
    input  logic          [CODERS-1:0]      byte_valid_i,
    output logic          [CODERS-1:0]      byte_ready_o,
    input  logic          [CODERS-1:0][7:0] byte_i,
    input  logic          [CODERS-1:0]      tile_end_i,
    output logic          [CODERS-1:0]      staged_o,
    output logic          [CODERS-1:0]      overflow_o,
    // Write client
    output logic                            wr_cmd_valid_o,
    input  logic                            wr_cmd_ready_i,
    output wv_dma_cmd_t                     wr_cmd_o,
    output logic                            wr_valid_o,
    input  logic                            wr_ready_i,
    output wv_dma_wdata_t                   wr_data_o
);

  // 28 beats of 144 bits stay within the 4,096-bit limit for flop storage
  // and still hold a whole burst while the next one fills
  localparam int unsigned FIFO_DEPTH = 28;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BURST = 16;
  localparam int unsigned BURST_W = $clog2(BURST + 1);

  logic        [ CODERS-1:0]                 beat_valid;
  logic        [ CODERS-1:0]                 beat_ready;
  logic        [ CODERS-1:0][AXI_DATA_W-1:0] beat_data;
  logic        [ CODERS-1:0][AXI_STRB_W-1:0] beat_strb;
  logic        [ CODERS-1:0][   LEVEL_W-1:0] level;
  logic        [ CODERS-1:0]                 flushed;
  logic        [ CODERS-1:0]                 ending_q;
  logic        [ CODERS-1:0][          31:0] offset_q;
  logic        [ CODERS-1:0]                 want;
  logic        [ CODERS-1:0][   BURST_W-1:0] burst;
  logic                                      busy_q;
  logic                                      owner_q;
  logic        [BURST_W-1:0]                 left_q;
  logic                                      pick;
  logic                                      cmd_fire;
  logic                                      cmd_latch;
  logic                                      cmd_valid_q;
  wv_dma_cmd_t                               cmd_q;
  logic                                      cmd_owner_q;

  for (genvar coder = 0; coder < CODERS; coder++) begin : g_coder
    logic                  pack_valid;
    logic                  pack_ready;
    logic [AXI_DATA_W-1:0] pack_data;
    logic [AXI_STRB_W-1:0] pack_strb;

    wv_bsw_pack u_pack (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (byte_valid_i[coder]),
        .in_ready_o (byte_ready_o[coder]),
        .in_data_i  (AXI_DATA_W'(byte_i[coder])),
        .in_count_i (5'd1),
        .flush_i    (tile_end_i[coder]),
        .flushed_o  (flushed[coder]),
        .out_valid_o(pack_valid),
        .out_ready_i(pack_ready),
        .out_data_o (pack_data),
        .out_strb_o (pack_strb)
    );

    // Data and strobes are queued apart and move together, so that neither
    // flop array passes 4,096 bits, above which an array must be a macro.
    /* verilator lint_off UNUSEDSIGNAL */
    logic               strb_push_ready;
    logic               strb_pop_valid;
    logic [LEVEL_W-1:0] strb_level;
    /* verilator lint_on UNUSEDSIGNAL */

    wv_fifo #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(FIFO_DEPTH)
    ) u_beat_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .push_valid_i(pack_valid),
        .push_ready_o(pack_ready),
        .push_data_i (pack_data),
        .pop_valid_o (beat_valid[coder]),
        .pop_ready_i (beat_ready[coder]),
        .pop_data_o  (beat_data[coder]),
        .level_o     (level[coder])
    );

    wv_fifo #(
        .WIDTH(AXI_STRB_W),
        .DEPTH(FIFO_DEPTH)
    ) u_strb_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .push_valid_i(pack_valid),
        .push_ready_o(strb_push_ready),
        .push_data_i (pack_strb),
        .pop_valid_o (strb_pop_valid),
        .pop_ready_i (beat_ready[coder]),
        .pop_data_o  (beat_strb[coder]),
        .level_o     (strb_level)
    );

    // Full bursts while the tile runs, then whatever is left
    assign burst[coder] = (level[coder] >= LEVEL_W'(BURST)) ? BURST_W'(BURST) : BURST_W'(level[coder]);
    assign want[coder] = !hold_i && ((level[coder] >= LEVEL_W'(BURST)) ||
                                     (ending_q[coder] && flushed[coder] && (level[coder] != '0)));
    assign staged_o[coder] = ending_q[coder] && flushed[coder] && (level[coder] == '0) &&
                             !(busy_q && (owner_q == coder)) &&
                             !(cmd_valid_q && (cmd_owner_q == coder));
    assign overflow_o[coder] = (offset_q[coder] > (half_bytes_i >> 4));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ending_q[coder] <= 1'b0;
        offset_q[coder] <= '0;
      end else if (clear_i) begin
        ending_q[coder] <= 1'b0;
        offset_q[coder] <= '0;
      end else begin
        if (tile_start_i[coder]) begin
          ending_q[coder] <= 1'b0;
          offset_q[coder] <= '0;
        end else begin
          if (tile_end_i[coder]) begin
            ending_q[coder] <= 1'b1;
          end else if (staged_o[coder]) begin
            ending_q[coder] <= 1'b0;
          end
          if (cmd_latch && (pick == coder)) begin
            offset_q[coder] <= offset_q[coder] + 32'(burst[coder]);
          end
        end
      end
    end
  end

  // One command and its beats at a time
  // A command is latched before it is offered, so it holds while it waits
  assign pick           = want[0] ? 1'b0 : 1'b1;
  assign cmd_latch      = !busy_q && !cmd_valid_q && (want != '0);
  assign wr_cmd_valid_o = cmd_valid_q;
  assign wr_cmd_o       = cmd_q;
  assign cmd_fire       = cmd_valid_q && wr_cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
      cmd_owner_q <= 1'b0;
    end else if (clear_i) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_latch) begin
      cmd_valid_q <= 1'b1;
      cmd_owner_q <= pick;
      cmd_q <= '{
          addr: base_i[pick] + AXI_ADDR_W'(offset_q[pick] * AXI_BEAT_BYTES),
          beats: DMA_BEATS_W'(burst[pick])
      };
    end else if (cmd_fire) begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign wr_valid_o = busy_q && beat_valid[owner_q];
  assign wr_data_o.data = beat_data[owner_q];
  assign wr_data_o.strb = beat_strb[owner_q];
  assign wr_data_o.last = (left_q == BURST_W'(1));

  always_comb begin
    beat_ready = '0;
    beat_ready[owner_q] = busy_q && wr_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      owner_q <= 1'b0;
      left_q  <= '0;
    end else if (clear_i) begin
      busy_q  <= 1'b0;
      owner_q <= 1'b0;
      left_q  <= '0;
    end else if (cmd_fire) begin
      busy_q  <= 1'b1;
      owner_q <= cmd_owner_q;
      left_q  <= BURST_W'(cmd_q.beats);
    end else if (wr_valid_o && wr_ready_i) begin
      left_q <= left_q - 1'b1;
      if (left_q == BURST_W'(1)) begin
        busy_q <= 1'b0;
      end
    end
  end

endmodule : wv_bsw_stgwr
