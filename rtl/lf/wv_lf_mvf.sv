// =============================================================================
// wv_lf_mvf.sv : MV field writer of stage P
// =============================================================================

module wv_lf_mvf
  import wv_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          stop_i,
    input  logic          start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // geometry and MV field fields only
    input  wv_frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // mode info as the loop filter reads it
    input  logic          mi_valid_i,
    input  logic   [ 5:0] mi_pos_i,
    /* verilator lint_off UNUSEDSIGNAL */  // reference and vector only
    input  wv_lf_mi_t     mi_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          room_o,
    output logic          idle_o,
    // write client of the memory engine
    output logic          mvf_mem_wr_cmd_valid_o,
    input  logic          mem_mvf_wr_cmd_ready_i,
    output wv_dma_cmd_t   mvf_mem_wr_cmd_o,
    output logic          mvf_mem_wr_valid_o,
    input  logic          mem_mvf_wr_ready_i,
    output wv_dma_wdata_t mvf_mem_wr_data_o
);

  localparam int unsigned ENTRY_W      = 64;
  localparam int unsigned ROW_BEATS    = 4;
  localparam int unsigned CMD_DEPTH    = 4;
  localparam int unsigned BEAT_DEPTH   = 8;
  localparam int unsigned CMD_LEVEL_W  = $clog2(CMD_DEPTH + 1);
  localparam int unsigned BEAT_LEVEL_W = $clog2(BEAT_DEPTH + 1);

  // ===========================================================================
  // Buffer base
  // ===========================================================================
  // The base of buffer 0 to 2 is formed by two adds, in the two cycles after
  // the pipeline start. No mode info reaches stage P that early.
  axi_addr_t                base_q;
  logic      [         1:0] setup_q;
  axi_addr_t                size;
  axi_addr_t                mi_row_stride;
  axi_addr_t                sb_row_stride;

  assign size          = axi_addr_t'(cfg_i.mvf_buf_size);
  assign mi_row_stride = axi_addr_t'(cfg_i.sb_cols) << 6;
  assign sb_row_stride = axi_addr_t'(cfg_i.sb_cols) << 9;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q  <= '0;
      setup_q <= '0;
    end else begin
      setup_q <= {setup_q[0], start_i};
      if (start_i) begin
        base_q <= cfg_i.mvf_base + (cfg_i.mvf_wr_buf[0] ? size : '0);
      end else if (setup_q[0] && cfg_i.mvf_wr_buf[1]) begin
        base_q <= base_q + (size << 1);
      end
    end
  end

  // ===========================================================================
  // SB position
  // ===========================================================================
  logic      [SB_COL_W-1:0] sb_col_q;
  logic      [MI_ROW_W-1:0] sb_mi_row_q;
  logic      [MI_COL_W-1:0] sb_mi_col_q;
  axi_addr_t                sb_row_addr_q;
  axi_addr_t                sb_addr_q;
  axi_addr_t                row_addr_q;
  logic                     row_end;
  logic                     sb_end;
  logic                     sb_row_end;

  assign row_end    = mi_valid_i && (mi_pos_i[2:0] == 3'd7);
  assign sb_end     = mi_valid_i && (mi_pos_i == 6'd63);
  assign sb_row_end = ({1'b0, sb_col_q} + 1'b1) == cfg_i.sb_cols;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_col_q      <= '0;
      sb_mi_row_q   <= '0;
      sb_mi_col_q   <= '0;
      sb_row_addr_q <= '0;
      sb_addr_q     <= '0;
      row_addr_q    <= '0;
    end else if (setup_q[1]) begin
      sb_col_q      <= '0;
      sb_mi_row_q   <= '0;
      sb_mi_col_q   <= '0;
      sb_row_addr_q <= base_q;
      sb_addr_q     <= base_q;
      row_addr_q    <= base_q;
    end else if (sb_end) begin
      if (sb_row_end) begin
        sb_col_q      <= '0;
        sb_mi_col_q   <= '0;
        sb_mi_row_q   <= sb_mi_row_q + MI_ROW_W'(8);
        sb_row_addr_q <= sb_row_addr_q + sb_row_stride;
        sb_addr_q     <= sb_row_addr_q + sb_row_stride;
        row_addr_q    <= sb_row_addr_q + sb_row_stride;
      end else begin
        sb_col_q    <= sb_col_q + 1'b1;
        sb_mi_col_q <= sb_mi_col_q + MI_COL_W'(8);
        sb_addr_q   <= sb_addr_q + axi_addr_t'(64);
        row_addr_q  <= sb_addr_q + axi_addr_t'(64);
      end
    end else if (row_end) begin
      row_addr_q <= row_addr_q + mi_row_stride;
    end
  end

  // ===========================================================================
  // Entries and beats
  // ===========================================================================
  // Units outside the frame are written as zero (intra), so that every entry
  // of the buffer is defined.
  logic              in_frame;
  logic [ENTRY_W-1:0] entry;
  logic [ENTRY_W-1:0] low_q;

  assign in_frame = ((sb_mi_row_q + MI_ROW_W'(mi_pos_i[5:3])) < cfg_i.mi_rows)
      && ((sb_mi_col_q + MI_COL_W'(mi_pos_i[2:0])) < cfg_i.mi_cols);

  always_comb begin
    entry = '0;
    if (in_frame) begin
      entry[15:0]  = 16'(mi_i.mv.row);
      entry[31:16] = 16'(mi_i.mv.col);
      entry[39:32] = 8'(mi_i.ref_frame);
    end
  end

  always_ff @(posedge clk_i) begin
    if (mi_valid_i && !mi_pos_i[0]) begin
      low_q <= entry;
    end
  end

  // ===========================================================================
  // Command and beat queues
  // ===========================================================================
  logic                    beat_push;
  logic [AXI_DATA_W-1:0]   beat_data;
  logic [BEAT_LEVEL_W-1:0] beat_level;
  logic [ CMD_LEVEL_W-1:0] cmd_level;
  wv_dma_cmd_t             row_cmd;

  assign beat_push = mi_valid_i && mi_pos_i[0];
  assign row_cmd   = '{addr: row_addr_q, beats: DMA_BEATS_W'(ROW_BEATS)};

  wv_fifo #(
      .WIDTH($bits(wv_dma_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (stop_i),
      .push_valid_i(row_end && !stop_i),
      /* verilator lint_off PINCONNECTEMPTY */  // room is kept by room_o
      .push_ready_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data_i (row_cmd),
      .pop_valid_o (mvf_mem_wr_cmd_valid_o),
      .pop_ready_i (mem_mvf_wr_cmd_ready_i),
      .pop_data_o  (mvf_mem_wr_cmd_o),
      .level_o     (cmd_level)
  );

  wv_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (stop_i),
      .push_valid_i(beat_push && !stop_i),
      /* verilator lint_off PINCONNECTEMPTY */  // room is kept by room_o
      .push_ready_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data_i ({entry, low_q}),
      .pop_valid_o (mvf_mem_wr_valid_o),
      .pop_ready_i (mem_mvf_wr_ready_i),
      .pop_data_o  (beat_data),
      .level_o     (beat_level)
  );

  assign mvf_mem_wr_data_o = '{data: beat_data, strb: '1, last: 1'b0};

  // A read of the mode info returns its entry one cycle later, so the loop
  // filter may read only while two pushes still fit into each queue.
  assign room_o = (beat_level <= BEAT_LEVEL_W'(BEAT_DEPTH - 2))
      && (cmd_level <= CMD_LEVEL_W'(CMD_DEPTH - 2));
  assign idle_o = (beat_level == '0) && (cmd_level == '0);

endmodule : wv_lf_mvf
