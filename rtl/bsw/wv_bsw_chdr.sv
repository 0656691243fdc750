// =============================================================================
// wv_bsw_chdr.sv : compressed header bins
// =============================================================================

module wv_bsw_chdr
  import wv_pkg::*;
  import wv_bsw_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           start_i,
    input  logic                           inter_i,
    // Update store of the probability engine, two cycles of latency
    output logic                           bsw_prob_upd_en_o,
    output logic         [PROB_ADDR_W-1:0] bsw_prob_upd_addr_o,
    input  logic         [            8:0] prob_bsw_upd_data_i,
    input  logic         [            3:0] prob_bsw_upd_tx_i,
    // Bins to coder 0
    output logic                           cmd_valid_o,
    input  logic                           cmd_ready_i,
    output wv_bool_cmd_t                   cmd_o
);

  localparam int unsigned TX_ENTRIES = 396;
  localparam int unsigned TX_BYTES = 432;
  localparam int unsigned SKIP_ENTRIES = 3;
  localparam int unsigned INTER_ENTRIES = 184;
  localparam int unsigned INTER_RUNS = 21;
  localparam int unsigned INTER_RUN_W = 5;
  localparam int unsigned INTER_LEN_W = 6;
  localparam int unsigned ENTRY_W = 9;
  localparam int unsigned QUEUE_W = UPD_ENTRY_W + 1;  // entry and its 7-bit coding
  localparam int unsigned MV_VALUE_BITS = 7;
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned LEVEL_W = $clog2(FETCH_DEPTH + 1);
  localparam int unsigned CODE_BITS_W = 16;  // the bin index is a 4-bit count
  localparam logic [7:0] UPDATE_PROB = 8'd252;
  localparam logic [7:0] HALF_PROB = 8'd128;

  // Lowest transform size from a given one whose update_probs is set
  function automatic logic [1:0] tx_first(input logic [COEF_TX_SIZES-1:0] set,
                                          input logic [2:0] from);
    logic [1:0] first;
    first = 2'd3;
    for (int size = COEF_TX_SIZES - 1; size >= 0; size--) begin
      if (set[size] && (3'(size) >= from)) begin
        first = 2'(size);
      end
    end
    return first;
  endfunction

  function automatic logic tx_more(input logic [COEF_TX_SIZES-1:0] set, input logic [1:0] size);
    return (set & ~((4'd2 << size) - 4'd1)) != '0;
  endfunction

  function automatic logic [PROB_ADDR_W-1:0] coef_base(input logic [1:0] size);
    return PROB_ADDR_W'(PROB_OFS_COEF) + PROB_ADDR_W'(size) * PROB_ADDR_W'(TX_BYTES);
  endfunction

  // ===========================================================================
  // Inter-frame entries
  // ===========================================================================
  // Runs of consecutive context offsets in the decoder's order. Partition
  // rows are coded from the 8x8 level, which the context stores last, and
  // the motion vector groups interleave the two components.
  typedef struct packed {
    logic [PROB_ADDR_W-1:0] base;
    logic [INTER_LEN_W-1:0] length;
    logic                   mv;
  } inter_run_t;

  function automatic inter_run_t inter_run(input logic [INTER_RUN_W-1:0] run);
    inter_run_t entry;
    unique case (run)
      5'd0:    entry = '{PROB_ADDR_W'(PROB_OFS_INTER_MODE), 6'd21, 1'b0};
      5'd1:    entry = '{PROB_ADDR_W'(PROB_OFS_INTRA_INTER), 6'd4, 1'b0};
      5'd2:    entry = '{PROB_ADDR_W'(PROB_OFS_SINGLE_REF), 6'd10, 1'b0};
      5'd3:    entry = '{PROB_ADDR_W'(PROB_OFS_Y_MODE), 6'd36, 1'b0};
      5'd4:    entry = '{PROB_ADDR_W'(PROB_OFS_PARTITION + 36), 6'd12, 1'b0};
      5'd5:    entry = '{PROB_ADDR_W'(PROB_OFS_PARTITION + 24), 6'd12, 1'b0};
      5'd6:    entry = '{PROB_ADDR_W'(PROB_OFS_PARTITION + 12), 6'd12, 1'b0};
      5'd7:    entry = '{PROB_ADDR_W'(PROB_OFS_PARTITION), 6'd12, 1'b0};
      5'd8:    entry = '{PROB_ADDR_W'(PROB_OFS_MV_JOINT), 6'd3, 1'b1};
      5'd9:    entry = '{PROB_ADDR_W'(PROB_OFS_MV_SIGN), 6'd1, 1'b1};
      5'd10:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_CLASS), 6'd10, 1'b1};
      5'd11:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_CLASS0), 6'd1, 1'b1};
      5'd12:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_BITS), 6'd10, 1'b1};
      5'd13:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_SIGN + 1), 6'd1, 1'b1};
      5'd14:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_CLASS + 10), 6'd10, 1'b1};
      5'd15:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_CLASS0 + 1), 6'd1, 1'b1};
      5'd16:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_BITS + 10), 6'd10, 1'b1};
      5'd17:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_CLASS0_FP), 6'd6, 1'b1};
      5'd18:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_FP), 6'd3, 1'b1};
      5'd19:   entry = '{PROB_ADDR_W'(PROB_OFS_MV_CLASS0_FP + 6), 6'd6, 1'b1};
      default: entry = '{PROB_ADDR_W'(PROB_OFS_MV_FP + 3), 6'd3, 1'b1};
    endcase
    return entry;
  endfunction

  // ===========================================================================
  // Entry fetch
  // ===========================================================================
  // Entries are read in the order they are coded: the coded coefficient
  // probabilities of every size whose update_probs is set, the skip
  // probabilities, then on inter frames the runs above. Credits keep the
  // read latency inside the queue.
  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_COEF,
    FETCH_SKIP,
    FETCH_INTER
  } fetch_state_e;

  fetch_state_e                     fetch_state_q;
  logic         [              1:0] fetch_tx_q;
  logic         [  PROB_ADDR_W-1:0] fetch_addr_q;
  logic         [              1:0] fetch_node_q;
  logic         [              2:0] fetch_ctx_q;
  logic         [              2:0] fetch_band_q;
  logic         [              8:0] fetch_count_q;
  logic         [COEF_TX_SIZES-1:0] fetch_tx_set_q;
  logic                             fetch_inter_q;
  logic         [  INTER_RUN_W-1:0] fetch_run_q;
  logic         [  INTER_LEN_W-1:0] fetch_run_count_q;
  logic         [  INTER_LEN_W-1:0] fetch_run_length;
  logic                             fetch_run_mv;
  logic         [              1:0] inflight_q;
  logic                             fetch;
  logic                             coded;
  logic         [      LEVEL_W-1:0] queue_level;
  logic                             rd_valid_q;
  logic                             data_valid_q;

  assign coded = !((fetch_band_q == 3'd0) && (fetch_ctx_q >= 3'd3));
  assign fetch = (fetch_state_q != FETCH_IDLE) &&
                 ((32'(queue_level) + 32'(inflight_q)) < FETCH_DEPTH) &&
                 ((fetch_state_q != FETCH_COEF) || coded);
  assign fetch_run_length = inter_run(fetch_run_q).length;
  assign fetch_run_mv = inter_run(fetch_run_q).mv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q     <= FETCH_IDLE;
      fetch_tx_q        <= '0;
      fetch_addr_q      <= '0;
      fetch_node_q      <= '0;
      fetch_ctx_q       <= '0;
      fetch_band_q      <= '0;
      fetch_count_q     <= '0;
      fetch_tx_set_q    <= '0;
      fetch_inter_q     <= 1'b0;
      fetch_run_q       <= '0;
      fetch_run_count_q <= '0;
    end else if (clear_i) begin
      fetch_state_q <= FETCH_IDLE;
    end else if (start_i) begin
      fetch_tx_set_q <= prob_bsw_upd_tx_i;
      fetch_inter_q  <= inter_i;
      fetch_run_q    <= '0;
      fetch_run_count_q <= '0;
      fetch_node_q   <= '0;
      fetch_ctx_q    <= '0;
      fetch_band_q   <= '0;
      fetch_count_q  <= '0;
      if (prob_bsw_upd_tx_i != '0) begin
        fetch_state_q <= FETCH_COEF;
        fetch_tx_q    <= tx_first(prob_bsw_upd_tx_i, 3'd0);
        fetch_addr_q  <= coef_base(tx_first(prob_bsw_upd_tx_i, 3'd0));
      end else begin
        fetch_state_q <= FETCH_SKIP;
        fetch_addr_q  <= PROB_ADDR_W'(PROB_OFS_SKIP);
      end
    end else if (fetch_state_q == FETCH_COEF) begin
      // Uncoded positions are stepped over without a read
      if (fetch || !coded) begin
        fetch_addr_q <= fetch_addr_q + 1'b1;
        fetch_node_q <= (fetch_node_q == 2'd2) ? 2'd0 : fetch_node_q + 1'b1;
        if (fetch_node_q == 2'd2) begin
          fetch_ctx_q <= (fetch_ctx_q == 3'd5) ? 3'd0 : fetch_ctx_q + 1'b1;
          if (fetch_ctx_q == 3'd5) begin
            fetch_band_q <= (fetch_band_q == 3'd5) ? 3'd0 : fetch_band_q + 1'b1;
          end
        end
        fetch_count_q <= fetch_count_q + 1'b1;
        if (fetch_count_q == 9'(TX_BYTES - 1)) begin
          fetch_count_q <= '0;
          if (tx_more(fetch_tx_set_q, fetch_tx_q)) begin
            fetch_tx_q   <= tx_first(fetch_tx_set_q, 3'(fetch_tx_q) + 3'd1);
            fetch_addr_q <= coef_base(tx_first(fetch_tx_set_q, 3'(fetch_tx_q) + 3'd1));
          end else begin
            fetch_state_q <= FETCH_SKIP;
            fetch_addr_q  <= PROB_ADDR_W'(PROB_OFS_SKIP);
          end
        end
      end
    end else if (fetch_state_q == FETCH_SKIP) begin
      if (fetch) begin
        fetch_addr_q  <= fetch_addr_q + 1'b1;
        fetch_count_q <= fetch_count_q + 1'b1;
        if (fetch_count_q == 9'(SKIP_ENTRIES - 1)) begin
          fetch_state_q <= fetch_inter_q ? FETCH_INTER : FETCH_IDLE;
          fetch_addr_q  <= inter_run(INTER_RUN_W'(0)).base;
        end
      end
    end else if (fetch_state_q == FETCH_INTER) begin
      if (fetch) begin
        fetch_addr_q      <= fetch_addr_q + 1'b1;
        fetch_run_count_q <= fetch_run_count_q + 1'b1;
        if (fetch_run_count_q == fetch_run_length - 1'b1) begin
          fetch_run_count_q <= '0;
          fetch_run_q       <= fetch_run_q + 1'b1;
          fetch_addr_q      <= inter_run(fetch_run_q + 1'b1).base;
          if (fetch_run_q == INTER_RUN_W'(INTER_RUNS - 1)) begin
            fetch_state_q <= FETCH_IDLE;
          end
        end
      end
    end
  end

  assign bsw_prob_upd_en_o   = fetch;
  assign bsw_prob_upd_addr_o = fetch_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= 1'b0;
      data_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      rd_valid_q   <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      rd_valid_q   <= fetch;
      data_valid_q <= rd_valid_q;
    end
  end

  // Coding of each read, aligned with the read data
  logic rd_mv_q;
  logic data_mv_q;

  always_ff @(posedge clk_i) begin
    rd_mv_q   <= (fetch_state_q == FETCH_INTER) && fetch_run_mv;
    data_mv_q <= rd_mv_q;
  end

  // ===========================================================================
  // Entry queue
  // ===========================================================================
  logic                   queue_pop;
  logic                   queue_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the credits keep room for every read
  logic                   queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    QUEUE_W-1:0] queue_word;
  logic [UPD_ENTRY_W-1:0] queue_data;
  logic                   queue_mv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (clear_i || start_i) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 2'(fetch) - 2'(data_valid_q);
    end
  end

  wv_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(FETCH_DEPTH)
  ) u_entry_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i || start_i),
      .push_valid_i(data_valid_q),
      .push_ready_o(queue_push_ready),
      .push_data_i ({data_mv_q, prob_bsw_upd_data_i}),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_word),
      .level_o     (queue_level)
  );

  assign queue_mv   = queue_word[UPD_ENTRY_W];
  assign queue_data = queue_word[UPD_ENTRY_W-1:0];

  // ===========================================================================
  // Bins
  // ===========================================================================
  typedef enum logic [2:0] {
    BIN_IDLE,
    BIN_FIXED,
    BIN_TX_FLAG,
    BIN_ENTRY,
    BIN_CODE,
    BIN_FLUSH
  } bin_state_e;

  bin_state_e                     bin_state_q;
  bin_state_e                     bin_state_d;
  logic       [              1:0] fixed_q;
  logic       [              1:0] tx_q;
  logic       [              1:0] tx_d;
  logic       [COEF_TX_SIZES-1:0] tx_set_q;
  logic                           skip_group_q;
  logic                           skip_group_d;
  logic                           inter_group_q;
  logic                           inter_group_d;
  logic       [      ENTRY_W-1:0] entry_q;
  logic       [      ENTRY_W-1:0] entry_d;
  logic                           entry_last_q;
  logic       [  CODE_BITS_W-1:0] code_bits_q;
  logic       [              3:0] code_left_q;
  logic                           inter_frame_q;
  logic                           bin_take;
  logic                           entry_last;
  logic                           entry_done;
  logic                           done_last;
  logic       [  CODE_BITS_W-1:0] code_bits;
  logic       [              3:0] code_len;

  assign bin_take = cmd_valid_o && cmd_ready_i;
  assign entry_last = inter_group_q ? (entry_q == ENTRY_W'(INTER_ENTRIES - 1)) :
                      skip_group_q  ? (entry_q == ENTRY_W'(SKIP_ENTRIES - 1)) :
                                      (entry_q == ENTRY_W'(TX_ENTRIES - 1));
  assign queue_pop = (bin_state_q == BIN_ENTRY) && bin_take;

  // Update code to bins, right-aligned and sent from bit code_len - 1 down
  always_comb begin
    logic [7:0] code;
    logic [7:0] offset;
    code      = queue_data[7:0];
    code_bits = '0;
    code_len  = '0;
    offset    = '0;
    if (queue_mv) begin
      code_len  = 4'(MV_VALUE_BITS);
      code_bits = CODE_BITS_W'(code[MV_VALUE_BITS-1:0]);
    end else if (code < 8'd16) begin
      code_len  = 4'd5;
      code_bits = CODE_BITS_W'({1'b0, code[3:0]});
    end else if (code < 8'd32) begin
      offset    = code - 8'd16;
      code_len  = 4'd6;
      code_bits = CODE_BITS_W'({2'b10, offset[3:0]});
    end else if (code < 8'd64) begin
      offset    = code - 8'd32;
      code_len  = 4'd8;
      code_bits = CODE_BITS_W'({3'b110, offset[4:0]});
    end else if (code < 8'd129) begin
      offset    = code - 8'd64;
      code_len  = 4'd10;
      code_bits = CODE_BITS_W'({3'b111, offset[6:0]});
    end else begin
      offset    = code - 8'd129;
      code_len  = 4'd11;
      code_bits = CODE_BITS_W'({3'b111, 7'(8'd65 + (offset >> 1)), offset[0]});
    end
  end

  always_comb begin
    cmd_valid_o = 1'b0;
    cmd_o       = '{flush: 1'b0, bit_value: 1'b0, prob: HALF_PROB};
    unique case (bin_state_q)
      BIN_FIXED: begin
        // Marker bit, then tx_mode 3 and tx_mode_select 0
        cmd_valid_o     = 1'b1;
        cmd_o.bit_value = (fixed_q == 2'd1) || (fixed_q == 2'd2);
      end
      BIN_TX_FLAG: begin
        cmd_valid_o     = 1'b1;
        cmd_o.bit_value = tx_set_q[tx_q];
      end
      BIN_ENTRY: begin
        cmd_valid_o     = queue_valid;
        cmd_o.bit_value = queue_data[8];
        cmd_o.prob      = UPDATE_PROB;
      end
      BIN_CODE: begin
        cmd_valid_o     = 1'b1;
        cmd_o.bit_value = code_bits_q[code_left_q-1'b1];
      end
      BIN_FLUSH: begin
        cmd_valid_o = 1'b1;
        cmd_o.flush = 1'b1;
      end
      default: begin
        cmd_valid_o = 1'b0;
      end
    endcase
  end

  // An entry ends with its flag when it is not updated, else with its code
  assign entry_done = bin_take && (((bin_state_q == BIN_ENTRY) && !queue_data[8]) ||
                                   ((bin_state_q == BIN_CODE) && (code_left_q == 4'd1)));
  assign done_last = (bin_state_q == BIN_ENTRY) ? entry_last : entry_last_q;

  always_comb begin
    bin_state_d   = bin_state_q;
    tx_d          = tx_q;
    skip_group_d  = skip_group_q;
    inter_group_d = inter_group_q;
    entry_d       = entry_q;
    if (bin_take) begin
      unique case (bin_state_q)
        BIN_FIXED: begin
          if (fixed_q == 2'd3) begin
            bin_state_d = BIN_TX_FLAG;
          end
        end
        BIN_TX_FLAG: begin
          entry_d = '0;
          if (tx_set_q[tx_q]) begin
            bin_state_d = BIN_ENTRY;
          end else if (tx_q == 2'(COEF_TX_SIZES - 1)) begin
            bin_state_d  = BIN_ENTRY;
            skip_group_d = 1'b1;
          end else begin
            tx_d = tx_q + 1'b1;
          end
        end
        BIN_ENTRY: begin
          if (queue_data[8]) begin
            bin_state_d = BIN_CODE;
          end
        end
        BIN_FLUSH: begin
          bin_state_d = BIN_IDLE;
        end
        default: begin
          bin_state_d = bin_state_q;
        end
      endcase
    end
    if (entry_done) begin
      if (!done_last) begin
        bin_state_d = BIN_ENTRY;
        entry_d     = entry_q + 1'b1;
      end else if (inter_group_q) begin
        bin_state_d = BIN_FLUSH;
      end else if (skip_group_q && inter_frame_q) begin
        bin_state_d   = BIN_ENTRY;
        skip_group_d  = 1'b0;
        inter_group_d = 1'b1;
        entry_d       = '0;
      end else if (skip_group_q) begin
        bin_state_d = BIN_FLUSH;
      end else if (tx_q == 2'(COEF_TX_SIZES - 1)) begin
        bin_state_d  = BIN_ENTRY;
        skip_group_d = 1'b1;
        entry_d      = '0;
      end else begin
        bin_state_d = BIN_TX_FLAG;
        tx_d        = tx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_state_q   <= BIN_IDLE;
      fixed_q       <= '0;
      tx_q          <= '0;
      tx_set_q      <= '0;
      skip_group_q  <= 1'b0;
      inter_group_q <= 1'b0;
      entry_q       <= '0;
      entry_last_q  <= 1'b0;
      code_bits_q   <= '0;
      code_left_q   <= '0;
      inter_frame_q <= 1'b0;
    end else if (clear_i) begin
      bin_state_q <= BIN_IDLE;
    end else if (start_i) begin
      bin_state_q   <= BIN_FIXED;
      fixed_q       <= '0;
      tx_q          <= '0;
      tx_set_q      <= prob_bsw_upd_tx_i;
      skip_group_q  <= 1'b0;
      inter_group_q <= 1'b0;
      entry_q       <= '0;
      inter_frame_q <= inter_i;
    end else begin
      bin_state_q   <= bin_state_d;
      tx_q          <= tx_d;
      skip_group_q  <= skip_group_d;
      inter_group_q <= inter_group_d;
      entry_q       <= entry_d;
      if (bin_take && (bin_state_q == BIN_FIXED)) begin
        fixed_q <= fixed_q + 1'b1;
      end
      if (queue_pop && queue_data[8]) begin
        code_bits_q  <= code_bits;
        code_left_q  <= code_len;
        entry_last_q <= entry_last;
      end else if (bin_take && (bin_state_q == BIN_CODE)) begin
        code_left_q <= code_left_q - 1'b1;
      end
    end
  end

endmodule : wv_bsw_chdr
