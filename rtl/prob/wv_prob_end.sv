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
  localparam int unsigned TOTAL_W = CNT_W + 4;  // holds the sum of eleven fields
  localparam int unsigned PART_W = CNT_W + 3;  // holds the sum of five fields
  localparam int unsigned NUM_W = TOTAL_W + 8;
  localparam int unsigned SAT_W = 5;
  localparam int unsigned GAIN_W = 44;
  localparam int unsigned ACC_W = 52;
  localparam int unsigned MASK_W = 15;
  localparam int unsigned COEF_FIRST = PROB_OFS_COEF;
  localparam int unsigned COEF_END = PROB_OFS_COEF + 3 * COEF_CTXS;
  localparam int unsigned CTXS_PER_TX = COEF_CTXS / TX_SIZES;
  localparam logic signed [GAIN_W-1:0] FLAG_COST = GAIN_W'(BIT_COST[4] - BIT_COST[252]);
  localparam logic [ACC_W-1:0] TX_FLAGS_COST = ACC_W'(396 * BIT_COST[252]);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PASS,
    ST_DRAIN,
    ST_DECIDE,
    ST_DONE
  } state_e;

  // How a byte is treated
  typedef enum logic [1:0] {
    KIND_NONE = 2'd0,
    KIND_COEF = 2'd1,
    KIND_SKIP = 2'd2,
    KIND_TREE = 2'd3
  } kind_e;

  // Count source of a byte past the coefficients
  typedef struct packed {
    logic [1:0]            kind;
    logic [1:0]            words;
    logic [CNT_ADDR_W-1:0] word;
    logic [MASK_W-1:0]     zeros;
    logic [MASK_W-1:0]     ones;
  } tail_source_t;

  // Position of one byte and its counts
  typedef struct packed {
    logic [BYTE_W-1:0]  index;
    kind_e              kind;
    logic [1:0]         node;
    logic [1:0]         tx;
    logic [7:0]         old;
    logic [TOTAL_W-1:0] zeros;
    logic [TOTAL_W-1:0] ones;
    logic [TOTAL_W-1:0] total;
    logic [SAT_W-1:0]   sat;
  } end_item_t;

  localparam int unsigned END_ITEM_W = $bits(end_item_t);

  // One count word of a byte on its way to the accumulator
  typedef struct packed {
    end_item_t         item;
    logic [1:0]        step;
    logic              last;
    logic [MASK_W-1:0] zero_mask;
    logic [MASK_W-1:0] one_mask;
  } end_read_t;

  // ===========================================================================
  // Pass sequencer
  // ===========================================================================
  state_e                                   state_q;
  logic                                     pass_q;
  logic         [      BYTE_W:0]            issue_q;
  logic         [           1:0]            step_q;
  logic         [           1:0]            node_q;
  logic         [           2:0]            ctx_q;
  logic         [           2:0]            band_q;
  logic         [           7:0]            tx_ctx_q;
  logic         [           1:0]            tx_q;
  logic         [CNT_ADDR_W-1:0]            cnt_word_q;
  logic                                     adapt_q;
  logic                                     inter_q;
  logic                                     after_key_q;
  logic                                     issue;
  logic                                     issue_last;
  logic                                     in_coef;
  logic                                     in_tail;
  logic                                     coded;
  tail_source_t                             tail;
  kind_e                                    issue_kind;
  logic                                     last_out;
  logic         [  TX_SIZES-1:0]            upd_tx_q;
  logic         [  TX_SIZES-1:0][ACC_W-1:0] acc_q;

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
      issue_kind = kind_e'(tail.kind);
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
      KIND_SKIP, KIND_TREE: begin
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

  logic      cnt_valid_q;
  end_item_t cnt_item_q;
  logic      total_valid_q;
  end_item_t total_item_q;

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

  logic                  num_valid_q;
  end_item_t             num_item_q;
  logic      [NUM_W-1:0] num_q;
  logic      [SAT_W-1:0] sat_limit;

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
  logic                       div_valid;
  logic      [           8:0] div_quo;
  logic      [END_ITEM_W-1:0] div_tag;
  end_item_t                  div_item;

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

  assign div_item = end_item_t'(div_tag);

  // ===========================================================================
  // Candidate probability
  // ===========================================================================
  logic            cand_valid_q;
  end_item_t       cand_item_q;
  logic      [7:0] cand_prob_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else if (stop_i) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= div_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_valid) begin
      cand_item_q <= div_item;
      if (div_item.total == '0) begin
        cand_prob_q <= 8'd128;
      end else if (div_quo > 9'd255) begin
        cand_prob_q <= 8'd255;
      end else if (div_quo == 9'd0) begin
        cand_prob_q <= 8'd1;
      end else begin
        cand_prob_q <= div_quo[7:0];
      end
    end
  end

  // ===========================================================================
  // Costs, recentred value and update factor
  // ===========================================================================
  logic signed [    COST_W:0] diff_zero;
  logic signed [    COST_W:0] diff_one;
  logic        [         7:0] center;
  logic        [         7:0] target;
  logic        [         7:0] recentred;
  logic        [FACTOR_W-1:0] factor;

  always_comb begin
    diff_zero = $signed({1'b0, BIT_COST[cand_item_q.old]}) - $signed({1'b0, BIT_COST[cand_prob_q]});
    diff_one = $signed({1'b0, BIT_COST[8'(9'd256-9'(cand_item_q.old))]}) -
        $signed({1'b0, BIT_COST[8'(9'd256-9'(cand_prob_q))]});
    if (cand_item_q.old <= 8'd128) begin
      center = cand_item_q.old - 8'd1;
      target = cand_prob_q - 8'd1;
    end else begin
      center = 8'd255 - cand_item_q.old;
      target = 8'd255 - cand_prob_q;
    end
    if (9'(target) > {center, 1'b0}) begin
      recentred = target;
    end else if (target >= center) begin
      recentred = 8'({target - center, 1'b0});
    end else begin
      recentred = 8'({center - target, 1'b0} - 9'd1);
    end
    if (cand_item_q.kind != KIND_COEF) begin
      factor = FACTOR_MODE[cand_item_q.sat];
    end else if (after_key_q) begin
      factor = FACTOR_128[cand_item_q.sat];
    end else begin
      factor = FACTOR_112[cand_item_q.sat];
    end
  end

  logic                       cost_valid_q;
  end_item_t                  cost_item_q;
  logic        [         7:0] cost_prob_q;
  logic signed [    COST_W:0] diff_zero_q;
  logic signed [    COST_W:0] diff_one_q;
  logic        [         7:0] recentred_q;
  logic        [FACTOR_W-1:0] factor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_valid_q <= 1'b0;
    end else if (stop_i) begin
      cost_valid_q <= 1'b0;
    end else begin
      cost_valid_q <= cand_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_q) begin
      cost_item_q <= cand_item_q;
      cost_prob_q <= cand_prob_q;
      diff_zero_q <= diff_zero;
      diff_one_q  <= diff_one;
      recentred_q <= recentred;
      factor_q    <= factor;
    end
  end

  // ===========================================================================
  // Partial products, update code and merge product
  // ===========================================================================
  logic                         prod_valid_q;
  end_item_t                    prod_item_q;
  logic        [           7:0] prod_prob_q;
  logic signed [          25:0] zero_low_q;
  logic signed [          29:0] zero_high_q;
  logic signed [          25:0] one_low_q;
  logic signed [          29:0] one_high_q;
  logic signed [          17:0] merge_q;
  logic        [UPD_CODE_W-1:0] code_q;
  logic        [           3:0] code_len_q;
  logic        [UPD_CODE_W-1:0] code;
  logic signed [           8:0] step;

  assign code = UPD_CODE[recentred_q];
  assign step = $signed({1'b0, cost_prob_q}) - $signed({1'b0, cost_item_q.old});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else if (stop_i) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= cost_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cost_valid_q) begin
      prod_item_q <= cost_item_q;
      prod_prob_q <= cost_prob_q;
      zero_low_q  <= ($signed({1'b0, cost_item_q.zeros[11:0]}) * diff_zero_q);
      zero_high_q <= ($signed({1'b0, cost_item_q.zeros[TOTAL_W-1:12]}) * diff_zero_q);
      one_low_q   <= ($signed({1'b0, cost_item_q.ones[11:0]}) * diff_one_q);
      one_high_q  <= ($signed({1'b0, cost_item_q.ones[TOTAL_W-1:12]}) * diff_one_q);
      merge_q     <= (step * $signed({1'b0, factor_q}));
      code_q      <= code;
      if (code < 8'd16) begin
        code_len_q <= 4'd5;
      end else if (code < 8'd32) begin
        code_len_q <= 4'd6;
      end else if (code < 8'd64) begin
        code_len_q <= 4'd8;
      end else if (code < 8'd129) begin
        code_len_q <= 4'd10;
      end else begin
        code_len_q <= 4'd11;
      end
    end
  end

  // ===========================================================================
  // Branch cost changes and adapted probability
  // ===========================================================================
  logic                         sum_valid_q;
  end_item_t                    sum_item_q;
  logic        [           7:0] sum_prob_q;
  logic signed [    GAIN_W-1:0] zero_gain_q;
  logic signed [    GAIN_W-1:0] one_gain_q;
  logic signed [    GAIN_W-1:0] syntax_cost_q;
  logic        [           7:0] adapted_q;
  logic        [UPD_CODE_W-1:0] sum_code_q;
  logic signed [          17:0] merge_round;

  assign merge_round = (merge_q + 18'sd128) >>> 8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else if (stop_i) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= prod_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      sum_item_q    <= prod_item_q;
      sum_prob_q    <= prod_prob_q;
      zero_gain_q   <= (GAIN_W'(zero_high_q) <<< 12) + GAIN_W'(zero_low_q);
      one_gain_q    <= (GAIN_W'(one_high_q) <<< 12) + GAIN_W'(one_low_q);
      syntax_cost_q <= FLAG_COST + $signed(GAIN_W'({code_len_q, 8'd0}));
      adapted_q     <= 8'($signed({1'b0, prod_item_q.old}) + merge_round);
      sum_code_q    <= code_q;
    end
  end

  // ===========================================================================
  // Gain
  // ===========================================================================
  logic                         gain_valid_q;
  end_item_t                    gain_item_q;
  logic        [           7:0] gain_prob_q;
  logic signed [    GAIN_W-1:0] branch_gain_q;
  logic signed [    GAIN_W-1:0] gain_cost_q;
  logic        [           7:0] gain_adapted_q;
  logic        [UPD_CODE_W-1:0] gain_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q <= 1'b0;
    end else if (stop_i) begin
      gain_valid_q <= 1'b0;
    end else begin
      gain_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      gain_item_q    <= sum_item_q;
      gain_prob_q    <= sum_prob_q;
      branch_gain_q  <= zero_gain_q + one_gain_q;
      gain_cost_q    <= syntax_cost_q;
      gain_adapted_q <= adapted_q;
      gain_code_q    <= sum_code_q;
    end
  end

  logic                         out_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // counts end here
  end_item_t                    out_item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           7:0] out_prob_q;
  logic signed [    GAIN_W-1:0] out_gain_q;
  logic                         out_cand_q;
  logic        [           7:0] out_adapted_q;
  logic        [UPD_CODE_W-1:0] out_code_q;
  logic signed [    GAIN_W-1:0] gain;

  assign gain = branch_gain_q - gain_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (stop_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= gain_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gain_valid_q) begin
      out_item_q <= gain_item_q;
      out_prob_q <= gain_prob_q;
      out_gain_q <= gain;
      out_cand_q    <= ((gain_item_q.kind == KIND_COEF) || (gain_item_q.kind == KIND_SKIP)) &&
                       (gain_prob_q != gain_item_q.old) && (gain > 0);
      out_adapted_q <= gain_adapted_q;
      out_code_q <= gain_code_q;
    end
  end

  assign last_out = out_valid_q && (out_item_q.index == BYTE_W'(BYTES - 1));

  // ===========================================================================
  // Savings per transform size
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q    <= '0;
      upd_tx_q <= '0;
    end else if (start_i && (state_q == ST_IDLE)) begin
      acc_q    <= '0;
      upd_tx_q <= '0;
    end else if (state_q == ST_DECIDE) begin
      for (int size = 0; size < TX_SIZES; size++) begin
        upd_tx_q[size] <= (acc_q[size] > TX_FLAGS_COST);
      end
    end else if (out_valid_q && !pass_q && out_cand_q && (out_item_q.kind == KIND_COEF)) begin
      acc_q[out_item_q.tx] <= acc_q[out_item_q.tx] + ACC_W'(out_gain_q);
    end
  end

  assign end_upd_tx_o = upd_tx_q;

  // ===========================================================================
  // Second pass outputs
  // ===========================================================================
  logic       update;
  logic [7:0] cur_byte;
  logic [7:0] pend_byte;

  // Coefficients adapt on every frame, the other groups on inter frames only
  always_comb begin
    logic adapted;
    update = out_cand_q && ((out_item_q.kind == KIND_SKIP) || upd_tx_q[out_item_q.tx]);
    cur_byte = update ? out_prob_q : out_item_q.old;
    adapted   = adapt_q && ((out_item_q.kind == KIND_COEF) ||
                            (inter_q && (out_item_q.kind != KIND_NONE)));
    pend_byte = adapted ? out_adapted_q : cur_byte;
  end

  assign end_upd_we_o    = out_valid_q && pass_q;
  assign end_upd_waddr_o = out_item_q.index;
  assign end_upd_wdata_o = update ? {1'b1, out_code_q} : '0;

  logic [           15:0][7:0] cur_bytes_q;
  logic [           15:0][7:0] pend_bytes_q;
  logic                        word_we_q;
  logic [CTX_WADDR_W-1:0]      word_addr_q;

  always_ff @(posedge clk_i) begin
    if (out_valid_q && pass_q) begin
      cur_bytes_q[out_item_q.index[3:0]]  <= cur_byte;
      pend_bytes_q[out_item_q.index[3:0]] <= pend_byte;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_we_q   <= 1'b0;
      word_addr_q <= '0;
    end else if (stop_i) begin
      word_we_q <= 1'b0;
    end else begin
      word_we_q <= out_valid_q && pass_q && (out_item_q.index[3:0] == 4'hf);
      if (out_valid_q) begin
        word_addr_q <= out_item_q.index[BYTE_W-1:4];
      end
    end
  end

  assign end_word_we_o = word_we_q;
  assign end_word_addr_o = word_addr_q;
  assign end_cur_word_o = cur_bytes_q;
  assign end_pend_word_o = pend_bytes_q;

  // The last word is written in the cycle of the done pulse
  assign done_o = (state_q == ST_DONE);

endmodule : wv_prob_end
