// =============================================================================
// wv_mem_split.sv : DMA command queue and burst splitter
// =============================================================================

module wv_mem_split
  import wv_pkg::*;
  import wv_mem_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          clear_i,
    input  logic          cmd_valid_i,
    output logic          cmd_ready_o,
    input  wv_dma_cmd_t   cmd_i,
    output logic          burst_valid_o,
    output wv_mem_burst_t burst_o,
    input  logic          burst_take_i,
    output logic          idle_o
);

  localparam int unsigned PAGE_BEATS_W = $clog2(AXI_PAGE_BYTES / AXI_BEAT_BYTES + 1);

  wv_dma_cmd_t                     queue_head;
  logic                            queue_valid;
  logic                            queue_pop;
  logic                            queue_ready;
  logic                            active_q;
  axi_addr_t                       addr_q;
  logic        [  DMA_BEATS_W-1:0] remain_q;
  logic        [BURST_BEATS_W-1:0] beats_q;
  logic                            final_burst;
  logic        [ PAGE_BEATS_W-1:0] page_next;
  axi_addr_t                       addr_next;
  logic        [  DMA_BEATS_W-1:0] remain_next;
  axi_addr_t                       head_addr;

  // ===========================================================================
  // Command queue
  // ===========================================================================
  wv_fifo #(
      .WIDTH($bits(wv_dma_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(cmd_valid_i && !clear_i),
      .push_ready_o(queue_ready),
      .push_data_i (cmd_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      /* verilator lint_off PINCONNECTEMPTY */  // level not needed here
      .level_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cmd_ready_o = queue_ready && !clear_i;

  // ===========================================================================
  // Burst size
  // ===========================================================================
  // A burst ends at 16 beats, at the end of the command or at a 4 KB page.
  // The size is held in a register beside the address and the remaining
  // count, so that the arbiter sees it straight from a flop.
  function automatic logic [BURST_BEATS_W-1:0] burst_size(logic [7:0] page_beat,
                                                          logic [DMA_BEATS_W-1:0] remain);
    logic [ PAGE_BEATS_W-1:0] page_left;
    logic [BURST_BEATS_W-1:0] size;
    page_left = PAGE_BEATS_W'(AXI_PAGE_BYTES / AXI_BEAT_BYTES) - PAGE_BEATS_W'(page_beat);
    size = BURST_BEATS_W'(AXI_MAX_BEATS);
    if (remain < DMA_BEATS_W'(size)) begin
      size = BURST_BEATS_W'(remain);
    end
    if (page_left < PAGE_BEATS_W'(size)) begin
      size = BURST_BEATS_W'(page_left);
    end
    return size;
  endfunction

  // A burst never crosses a page, so the page number only steps by one when
  // the burst ends on the page boundary.
  assign page_next = PAGE_BEATS_W'(addr_q[11:4]) + PAGE_BEATS_W'(beats_q);
  assign addr_next = {
    page_next[PAGE_BEATS_W-1] ? addr_q[AXI_ADDR_W-1:12] + 1'b1 : addr_q[AXI_ADDR_W-1:12],
    page_next[PAGE_BEATS_W-2:0],
    4'b0000
  };
  assign remain_next = remain_q - DMA_BEATS_W'(beats_q);
  assign head_addr = {queue_head.addr[AXI_ADDR_W-1:4], 4'b0000};

  assign final_burst = (remain_q == DMA_BEATS_W'(beats_q));
  assign burst_valid_o = active_q && !clear_i;
  assign burst_o = '{addr: addr_q, beats: beats_q, last: final_burst};

  // Next command loads as the final burst of the current one is taken
  assign queue_pop = !clear_i && (!active_q || (burst_take_i && final_burst));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      addr_q   <= '0;
      remain_q <= '0;
      beats_q  <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
    end else if (queue_pop) begin
      active_q <= queue_valid && (queue_head.beats != '0);
      addr_q   <= head_addr;
      remain_q <= queue_head.beats;
      beats_q  <= burst_size(head_addr[11:4], queue_head.beats);
    end else if (burst_take_i) begin
      addr_q   <= addr_next;
      remain_q <= remain_next;
      beats_q  <= burst_size(addr_next[11:4], remain_next);
    end
  end

  assign idle_o = !active_q && !queue_valid;

endmodule : wv_mem_split
