// =============================================================================
// wv_tok_icnt.sv : inter block counts held in registers
// =============================================================================

module wv_tok_icnt
  import wv_pkg::*;
  import wv_tok_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    // record stream
    input  logic                  elem_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // kind, ctx and value only
    input  wv_tok_elem_t          elem_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // read port, words 629 to 672
    input  logic                  rd_en_i,
    input  logic [CNT_ADDR_W-1:0] rd_addr_i,
    output logic [CNT_WORD_W-1:0] rd_data_o
);

  localparam int unsigned REF_CTXS = 5;
  localparam int unsigned MODE_CTXS = 7;
  localparam int unsigned LEAVES = 4;
  localparam int unsigned WORD_MODE = CNT_BASE_INTER_MODE - CNT_BASE_SINGLE_REF;
  localparam int unsigned WORD_JOINT = CNT_BASE_MV_JOINT - CNT_BASE_SINGLE_REF;
  localparam int unsigned WORD_COMP = CNT_BASE_MV_COMP - CNT_BASE_SINGLE_REF;

  typedef logic [CNT_W-1:0] count_t;

  // ===========================================================================
  // Decode stage
  // ===========================================================================
  logic          update;
  wv_mv_fields_t fields;
  logic          component;

  assign update    = elem_valid_i && elem_i.count;
  assign fields    = mv_fields(elem_i.rec.value);
  assign component = elem_i.rec.ctx[1];

  logic [REF_CTXS-1:0][1:0][1:0]            sref_inc;
  logic [MODE_CTXS-1:0][LEAVES-1:0]         mode_inc;
  logic [LEAVES-1:0]                        joint_inc;
  logic [1:0][1:0]                          sign_inc;
  logic [1:0][MV_CLASSES-1:0]               class_inc;
  logic [1:0][1:0]                          class0_inc;
  logic [1:0][MV_INT_BITS-1:0][1:0]         bits_inc;
  logic [1:0][1:0][LEAVES-1:0]              class0_fp_inc;
  logic [1:0][LEAVES-1:0]                   fp_inc;

  always_comb begin
    logic is_mv_component;
    sref_inc      = '0;
    mode_inc      = '0;
    joint_inc     = '0;
    sign_inc      = '0;
    class_inc     = '0;
    class0_inc    = '0;
    bits_inc      = '0;
    class0_fp_inc = '0;
    fp_inc        = '0;

    // single_ref node 1 is read only past LAST
    if (update && (elem_i.rec.kind == SYM_REF_FRAME)) begin
      sref_inc[elem_i.rec.ctx[2:0]][0][elem_i.rec.value[1:0] != 2'(REF_LAST)] = 1'b1;
      if (elem_i.rec.value[1:0] != 2'(REF_LAST)) begin
        sref_inc[elem_i.rec.ctx[5:3]][1][elem_i.rec.value[1:0] == 2'(REF_ALTREF)] = 1'b1;
      end
    end

    if (update && (elem_i.rec.kind == SYM_INTER_MODE)) begin
      mode_inc[elem_i.rec.ctx[2:0]][elem_i.rec.value[1:0]] = 1'b1;
    end

    if (update && (elem_i.rec.kind == SYM_MV) && (elem_i.rec.ctx[1:0] == 2'd0)) begin
      joint_inc[elem_i.rec.value[1:0]] = 1'b1;
    end

    // Components: sign and class always, then class0 or the integer bits
    is_mv_component = update && (elem_i.rec.kind == SYM_MV) && (elem_i.rec.ctx[1:0] != 2'd0);
    if (is_mv_component) begin
      sign_inc[component][fields.sign] = 1'b1;
      class_inc[component][fields.mv_class] = 1'b1;
      if (fields.mv_class == 4'd0) begin
        class0_inc[component][fields.integer_part[0]] = 1'b1;
        class0_fp_inc[component][fields.integer_part[0]][fields.fraction] = 1'b1;
      end else begin
        for (int bit_index = 0; bit_index < MV_INT_BITS; bit_index++) begin
          if (4'(bit_index) < fields.mv_class) begin
            bits_inc[component][bit_index][fields.integer_part[bit_index]] = 1'b1;
          end
        end
        fp_inc[component][fields.fraction] = 1'b1;
      end
    end
  end

  logic [REF_CTXS-1:0][1:0][1:0]            sref_inc_q;
  logic [MODE_CTXS-1:0][LEAVES-1:0]         mode_inc_q;
  logic [LEAVES-1:0]                        joint_inc_q;
  logic [1:0][1:0]                          sign_inc_q;
  logic [1:0][MV_CLASSES-1:0]               class_inc_q;
  logic [1:0][1:0]                          class0_inc_q;
  logic [1:0][MV_INT_BITS-1:0][1:0]         bits_inc_q;
  logic [1:0][1:0][LEAVES-1:0]              class0_fp_inc_q;
  logic [1:0][LEAVES-1:0]                   fp_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sref_inc_q      <= '0;
      mode_inc_q      <= '0;
      joint_inc_q     <= '0;
      sign_inc_q      <= '0;
      class_inc_q     <= '0;
      class0_inc_q    <= '0;
      bits_inc_q      <= '0;
      class0_fp_inc_q <= '0;
      fp_inc_q        <= '0;
    end else if (clear_i) begin
      sref_inc_q      <= '0;
      mode_inc_q      <= '0;
      joint_inc_q     <= '0;
      sign_inc_q      <= '0;
      class_inc_q     <= '0;
      class0_inc_q    <= '0;
      bits_inc_q      <= '0;
      class0_fp_inc_q <= '0;
      fp_inc_q        <= '0;
    end else begin
      sref_inc_q      <= sref_inc;
      mode_inc_q      <= mode_inc;
      joint_inc_q     <= joint_inc;
      sign_inc_q      <= sign_inc;
      class_inc_q     <= class_inc;
      class0_inc_q    <= class0_inc;
      bits_inc_q      <= bits_inc;
      class0_fp_inc_q <= class0_fp_inc;
      fp_inc_q        <= fp_inc;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  count_t [REF_CTXS-1:0][1:0][1:0]    sref_q;
  count_t [MODE_CTXS-1:0][LEAVES-1:0] mode_q;
  count_t [LEAVES-1:0]                joint_q;
  count_t [1:0][1:0]                  sign_q;
  count_t [1:0][MV_CLASSES-1:0]       class_q;
  count_t [1:0][1:0]                  class0_q;
  count_t [1:0][MV_INT_BITS-1:0][1:0] bits_q;
  count_t [1:0][1:0][LEAVES-1:0]      class0_fp_q;
  count_t [1:0][LEAVES-1:0]           fp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sref_q      <= '0;
      mode_q      <= '0;
      joint_q     <= '0;
      sign_q      <= '0;
      class_q     <= '0;
      class0_q    <= '0;
      bits_q      <= '0;
      class0_fp_q <= '0;
      fp_q        <= '0;
    end else if (clear_i) begin
      sref_q      <= '0;
      mode_q      <= '0;
      joint_q     <= '0;
      sign_q      <= '0;
      class_q     <= '0;
      class0_q    <= '0;
      bits_q      <= '0;
      class0_fp_q <= '0;
      fp_q        <= '0;
    end else begin
      for (int ctx = 0; ctx < REF_CTXS; ctx++) begin
        for (int node = 0; node < 2; node++) begin
          for (int value = 0; value < 2; value++) begin
            if (sref_inc_q[ctx][node][value]) begin
              sref_q[ctx][node][value] <= sref_q[ctx][node][value] + 1'b1;
            end
          end
        end
      end
      for (int ctx = 0; ctx < MODE_CTXS; ctx++) begin
        for (int leaf = 0; leaf < LEAVES; leaf++) begin
          if (mode_inc_q[ctx][leaf]) mode_q[ctx][leaf] <= mode_q[ctx][leaf] + 1'b1;
        end
      end
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        if (joint_inc_q[leaf]) joint_q[leaf] <= joint_q[leaf] + 1'b1;
      end
      for (int comp = 0; comp < 2; comp++) begin
        for (int value = 0; value < 2; value++) begin
          if (sign_inc_q[comp][value]) sign_q[comp][value] <= sign_q[comp][value] + 1'b1;
          if (class0_inc_q[comp][value]) class0_q[comp][value] <= class0_q[comp][value] + 1'b1;
          for (int leaf = 0; leaf < LEAVES; leaf++) begin
            if (class0_fp_inc_q[comp][value][leaf]) begin
              class0_fp_q[comp][value][leaf] <= class0_fp_q[comp][value][leaf] + 1'b1;
            end
          end
        end
        for (int mv_class = 0; mv_class < MV_CLASSES; mv_class++) begin
          if (class_inc_q[comp][mv_class]) begin
            class_q[comp][mv_class] <= class_q[comp][mv_class] + 1'b1;
          end
        end
        for (int bit_index = 0; bit_index < MV_INT_BITS; bit_index++) begin
          for (int value = 0; value < 2; value++) begin
            if (bits_inc_q[comp][bit_index][value]) begin
              bits_q[comp][bit_index][value] <= bits_q[comp][bit_index][value] + 1'b1;
            end
          end
        end
        for (int leaf = 0; leaf < LEAVES; leaf++) begin
          if (fp_inc_q[comp][leaf]) fp_q[comp][leaf] <= fp_q[comp][leaf] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Count words as the store lays them out
  // ===========================================================================
  logic [CNT_INTER_WORDS-1:0][CNT_FIELDS-1:0][CNT_W-1:0] words;

  always_comb begin
    words = '0;
    for (int ctx = 0; ctx < REF_CTXS; ctx++) begin
      for (int node = 0; node < 2; node++) begin
        words[2*ctx+node][0] = sref_q[ctx][node][0];
        words[2*ctx+node][1] = sref_q[ctx][node][1];
      end
    end
    for (int ctx = 0; ctx < MODE_CTXS; ctx++) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        words[WORD_MODE+ctx][leaf] = mode_q[ctx][leaf];
      end
    end
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      words[WORD_JOINT][leaf] = joint_q[leaf];
    end
    for (int comp = 0; comp < 2; comp++) begin
      int base;
      base = WORD_COMP + comp * CNT_MV_COMP_WORDS;
      words[base][0] = sign_q[comp][0];
      words[base][1] = sign_q[comp][1];
      for (int mv_class = 0; mv_class < MV_CLASSES; mv_class++) begin
        words[base+1+mv_class/5][mv_class%5] = class_q[comp][mv_class];
      end
      words[base+4][0] = class0_q[comp][0];
      words[base+4][1] = class0_q[comp][1];
      for (int bit_index = 0; bit_index < MV_INT_BITS; bit_index++) begin
        words[base+5+bit_index/2][2*(bit_index%2)]   = bits_q[comp][bit_index][0];
        words[base+5+bit_index/2][2*(bit_index%2)+1] = bits_q[comp][bit_index][1];
      end
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        words[base+10][leaf] = class0_fp_q[comp][0][leaf];
        words[base+11][leaf] = class0_fp_q[comp][1][leaf];
        words[base+12][leaf] = fp_q[comp][leaf];
      end
    end
  end

  // ===========================================================================
  // Read port, one cycle like the count RAM
  // ===========================================================================
  logic [CNT_ADDR_W-1:0] word_index;
  logic [CNT_WORD_W-1:0] rd_data_q;

  assign word_index = rd_addr_i - CNT_ADDR_W'(CNT_BASE_SINGLE_REF);

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= (word_index < CNT_ADDR_W'(CNT_INTER_WORDS)) ? words[word_index[5:0]] : '0;
    end
  end

  assign rd_data_o = rd_data_q;

endmodule : wv_tok_icnt
