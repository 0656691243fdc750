// =============================================================================
// wv_tq_rate.sv : coefficient rate of every transform block
// =============================================================================

module wv_tq_rate
  import wv_pkg::*;
  import wv_prob_cost_pkg::*;
  import wv_tq_rate_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    // The cost tables of a new frame are in place
    input  logic                                     frame_start_i,
    // Requests as the unit takes them
    input  logic                                     req_take_i,
    /* verilator lint_off UNUSEDSIGNAL */  // qindex, pass and tag are not needed
    input  wv_tq_req_t                               req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Level beats as the paths deliver them
    output logic                                     coef_ready_o,
    input  logic                                     coef_take_i,
    input  logic       [   TQ_LANES-1:0][COEF_W-1:0] coef_i,
    // Rate of the oldest block, popped with its result
    output logic                                     rate_valid_o,
    output logic       [     RATE_W-1:0]             rate_o,
    input  logic                                     rate_take_i,
    // Cost tables
    output logic                                     tq_prob_cost_en_o,
    output logic       [BAND_ADDR_W-1:0]             tq_prob_cost_addr_o,
    input  logic       [     BAND_W-1:0]             prob_tq_cost_i
);

  localparam int unsigned INFO_DEPTH = 32;
  localparam int unsigned RATE_DEPTH = 40;
  localparam int unsigned RATE_LEVEL_W = $clog2(RATE_DEPTH + 1);
  localparam int unsigned LOCK_W = 6;

  // ===========================================================================
  // Request fields, one queue for the raster pass and one for the loader
  // ===========================================================================
  // Queue levels and readies no logic needs: the queues cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [        5:0] info_level;
  logic          [        5:0] slice_level;
  logic          [        5:0] assign_level;
  logic                        info_push_ready;
  logic                        slice_push_ready;
  logic                        rate_push_ready;
  logic                        ready_push_ready;
  logic                        base_push_ready;
  logic                        base_valid;
  logic          [        2:0] ready_level;
  logic          [        3:0] base_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wv_rate_info_t               req_info;
  wv_rate_info_t               info_head;
  logic                        info_valid;
  logic                        info_pop;
  logic          [SLICE_W-1:0] slice_head;
  logic                        slice_valid;
  logic                        slice_pop;

  assign req_info.tx_size  = req_i.tx_size;
  assign req_info.tx_type  = req_i.tx_type;
  assign req_info.chroma   = req_i.chroma;
  assign req_info.is_inter = req_i.is_inter;
  assign req_info.nz_ctx   = req_i.nz_ctx;

  // Both queues are as deep as the unit's request order queue, so neither
  // is ever full when a request is taken.
  wv_fifo #(
      .WIDTH($bits(wv_rate_info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(req_take_i),
      .push_ready_o(info_push_ready),
      .push_data_i (req_info),
      .pop_valid_o (info_valid),
      .pop_ready_i (info_pop),
      .pop_data_o  (info_head),
      .level_o     (info_level)
  );

  wv_fifo #(
      .WIDTH(SLICE_W),
      .DEPTH(INFO_DEPTH)
  ) u_slice_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(req_take_i),
      .push_ready_o(slice_push_ready),
      .push_data_i ({req_i.tx_size, req_i.chroma, req_i.is_inter}),
      .pop_valid_o (slice_valid),
      .pop_ready_i (slice_pop),
      .pop_data_o  (slice_head),
      .level_o     (slice_level)
  );

  // ===========================================================================
  // Slice loader, two held slices
  // ===========================================================================
  // A block is assigned a held slice before its scan pass. A miss reloads a
  // slot no waiting block uses, six band reads of two cycles each, pipelined.
  wv_coef_cost_t [1:0][  BANDS-1:0][BAND_CTXS-1:0] slice_q;
  logic          [1:0][SLICE_W-1:0]                slot_tag_q;
  logic          [1:0]                             slot_valid_q;
  logic          [1:0][ LOCK_W-1:0]                slot_lock_q;
  logic                                            slot_recent_q;
  logic                                            load_busy_q;
  logic                                            load_slot_q;
  logic          [2:0]                             load_band_q;
  logic          [1:0]                             resp_valid_q;
  logic          [1:0][        2:0]                resp_band_q;
  logic          [1:0]                             hit;
  logic                                            victim;
  logic                                            victim_free;
  logic                                            assign_push;
  logic                                            assign_ready;
  logic                                            assign_slot;
  logic                                            load_start;
  logic          [1:0]                             slot_release;

  assign hit[0] = slot_valid_q[0] && (slot_tag_q[0] == slice_head);
  assign hit[1] = slot_valid_q[1] && (slot_tag_q[1] == slice_head);

  // The slot not used last, unless a waiting block holds it
  always_comb begin
    victim = !slot_recent_q;
    if (slot_lock_q[victim] != '0) victim = slot_recent_q;
    victim_free = (slot_lock_q[victim] == '0);
  end

  // A new load waits for the last response of the one before
  logic loader_idle;

  assign loader_idle = !load_busy_q && (resp_valid_q == '0);
  assign assign_push = slice_valid && (hit != '0) && assign_ready && loader_idle;
  assign assign_slot = hit[1];
  assign slice_pop = assign_push;
  assign load_start = slice_valid && (hit == '0) && loader_idle && victim_free;

  assign tq_prob_cost_en_o = load_busy_q;
  assign tq_prob_cost_addr_o = BAND_ADDR_W'(slot_tag_q[load_slot_q] * BANDS + load_band_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_tag_q    <= '0;
      slot_recent_q <= 1'b0;
      load_busy_q   <= 1'b0;
      load_slot_q   <= 1'b0;
      load_band_q   <= '0;
      resp_valid_q  <= '0;
      resp_band_q   <= '0;
    end else if (clear_i || frame_start_i) begin
      slot_valid_q <= '0;
      load_busy_q  <= 1'b0;
      resp_valid_q <= '0;
    end else begin
      if (load_start) begin
        load_busy_q          <= 1'b1;
        load_slot_q          <= victim;
        load_band_q          <= '0;
        slot_valid_q[victim] <= 1'b0;
        slot_tag_q[victim]   <= slice_head;
      end else if (load_busy_q) begin
        load_band_q <= load_band_q + 1'b1;
        if (load_band_q == 3'(BANDS - 1)) begin
          load_busy_q <= 1'b0;
        end
      end
      resp_valid_q <= {resp_valid_q[0], load_busy_q};
      resp_band_q  <= {resp_band_q[0], load_band_q};
      if (resp_valid_q[1] && (resp_band_q[1] == 3'(BANDS - 1))) begin
        slot_valid_q[load_slot_q] <= 1'b1;
      end
      if (assign_push) begin
        slot_recent_q <= assign_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_valid_q[1]) begin
      slice_q[load_slot_q][resp_band_q[1]] <= prob_tq_cost_i;
    end
  end

  // Blocks assigned to each slot and not yet through their scan pass
  for (genvar slot = 0; slot < 2; slot++) begin : g_lock
    logic lock_add;
    assign lock_add = assign_push && (assign_slot == 1'(slot));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_lock_q[slot] <= '0;
      end else if (clear_i) begin
        slot_lock_q[slot] <= '0;
      end else if (lock_add && !slot_release[slot]) begin
        slot_lock_q[slot] <= slot_lock_q[slot] + 1'b1;
      end else if (!lock_add && slot_release[slot]) begin
        slot_lock_q[slot] <= slot_lock_q[slot] - 1'b1;
      end
    end
  end

  logic assign_valid;
  logic assign_head;
  logic assign_pop;

  wv_fifo #(
      .WIDTH(1),
      .DEPTH(INFO_DEPTH)
  ) u_assign_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(assign_push),
      .push_ready_o(assign_ready),
      .push_data_i (assign_slot),
      .pop_valid_o (assign_valid),
      .pop_ready_i (assign_pop),
      .pop_data_o  (assign_head),
      .level_o     (assign_level)
  );

  // ===========================================================================
  // Raster pass: beats into the store
  // ===========================================================================
  // A block takes the lowest free buffer that holds its size at its first
  // beat. Buffers go back in block order through the ready queue.
  localparam int unsigned BUFS = 4;
  localparam int unsigned SMALL_BUF = 3;
  localparam int unsigned READY_DEPTH = 4;
  localparam int unsigned BASE_DEPTH = 8;

  typedef struct packed {
    logic [1:0]      buffer;
    wv_tx_size_e     tx_size;
    logic [SCAN_W:0] eob;
  } ready_t;

  logic          [      BUFS-1:0] buf_busy_q;
  logic          [           1:0] cur_buf_q;
  logic          [           1:0] alloc_buf;
  logic                           alloc_found;
  logic          [           1:0] in_buf;
  logic          [   CHUNK_W-1:0] in_beat_q;
  logic                           in_last;
  logic                           store_we;
  logic          [           1:0] store_wr_buf;
  wv_tx_size_e                    store_size;
  wv_scan_kind_e                  store_kind;
  logic          [   CHUNK_W-1:0] store_beat;
  wv_rate_pos_t  [RATE_LANES-1:0] store_wdata;
  logic                           scan_ready;
  logic          [           1:0] scan_ready_buf;
  logic          [      SCAN_W:0] scan_ready_eob;
  logic                           scan_sum_valid;
  logic          [     SUM_W-1:0] scan_sum;
  logic          [      BUFS-1:0] buf_release;

  always_comb begin
    alloc_buf   = '0;
    alloc_found = 1'b0;
    for (int buffer = BUFS - 1; buffer >= 0; buffer--) begin
      if (!buf_busy_q[buffer] &&
          ((buffer != SMALL_BUF) || (info_head.tx_size inside {TX_4X4, TX_8X8}))) begin
        alloc_buf   = 2'(buffer);
        alloc_found = 1'b1;
      end
    end
  end

  assign in_buf       = (in_beat_q == '0) ? alloc_buf : cur_buf_q;
  assign coef_ready_o = info_valid && ((in_beat_q != '0) || alloc_found);
  assign in_last      = (in_beat_q == wv_tq_pkg::last_beat(info_head.tx_size));
  assign info_pop     = coef_take_i && in_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_buf_q <= '0;
      in_beat_q <= '0;
    end else if (clear_i) begin
      in_beat_q <= '0;
    end else if (coef_take_i) begin
      in_beat_q <= in_last ? '0 : in_beat_q + 1'b1;
      if (in_beat_q == '0) begin
        cur_buf_q <= alloc_buf;
      end
    end
  end

  for (genvar buffer = 0; buffer < BUFS; buffer++) begin : g_buf
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buf_busy_q[buffer] <= 1'b0;
      end else if (clear_i) begin
        buf_busy_q[buffer] <= 1'b0;
      end else if (coef_take_i && (in_beat_q == '0) && (alloc_buf == 2'(buffer))) begin
        buf_busy_q[buffer] <= 1'b1;
      end else if (buf_release[buffer]) begin
        buf_busy_q[buffer] <= 1'b0;
      end
    end
  end

  wv_tq_rate_scan u_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .beat_valid_i(coef_take_i),
      .beat_level_i(coef_i),
      .beat_info_i (info_head),
      .beat_index_i(in_beat_q),
      .beat_last_i (in_last),
      .beat_buf_i  (in_buf),
      .wr_en_o     (store_we),
      .wr_buf_o    (store_wr_buf),
      .wr_size_o   (store_size),
      .wr_kind_o   (store_kind),
      .wr_beat_o   (store_beat),
      .wr_data_o   (store_wdata),
      .ready_o     (scan_ready),
      .ready_buf_o (scan_ready_buf),
      .ready_eob_o (scan_ready_eob),
      .sum_valid_o (scan_sum_valid),
      .sum_o       (scan_sum)
  );

  // Blocks written to the store, oldest first
  ready_t ready_push;
  ready_t ready_head;
  logic   ready_valid;
  logic   ready_pop;

  assign ready_push.buffer  = scan_ready_buf;
  assign ready_push.tx_size = store_size;
  assign ready_push.eob     = scan_ready_eob;

  wv_fifo #(
      .WIDTH($bits(ready_t)),
      .DEPTH(READY_DEPTH)
  ) u_ready_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(scan_ready),
      .push_ready_o(ready_push_ready),
      .push_data_i (ready_push),
      .pop_valid_o (ready_valid),
      .pop_ready_i (ready_pop),
      .pop_data_o  (ready_head),
      .level_o     (ready_level)
  );

  // Sign and extra-bit costs, oldest first
  logic [SUM_W-1:0] base_head;
  logic             base_take;

  wv_fifo #(
      .WIDTH(SUM_W),
      .DEPTH(BASE_DEPTH)
  ) u_base_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(scan_sum_valid),
      .push_ready_o(base_push_ready),
      .push_data_i (scan_sum),
      .pop_valid_o (base_valid),
      .pop_ready_i (base_take),
      .pop_data_o  (base_head),
      .level_o     (base_level)
  );

  // ===========================================================================
  // Scan pass: chunks of the oldest written block
  // ===========================================================================
  logic                            chunk_busy_q;
  logic         [     CHUNK_W-1:0] chunk_q;
  logic         [     CHUNK_W-1:0] chunk_last_q;
  logic                            chunk_slot_q;
  ready_t                          chunk_block_q;
  ready_t                          chunk_block;
  logic                            chunk_slot;
  logic                            chunk_start;
  logic                            chunk_valid;
  logic                            chunk_last;
  logic         [     CHUNK_W-1:0] start_last;
  wv_rate_pos_t [  RATE_LANES-1:0] chunk_pos;
  logic         [RATE_LEVEL_W-1:0] rate_level;
  logic         [             2:0] in_flight_q;
  logic                            rate_push;
  logic         [      RATE_W-1:0] rate_push_data;

  // Chunks up to the one holding the end of block, or the last of the block
  logic         [       CHUNK_W:0] full_last;
  logic         [       CHUNK_W:0] eob_chunk;

  always_comb begin
    unique case (ready_head.tx_size)
      TX_4X4:   full_last = (CHUNK_W + 1)'(0);
      TX_8X8:   full_last = (CHUNK_W + 1)'(1);
      TX_16X16: full_last = (CHUNK_W + 1)'(7);
      default:  full_last = (CHUNK_W + 1)'(31);
    endcase
    eob_chunk  = ready_head.eob[SCAN_W:5];
    start_last = CHUNK_W'((eob_chunk < full_last) ? eob_chunk : full_last);
  end

  assign chunk_start = !chunk_busy_q && ready_valid && assign_valid &&
                       (32'(rate_level) + 32'(in_flight_q) < RATE_DEPTH);
  assign ready_pop = chunk_start;
  assign assign_pop = chunk_start;
  assign chunk_valid = chunk_start || chunk_busy_q;
  assign chunk_last = chunk_start ? (start_last == '0) : (chunk_q == chunk_last_q);
  assign chunk_block = chunk_start ? ready_head : chunk_block_q;
  assign chunk_slot = chunk_start ? assign_head : chunk_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_busy_q  <= 1'b0;
      chunk_q       <= '0;
      chunk_last_q  <= '0;
      chunk_slot_q  <= 1'b0;
      chunk_block_q <= '0;
    end else if (clear_i) begin
      chunk_busy_q <= 1'b0;
      chunk_q      <= '0;
    end else begin
      if (chunk_start) begin
        chunk_slot_q  <= assign_head;
        chunk_last_q  <= start_last;
        chunk_block_q <= ready_head;
      end
      if (chunk_valid) begin
        chunk_q      <= chunk_last ? '0 : chunk_q + 1'b1;
        chunk_busy_q <= !chunk_last;
      end
    end
  end

  // A buffer is free once its last chunk is read
  always_comb begin
    buf_release = '0;
    if (chunk_valid && chunk_last) begin
      buf_release[chunk_block.buffer] = 1'b1;
    end
  end

  wv_tq_rate_store u_store (
      .clk_i     (clk_i),
      .wr_en_i   (store_we),
      .wr_buf_i  (store_wr_buf),
      .wr_size_i (store_size),
      .wr_kind_i (store_kind),
      .wr_beat_i (store_beat),
      .wr_data_i (store_wdata),
      .rd_buf_i  (chunk_block.buffer),
      .rd_chunk_i(chunk_q),
      .rd_data_o (chunk_pos)
  );

  // The slot is released once the last chunk has read its components
  logic release_q;
  logic release_slot_q;
  logic release_d1_q;
  logic release_slot_d1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q    <= 1'b0;
      release_d1_q <= 1'b0;
    end else if (clear_i) begin
      release_q    <= 1'b0;
      release_d1_q <= 1'b0;
    end else begin
      release_q    <= chunk_valid && chunk_last;
      release_d1_q <= release_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_valid && chunk_last) begin
      release_slot_q <= chunk_slot;
    end
    release_slot_d1_q <= release_slot_q;
  end

  assign slot_release[0] = release_d1_q && !release_slot_d1_q;
  assign slot_release[1] = release_d1_q && release_slot_d1_q;

  wv_tq_rate_sum u_sum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .chunk_valid_i(chunk_valid),
      .chunk_first_i(chunk_start),
      .chunk_last_i (chunk_last),
      .chunk_index_i(chunk_q),
      .chunk_size_i (chunk_block.tx_size),
      .chunk_eob_i  (chunk_block.eob),
      .chunk_pos_i  (chunk_pos),
      .chunk_slot_i (chunk_slot),
      .slice_i      (slice_q),
      .base_i       (base_head),
      .base_take_o  (base_take),
      .rate_valid_o (rate_push),
      .rate_o       (rate_push_data)
  );

  // Blocks between the chunk reads and the rate queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (clear_i) begin
      in_flight_q <= '0;
    end else if (chunk_start && !rate_push) begin
      in_flight_q <= in_flight_q + 1'b1;
    end else if (!chunk_start && rate_push) begin
      in_flight_q <= in_flight_q - 1'b1;
    end
  end

  // ===========================================================================
  // Rates in block order
  // ===========================================================================
  // A rate that finds the queue empty is offered in the cycle it is formed.
  logic              rate_fifo_valid;
  logic [RATE_W-1:0] rate_fifo_head;
  logic              rate_bypass;

  assign rate_bypass  = rate_push && !rate_fifo_valid && rate_take_i;
  assign rate_valid_o = rate_fifo_valid || rate_push;
  assign rate_o       = rate_fifo_valid ? rate_fifo_head : rate_push_data;

  wv_fifo #(
      .WIDTH(RATE_W),
      .DEPTH(RATE_DEPTH)
  ) u_rate_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(rate_push && !rate_bypass),
      .push_ready_o(rate_push_ready),
      .push_data_i (rate_push_data),
      .pop_valid_o (rate_fifo_valid),
      .pop_ready_i (rate_take_i && rate_fifo_valid),
      .pop_data_o  (rate_fifo_head),
      .level_o     (rate_level)
  );

endmodule : wv_tq_rate
