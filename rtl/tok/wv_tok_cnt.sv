// =============================================================================
// wv_tok_cnt.sv : symbol count store with read-modify-write
// =============================================================================

module wv_tok_cnt
  import wv_pkg::*;
  import wv_tok_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    // record stream
    input  logic                          elem_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // frame flags belong to the writer
    input  wv_tok_elem_t                  elem_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // probability engine read port
    input  logic                          prob_tok_cnt_en_i,
    input  logic         [CNT_ADDR_W-1:0] prob_tok_cnt_addr_i,
    output logic         [CNT_WORD_W-1:0] tok_prob_cnt_data_o
);

  // ===========================================================================
  // Word and fields of a record
  // ===========================================================================
  logic                  update;
  logic [CNT_ADDR_W-1:0] update_addr;
  logic [CNT_FIELDS-1:0] update_fields;
  logic [           3:0] split;

  always_comb begin
    update        = elem_valid_i && elem_i.count;
    update_addr   = '0;
    update_fields = '0;
    split         = '0;
    case (elem_i.rec.kind)
      SYM_COEF: begin
        update_addr = CNT_ADDR_W'(elem_i.rec.ctx[COEF_CTX_W-1:0]);
        if (elem_i.rec.value == '0) update_fields[CNT_FIELD_ZERO] = 1'b1;
        else if (elem_i.rec.value == 16'd1) update_fields[CNT_FIELD_ONE] = 1'b1;
        else update_fields[CNT_FIELD_TWO] = 1'b1;
        update_fields[CNT_FIELD_BRANCH] = !elem_i.rec.ctx[10];
      end
      SYM_EOB: begin
        update_addr = CNT_ADDR_W'(elem_i.rec.ctx[COEF_CTX_W-1:0]);
        update_fields[CNT_FIELD_EOB] = 1'b1;
        update_fields[CNT_FIELD_BRANCH] = 1'b1;
      end
      SYM_SKIP: begin
        update_addr = CNT_ADDR_W'(CNT_BASE_SKIP) + CNT_ADDR_W'(elem_i.rec.ctx[1:0]);
        update_fields[3'(elem_i.rec.value[0])] = 1'b1;
      end
      SYM_PARTITION: begin
        update_addr = CNT_ADDR_W'(CNT_BASE_PART) + CNT_ADDR_W'(elem_i.rec.ctx[3:0]);
        update_fields[3'(elem_i.rec.value[1:0])] = 1'b1;
      end
      SYM_Y_MODE: begin
        split = split_five(elem_i.rec.value[3:0]);
        update_addr = CNT_ADDR_W'(CNT_BASE_Y_MODE) + CNT_ADDR_W'({elem_i.rec.ctx[1:0], split[3]});
        update_fields[split[2:0]] = 1'b1;
      end
      SYM_UV_MODE: begin
        split = split_five(elem_i.rec.value[3:0]);
        update_addr = CNT_ADDR_W'(CNT_BASE_UV_MODE) + CNT_ADDR_W'({elem_i.rec.ctx[3:0], split[3]});
        update_fields[split[2:0]] = 1'b1;
      end
      SYM_INTRA_INTER: begin
        update_addr = CNT_ADDR_W'(CNT_BASE_INTRA_INTER) + CNT_ADDR_W'(elem_i.rec.ctx[1:0]);
        update_fields[3'(elem_i.rec.value[0])] = 1'b1;
      end
      SYM_SEG_ID: begin
        split = split_five({1'b0, elem_i.rec.value[2:0]});
        update_addr = CNT_ADDR_W'(CNT_BASE_SEG) + CNT_ADDR_W'(split[3]);
        update_fields[split[2:0]] = 1'b1;
      end
      default: begin
        update = 1'b0;
      end
    endcase
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================
  logic                  upd_valid_q;
  logic [CNT_ADDR_W-1:0] upd_addr_q;
  logic [CNT_FIELDS-1:0] upd_fields_q;
  logic                  word_valid_q    [CNT_DEPTH];
  logic                  rd_word_valid_q;
  logic                  ram_re;
  logic [CNT_ADDR_W-1:0] ram_raddr;
  logic [CNT_WORD_W-1:0] ram_rdata;

  // The probability engine reads only while no record flows.
  assign ram_re    = update || prob_tok_cnt_en_i;
  assign ram_raddr = prob_tok_cnt_en_i ? prob_tok_cnt_addr_i : update_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
    end else if (clear_i) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= update;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update) begin
      upd_addr_q   <= update_addr;
      upd_fields_q <= update_fields;
    end
  end

  // ===========================================================================
  // Update stage
  // ===========================================================================
  logic                  last_we_q;
  logic [CNT_ADDR_W-1:0] last_addr_q;
  logic [CNT_WORD_W-1:0] last_data_q;
  logic [CNT_WORD_W-1:0] old_word;
  logic [CNT_WORD_W-1:0] new_word;
  logic [CNT_WORD_W-1:0] stored_word;

  assign stored_word = rd_word_valid_q ? ram_rdata : '0;

  // The write of the previous cycle is not yet visible in the read data.
  assign old_word = (last_we_q && (last_addr_q == upd_addr_q)) ? last_data_q : stored_word;

  always_comb begin
    for (int field = 0; field < CNT_FIELDS; field++) begin
      new_word[field*CNT_W+:CNT_W] = old_word[field*CNT_W+:CNT_W] + CNT_W'(upd_fields_q[field]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_we_q <= 1'b0;
    end else if (clear_i) begin
      last_we_q <= 1'b0;
    end else begin
      last_we_q <= upd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_q) begin
      last_addr_q <= upd_addr_q;
      last_data_q <= new_word;
    end
  end

  // Word valid flags, cleared at frame start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '{default: 1'b0};
      rd_word_valid_q <= 1'b0;
    end else if (clear_i) begin
      word_valid_q <= '{default: 1'b0};
      rd_word_valid_q <= 1'b0;
    end else begin
      if (upd_valid_q) begin
        word_valid_q[upd_addr_q] <= 1'b1;
      end
      if (ram_re) begin
        rd_word_valid_q <= word_valid_q[ram_raddr];
      end
    end
  end

  wv_ram_1r1w #(
      .WIDTH(CNT_WORD_W),
      .DEPTH(CNT_DEPTH)
  ) u_cnt_ram (
      .clk_i  (clk_i),
      .we_i   (upd_valid_q),
      .waddr_i(upd_addr_q),
      .wdata_i(new_word),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Inter counts
  // ===========================================================================
  logic                  inter_rd;
  logic                  inter_sel_q;
  logic [CNT_WORD_W-1:0] inter_rdata;

  assign inter_rd = prob_tok_cnt_en_i &&
      (prob_tok_cnt_addr_i >= CNT_ADDR_W'(CNT_BASE_SINGLE_REF)) &&
      (prob_tok_cnt_addr_i < CNT_ADDR_W'(CNT_BASE_SINGLE_REF + CNT_INTER_WORDS));

  wv_tok_icnt u_icnt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .elem_valid_i(elem_valid_i),
      .elem_i      (elem_i),
      .rd_en_i     (inter_rd),
      .rd_addr_i   (prob_tok_cnt_addr_i),
      .rd_data_o   (inter_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inter_sel_q <= 1'b0;
    end else if (prob_tok_cnt_en_i) begin
      inter_sel_q <= inter_rd;
    end
  end

  assign tok_prob_cnt_data_o = inter_sel_q ? inter_rdata : stored_word;

endmodule : wv_tok_cnt
