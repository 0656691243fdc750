// =============================================================================
// wv_prob_end.sv : frame-end delta updates and backward adaptation
// =============================================================================

module wv_prob_end
  import wv_pkg::*;
  import wv_prob_pkg::*;
  import wv_prob_end_pkg::*;
  import wv_tok_pkg::CNT_W;
  import wv_tok_pkg::CNT_FIELDS;
  import wv_tok_pkg::CNT_ADDR_W;
  import wv_tok_pkg::CNT_WORD_W;
  import wv_tok_pkg::CNT_FIELD_ZERO;
  import wv_tok_pkg::CNT_FIELD_ONE;
  import wv_tok_pkg::CNT_FIELD_TWO;
  import wv_tok_pkg::CNT_FIELD_EOB;
  import wv_tok_pkg::CNT_FIELD_BRANCH;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   stop_i,
    input  logic                   start_i,
    input  logic                   adapt_i,
    input  logic                   inter_i,
    input  logic                   after_key_i,
    output logic                   done_o,
    // Encode working set, one cycle of latency
    output logic                   end_work_re_o,
    output logic [CTX_WADDR_W-1:0] end_work_raddr_o,
    input  logic [          127:0] work_end_rdata_i,
    // Tokenizer counts, one cycle of latency
    output logic                   prob_tok_cnt_en_o,
    output logic [ CNT_ADDR_W-1:0] prob_tok_cnt_addr_o,
    input  logic [ CNT_WORD_W-1:0] tok_prob_cnt_data_i,
    // Frame probabilities and pending context, one word at a time
    output logic                   end_word_we_o,
    output logic [CTX_WADDR_W-1:0] end_word_addr_o,
    output logic [          127:0] end_cur_word_o,
    output logic [          127:0] end_pend_word_o,
    // Update store
    output logic                   end_upd_we_o,
    output logic [PROB_ADDR_W-1:0] end_upd_waddr_o,
    output logic [      UPD_W-1:0] end_upd_wdata_o,
    output logic [   TX_SIZES-1:0] end_upd_tx_o
);

  localparam int unsigned BYTES = CTX_WORDS * 16;
  localparam int unsigned BYTE_W = PROB_ADDR_W;
  localparam int unsigned TOTAL_W = END_TOTAL_W;
  localparam int unsigned PART_W = CNT_W + 3;  // holds the sum of five fields
  localparam int unsigned NUM_W = TOTAL_W + 8;
  localparam int unsigned SAT_W = END_SAT_W;
  localparam int unsigned MASK_W = 15;
  localparam int unsigned COEF_FIRST = PROB_OFS_COEF;
  localparam int unsigned COEF_END = PROB_OFS_COEF + 3 * COEF_CTXS;
  localparam int unsigned CTXS_PER_TX = COEF_CTXS / TX_SIZES;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PASS,
    ST_DRAIN,
    ST_DECIDE,
    ST_DONE
  } state_e;


  // Count source of a byte past the coefficients
  typedef struct packed {
    logic [2:0]            kind;
    logic [1:0]            words;
    logic [CNT_ADDR_W-1:0] word;
    logic [MASK_W-1:0]     zeros;
    logic [MASK_W-1:0]     ones;
  } tail_source_t;

  localparam int unsigned END_ITEM_W = $bits(wv_end_item_t);

  // One count word of a byte on its way to the accumulator
  typedef struct packed {
    wv_end_item_t      item;
    logic [1:0]        step;
    logic              last;
    logic [MASK_W-1:0] zero_mask;
    logic [MASK_W-1:0] one_mask;
  } end_read_t;

  // ===========================================================================
  // Pass sequencer
  // ===========================================================================
  state_e                        state_q;
  logic                          pass_q;
  logic         [      BYTE_W:0] issue_q;
  logic         [           1:0] step_q;
  logic         [           1:0] node_q;
  logic         [           2:0] ctx_q;
  logic         [           2:0] band_q;
  logic         [           7:0] tx_ctx_q;
  logic         [           1:0] tx_q;
  logic         [CNT_ADDR_W-1:0] cnt_word_q;
  logic                          adapt_q;
  logic                          inter_q;
  logic                          after_key_q;
  logic                          issue;
  logic                          issue_last;
  logic                          in_coef;
  logic                          in_tail;
  logic                          coded;
  tail_source_t                  tail;
  wv_end_kind_e                  issue_kind;
  logic                          last_out;

  assign issue   = (state_q == ST_PASS) && (issue_q != (BYTE_W + 1)'(BYTES));
  assign in_coef = (issue_q >= (BYTE_W + 1)'(COEF_FIRST)) && (issue_q < (BYTE_W + 1)'(COEF_END));
  assign in_tail = (issue_q >= (BYTE_W + 1)'(TAIL_FIRST)) && (issue_q < (BYTE_W + 1)'(BYTES));
  assign coded   = !((band_q == 3'd0) && (ctx_q >= 3'd3));

  always_comb begin
    tail = '0;
    if (in_tail) begin
      tail = tail_source_t'(TAIL_SOURCE[BYTE_W'(issue_q-(BYTE_W+1)'(TAIL_FIRST))]);
    end
    if (in_coef) begin
      issue_kind = coded ? KIND_COEF : KIND_NONE;
    end else begin
      issue_kind = wv_end_kind_e'(tail.kind);
    end
  end

  // A byte whose counts span several words takes one cycle a word
  assign issue_last = !in_tail || (step_q == (tail.words - 2'd1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      pass_q      <= 1'b0;
      adapt_q     <= 1'b0;
      inter_q     <= 1'b0;
      after_key_q <= 1'b0;
    end else if (stop_i) begin
      state_q <= ST_IDLE;
      pass_q  <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q     <= ST_PASS;
            pass_q      <= 1'b0;
            adapt_q     <= adapt_i;
            inter_q     <= inter_i;
            after_key_q <= after_key_i;
          end
        end
        ST_PASS: begin
          if (!issue) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (last_out) begin
            state_q <= pass_q ? ST_DONE : ST_DECIDE;
          end
        end
        ST_DECIDE: begin
          state_q <= ST_PASS;
          pass_q  <= 1'b1;
        end
        ST_DONE: begin
          state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Position counters, restarted for each pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q    <= '0;
      step_q     <= '0;
      node_q     <= '0;
      ctx_q      <= '0;
      band_q     <= '0;
      tx_ctx_q   <= '0;
      tx_q       <= '0;
      cnt_word_q <= '0;
    end else if (stop_i || (state_q == ST_IDLE) || (state_q == ST_DECIDE)) begin
      issue_q    <= '0;
      step_q     <= '0;
      node_q     <= '0;
      ctx_q      <= '0;
      band_q     <= '0;
      tx_ctx_q   <= '0;
      tx_q       <= '0;
      cnt_word_q <= '0;
    end else if (issue) begin
      step_q <= issue_last ? 2'd0 : step_q + 2'd1;
      if (issue_last) begin
        issue_q <= issue_q + 1'b1;
      end
      if (in_coef) begin
        node_q <= (node_q == 2'd2) ? 2'd0 : node_q + 1'b1;
        if (node_q == 2'd2) begin
          cnt_word_q <= cnt_word_q + 1'b1;
          ctx_q      <= (ctx_q == 3'd5) ? 3'd0 : ctx_q + 1'b1;
          if (ctx_q == 3'd5) begin
            band_q <= (band_q == 3'd5) ? 3'd0 : band_q + 1'b1;
          end
          tx_ctx_q <= (tx_ctx_q == 8'(CTXS_PER_TX - 1)) ? 8'd0 : tx_ctx_q + 1'b1;
          if (tx_ctx_q == 8'(CTXS_PER_TX - 1)) begin
            tx_q <= tx_q + 1'b1;
          end
        end
      end
    end
  end

  assign end_work_re_o       = issue;
  assign end_work_raddr_o    = CTX_WADDR_W'(issue_q[BYTE_W-1:4]);
  assign prob_tok_cnt_en_o   = issue && (issue_kind != KIND_NONE);
  assign prob_tok_cnt_addr_o = in_coef ? cnt_word_q : tail.word + CNT_ADDR_W'(step_q);

  // ===========================================================================
  // Read stage
  // ===========================================================================
  logic      rd_valid_q;
  end_read_t rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else if (stop_i) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd_q            <= '0;
      rd_q.item.index <= BYTE_W'(issue_q);
      rd_q.item.kind  <= issue_kind;
      rd_q.item.node  <= node_q;
      rd_q.item.tx    <= tx_q;
      rd_q.step       <= step_q;
      rd_q.last       <= issue_last;
      rd_q.zero_mask  <= tail.zeros;
      rd_q.one_mask   <= tail.ones;
    end
  end

  // The RAM outputs are registered before any arithmetic
  logic                       word_valid_q;
  end_read_t                  word_q;
  logic      [CNT_WORD_W-1:0] word_counts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
    end else if (stop_i) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      word_q          <= rd_q;
      word_q.item.old <= work_end_rdata_i[rd_q.item.index[3:0]*8+:8];
      word_counts_q   <= tok_prob_cnt_data_i;
    end
  end

  // ===========================================================================
  // Branch counts of one word
  // ===========================================================================
  logic [ CNT_W-1:0] field      [CNT_FIELDS];
  logic [PART_W-1:0] part_zeros;
  logic [PART_W-1:0] part_ones;

  always_comb begin
    logic [MASK_W-1:0] zero_mask;
    logic [MASK_W-1:0] one_mask;
    for (int idx = 0; idx < CNT_FIELDS; idx++) begin
      field[idx] = word_counts_q[idx*CNT_W+:CNT_W];
    end
    zero_mask  = word_q.zero_mask >> (CNT_FIELDS * word_q.step);
    one_mask   = word_q.one_mask >> (CNT_FIELDS * word_q.step);
    part_zeros = '0;
    part_ones  = '0;
    unique case (word_q.item.kind)
      KIND_COEF: begin
        unique case (word_q.item.node)
          2'd0: begin
            part_zeros = PART_W'(field[CNT_FIELD_EOB]);
            part_ones  = PART_W'(field[CNT_FIELD_BRANCH]) - PART_W'(field[CNT_FIELD_EOB]);
          end
          2'd1: begin
            part_zeros = PART_W'(field[CNT_FIELD_ZERO]);
            part_ones  = PART_W'(field[CNT_FIELD_ONE]) + PART_W'(field[CNT_FIELD_TWO]);
          end
          default: begin
            part_zeros = PART_W'(field[CNT_FIELD_ONE]);
            part_ones  = PART_W'(field[CNT_FIELD_TWO]);
          end
        endcase
      end
      KIND_SKIP, KIND_TREE, KIND_MODE, KIND_MV: begin
        for (int idx = 0; idx < CNT_FIELDS; idx++) begin
          part_zeros = part_zeros + (zero_mask[idx] ? PART_W'(field[idx]) : '0);
          part_ones  = part_ones + (one_mask[idx] ? PART_W'(field[idx]) : '0);
        end
      end
      default: begin
        part_zeros = '0;
        part_ones  = '0;
      end
    endcase
  end

  logic                   part_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the masks end here
  end_read_t              part_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [PART_W-1:0] part_zeros_q;
  logic      [PART_W-1:0] part_ones_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else if (stop_i) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_q) begin
      part_q       <= word_q;
      part_zeros_q <= part_zeros;
      part_ones_q  <= part_ones;
    end
  end

  // ===========================================================================
  // Sum over the words of a byte
  // ===========================================================================
  logic [TOTAL_W-1:0] sum_zeros;
  logic [TOTAL_W-1:0] sum_ones;
  logic [TOTAL_W-1:0] run_zeros_q;
  logic [TOTAL_W-1:0] run_ones_q;

  assign sum_zeros = TOTAL_W'(part_zeros_q) + ((part_q.step == '0) ? '0 : run_zeros_q);
  assign sum_ones  = TOTAL_W'(part_ones_q) + ((part_q.step == '0) ? '0 : run_ones_q);

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      run_zeros_q <= sum_zeros;
      run_ones_q  <= sum_ones;
    end
  end

  logic         cnt_valid_q;
  wv_end_item_t cnt_item_q;
  logic         total_valid_q;
  wv_end_item_t total_item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_valid_q   <= 1'b0;
      total_valid_q <= 1'b0;
    end else if (stop_i) begin
      cnt_valid_q   <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      cnt_valid_q   <= part_valid_q && part_q.last;
      total_valid_q <= cnt_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_valid_q && part_q.last) begin
      cnt_item_q       <= part_q.item;
      cnt_item_q.zeros <= sum_zeros;
      cnt_item_q.ones  <= sum_ones;
    end
  end

  // ===========================================================================
  // Total, numerator and saturated count
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (cnt_valid_q) begin
      total_item_q       <= cnt_item_q;
      total_item_q.total <= cnt_item_q.zeros + cnt_item_q.ones;
    end
  end

  logic                     num_valid_q;
  wv_end_item_t             num_item_q;
  logic         [NUM_W-1:0] num_q;
  logic         [SAT_W-1:0] sat_limit;

  assign sat_limit = (total_item_q.kind == KIND_COEF) ? SAT_W'(COUNT_SAT) : SAT_W'(MODE_COUNT_SAT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_valid_q <= 1'b0;
    end else if (stop_i) begin
      num_valid_q <= 1'b0;
    end else begin
      num_valid_q <= total_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (total_valid_q) begin
      num_item_q <= total_item_q;
      num_item_q.sat <= (total_item_q.total > TOTAL_W'(sat_limit)) ? sat_limit :
                                                                    SAT_W'(total_item_q.total);
      num_q <= NUM_W'({total_item_q.zeros, 8'd0}) + NUM_W'(total_item_q.total >> 1);
    end
  end

  // ===========================================================================
  // Divider
  // ===========================================================================
  logic                          div_valid;
  logic         [           8:0] div_quo;
  logic         [END_ITEM_W-1:0] div_tag;
  wv_end_item_t                  div_item;

  wv_prob_div #(
      .NUM_W(NUM_W),
      .DEN_W(TOTAL_W),
      .TAG_W(END_ITEM_W)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (stop_i),
      .in_valid_i (num_valid_q),
      .in_num_i   (num_q),
      .in_den_i   (num_item_q.total),
      .in_tag_i   (num_item_q),
      .out_valid_o(div_valid),
      .out_quo_o  (div_quo),
      .out_tag_o  (div_tag)
  );

  assign div_item = wv_end_item_t'(div_tag);

  // ===========================================================================
  // Costs, gains, update codes and adaptation
  // ===========================================================================
  wv_prob_end_calc u_calc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stop_i         (stop_i),
      .clear_i        (start_i && (state_q == ST_IDLE)),
      .decide_i       (state_q == ST_DECIDE),
      .pass_i         (pass_q),
      .adapt_i        (adapt_q),
      .inter_i        (inter_q),
      .after_key_i    (after_key_q),
      .in_valid_i     (div_valid),
      .in_quo_i       (div_quo),
      .in_item_i      (div_item),
      .last_o         (last_out),
      .end_word_we_o  (end_word_we_o),
      .end_word_addr_o(end_word_addr_o),
      .end_cur_word_o (end_cur_word_o),
      .end_pend_word_o(end_pend_word_o),
      .end_upd_we_o   (end_upd_we_o),
      .end_upd_waddr_o(end_upd_waddr_o),
      .end_upd_wdata_o(end_upd_wdata_o),
      .end_upd_tx_o   (end_upd_tx_o)
  );

  // The last word is written in the cycle of the done pulse
  assign done_o = (state_q == ST_DONE);

endmodule : wv_prob_end
