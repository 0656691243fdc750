// =============================================================================
// wv_mem_wr_chan.sv : one write client, splitter, buffer and B count
// =============================================================================

module wv_mem_wr_chan
  import wv_pkg::*;
  import wv_mem_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          stop_i,          // held while the engine stops
    input  logic          buffer_clear_i,
    // client
    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  wv_dma_cmd_t   cmd_i,
    input  logic          data_valid_i,
    output logic          data_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the burst length comes from the command
    input  wv_dma_wdata_t data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          idle_o,
    // AW arbiter
    output logic          burst_valid_o,
    output wv_mem_burst_t burst_o,
    input  logic          burst_take_i,
    // W engine
    output logic          beat_valid_o,
    output wv_mem_wbeat_t beat_o,
    input  logic          beat_take_i,
    // B of this ID
    input  logic          resp_i
);

  logic                            split_valid;
  logic                            split_idle;
  logic          [BUF_LEVEL_W-1:0] buffer_level;
  logic          [BUF_LEVEL_W-1:0] claimed_q;
  logic          [BUF_LEVEL_W-1:0] unclaimed_q;
  logic                            buffer_push;
  logic                            pushed_q;
  logic          [   WR_OUT_W-1:0] outstanding_q;
  logic                            buffer_ready;
  wv_mem_wbeat_t                   push_beat;

  // ===========================================================================
  // Burst splitter
  // ===========================================================================
  wv_mem_split u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (stop_i),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .burst_valid_o(split_valid),
      .burst_o      (burst_o),
      .burst_take_i (burst_take_i),
      .idle_o       (split_idle)
  );

  // ===========================================================================
  // Write buffer
  // ===========================================================================
  // Beats already promised to an issued AW must still go out while the
  // engine stops, so the buffer is cleared only once the W engine is empty.
  assign push_beat    = '{data: data_i.data, strb: data_i.strb};
  assign data_ready_o = buffer_ready && !stop_i;

  wv_mem_buf #(
      .WIDTH($bits(wv_mem_wbeat_t)),
      .DEPTH(WBUF_DEPTH)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (buffer_clear_i),
      .push_valid_i(data_valid_i && !stop_i),
      .push_ready_o(buffer_ready),
      .push_data_i (push_beat),
      .pop_valid_o (beat_valid_o),
      .pop_ready_i (beat_take_i),
      .pop_data_o  (beat_o),
      .level_o     (buffer_level)
  );

  // AW goes out only when every beat of the burst is buffered. The count of
  // unclaimed beats is kept in its own register, equal to the buffer level
  // less the claimed beats and the beat pushed in the previous cycle, to keep
  // the subtraction off the arbiter path.
  assign buffer_push   = data_valid_i && !stop_i && buffer_ready;
  assign burst_valid_o = split_valid && (unclaimed_q >= BUF_LEVEL_W'(burst_o.beats));

  // A beat pushed in cycle t reaches the buffer output in t + 3, through the
  // RAM write, the RAM read and the output FIFO. It joins the count in t + 2,
  // so an AW granted on it is valid in t + 3 at the earliest and W never
  // waits inside a started burst.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
    end else if (buffer_clear_i) begin
      pushed_q <= 1'b0;
    end else begin
      pushed_q <= buffer_push;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unclaimed_q <= '0;
    end else if (buffer_clear_i) begin
      unclaimed_q <= '0;
    end else if (pushed_q || burst_take_i) begin
      unclaimed_q <= unclaimed_q + BUF_LEVEL_W'(pushed_q) -
          (burst_take_i ? BUF_LEVEL_W'(burst_o.beats) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else if (buffer_clear_i) begin
      claimed_q <= '0;
    end else if (burst_take_i || beat_take_i) begin
      claimed_q <= claimed_q + (burst_take_i ? BUF_LEVEL_W'(burst_o.beats) : '0)
          - BUF_LEVEL_W'(beat_take_i);
    end
  end

  // ===========================================================================
  // B responses owed
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (burst_take_i != resp_i) begin
      outstanding_q <= burst_take_i ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign idle_o = split_idle && (buffer_level == '0) && (outstanding_q == '0);

endmodule : wv_mem_wr_chan
