// =============================================================================
// tb_md_search.sv : mode decision testbench in the search mode
// =============================================================================

module tb_md_search;
  import wv_pkg::*;
  import wv_md_pkg::*;
  import wv_prob_cost_pkg::BAND_W;

  import "DPI-C" function int md_search_ref_setup(
    input int    width,
    input int    height,
    input int    qindex,
    input int    seed,
    input int    prune,
    input int    guard,
    input int    limit,
    input int    probs,
    input int    texture,
    input int    edges,
    input string outdir
  );
  import "DPI-C" function int md_search_ref_src(
    input int sb,
    input int word,
    input int part
  );
  import "DPI-C" function int md_search_ref_cand_mode(
    input int sb,
    input int address,
    input int k
  );
  import "DPI-C" function int md_search_ref_cand_cost(
    input int sb,
    input int address,
    input int k
  );
  import "DPI-C" function int md_search_ref_cost(input int address);
  import "DPI-C" function int md_search_ref_coef_cost(
    input int slice,
    input int band,
    input int ctx,
    input int component
  );
  import "DPI-C" function int md_search_ref_item_count(input int sb);
  import "DPI-C" function int md_search_ref_item(
    input int sb,
    input int index,
    input int field
  );
  import "DPI-C" function int md_search_ref_level(
    input int sb,
    input int index
  );
  import "DPI-C" function int md_search_ref_lfi(
    input int sb,
    input int unit,
    input int field
  );
  import "DPI-C" function int md_search_ref_recon(
    input int sb,
    input int plane,
    input int row,
    input int col
  );
  import "DPI-C" function int md_search_ref_parts(
    input int level,
    input int partition,
    input int sb_limit
  );
  import "DPI-C" function int md_search_ref_edge(
    input int level,
    input int code,
    input int partition,
    input int sb_limit
  );
  import "DPI-C" function int md_search_ref_closed(input int kind);

  // Field numbers of md_search_ref.cc
  localparam int F_KIND = 0;
  localparam int F_MI_ROW = 1;
  localparam int F_MI_COL = 2;
  localparam int F_BSL = 3;
  localparam int F_PARTITION = 4;
  localparam int F_CODE = 5;
  localparam int F_CTX = 6;
  localparam int F_BSIZE = 7;
  localparam int F_SKIP = 8;
  localparam int F_SKIP_CTX = 9;
  localparam int F_TX_SIZE = 10;
  localparam int F_UV_MODE = 11;
  localparam int F_SUB_MODE = 12;
  localparam int F_ABOVE_MODE = 16;
  localparam int F_LEFT_MODE = 20;
  localparam int F_SEG_ID = 24;
  localparam int F_ROW4 = 25;
  localparam int F_COL4 = 26;
  localparam int F_PLANE = 27;
  localparam int F_TX_TYPE = 28;
  localparam int F_NZ_CTX = 29;
  localparam int F_EOB = 30;

  // Cycles without a finished SB before the run is failed
  localparam int unsigned SB_WATCHDOG = 400_000;
  localparam int unsigned COEF_CTX_BITS = 198;

  // ===========================================================================
  // Clock, reset and case
  // ===========================================================================
  logic  clk;
  logic  rst_n;
  int    width = 64;
  int    height = 64;
  int    qindex = 100;
  int    lf_level = 20;
  int    seed = 1;
  int    prune = 1;
  int    guard = 1;
  int    limit = 20000;
  int    probs = 0;
  int    texture = 20;
  int    edges = 0;
  int    stall = 1;
  int    check_sbs = 0;
  int    require_parts = 0;
  int    require_closed_row = 0;
  int    require_closed_col = 0;
  string outdir = ".";
  int    sb_count;
  int    sb_limit;
  bit    consume = 1'b0;
  int    errors = 0;
  int    checked_sbs = 0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                                        stop;
  logic                                        pipe_start;
  wv_frame_cfg_t                               cfg;
  logic                                        done;
  logic                                        src_valid;
  logic          [             SRC_BANK_W-1:0] src_bank;
  logic                                        src_done;
  logic          [ SRC_BANK_W+SRC_WADDR_W-1:0] src_addr;
  logic                                        src_en;
  logic          [                      127:0] src_data;
  logic                                        cand_valid;
  logic          [            CAND_BANK_W-1:0] cand_bank;
  logic                                        cand_done;
  logic          [CAND_BANK_W+CAND_ADDR_W-1:0] cand_addr;
  logic                                        cand_en;
  logic          [                 CAND_W-1:0] cand_data;
  logic                                        cost_en;
  logic          [            COST_ADDR_W-1:0] cost_addr;
  logic          [                 COST_W-1:0] cost_data;
  logic                                        coef_cost_en;
  logic          [                        6:0] coef_cost_addr;
  logic          [                 BAND_W-1:0] coef_cost_data;
  logic                                        tok_valid;
  logic                                        tok_bank;
  logic                                        tok_done;
  logic          [              ITEM_ADDR_W:0] item_addr;
  logic                                        item_en;
  logic          [                 ITEM_W-1:0] item_data;
  logic          [             COEF_WADDR_W:0] coef_addr;
  logic                                        coef_en;
  logic          [                  32*16-1:0] coef_data;
  logic                                        lf_valid;
  logic                                        lf_bank;
  logic                                        lf_done;
  logic          [                        6:0] mi_addr;
  logic                                        mi_en;
  wv_lf_mi_t                                   mi_data;
  logic          [              SRC_WADDR_W:0] rec_addr;
  logic                                        rec_en;
  logic          [                      127:0] rec_data;
  logic          [ SEGMENTS-1:0][SEG_COUNT_W-1:0] seg_count;

  wv_md dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .fctl_md_stop_i      (stop),
      .fctl_md_pipe_start_i(pipe_start),
      .fctl_md_enc_cfg_i   (cfg),
      .md_fctl_done_o      (done),
      .mem_md_src_valid_i  (src_valid),
      .mem_md_src_bank_i   (src_bank),
      .md_mem_src_done_o   (src_done),
      .md_mem_src_addr_o   (src_addr),
      .md_mem_src_en_o     (src_en),
      .mem_md_src_data_i   (src_data),
      .ie_md_cand_valid_i  (cand_valid),
      .ie_md_cand_bank_i   (cand_bank),
      .md_ie_cand_done_o   (cand_done),
      .md_ie_cand_addr_o   (cand_addr),
      .md_ie_cand_en_o     (cand_en),
      .ie_md_cand_data_i   (cand_data),
      .md_prob_cost_en_o   (cost_en),
      .md_prob_cost_addr_o (cost_addr),
      .prob_md_cost_i      (cost_data),
      .md_tok_bank_valid_o (tok_valid),
      .md_tok_bank_o       (tok_bank),
      .tok_md_bank_done_i  (tok_done),
      .tok_md_item_addr_i  (item_addr),
      .tok_md_item_en_i    (item_en),
      .md_tok_item_data_o  (item_data),
      .tok_md_coef_addr_i  (coef_addr),
      .tok_md_coef_en_i    (coef_en),
      .md_tok_coef_data_o  (coef_data),
      .md_lf_bank_valid_o  (lf_valid),
      .md_lf_bank_o        (lf_bank),
      .lf_md_bank_done_i   (lf_done),
      .lf_md_mi_addr_i     (mi_addr),
      .lf_md_mi_en_i       (mi_en),
      .md_lf_mi_data_o     (mi_data),
      .lf_md_rec_addr_i    (rec_addr),
      .lf_md_rec_en_i      (rec_en),
      .md_lf_rec_data_o    (rec_data),
      .tq_prob_cost_en_o   (coef_cost_en),
      .tq_prob_cost_addr_o (coef_cost_addr),
      .prob_tq_cost_i      (coef_cost_data),
      .md_prob_seg_count_o (seg_count)
  );

  task automatic fail(input string text);
    if (errors < 20) begin
      $error("%s", text);
    end
    errors++;
  endtask

  // ===========================================================================
  // Source and candidate bank models
  // ===========================================================================
  int src_sb      [SRC_BANKS];
  bit src_full    [SRC_BANKS];
  int src_wr_ptr;
  int src_rd_ptr;
  int src_next;
  int cand_sb     [        2];
  bit cand_full   [        2];
  int cand_wr_ptr;
  int cand_rd_ptr;
  int cand_next;

  assign src_valid  = src_full[src_rd_ptr];
  assign src_bank   = SRC_BANK_W'(src_rd_ptr);
  assign cand_valid = cand_full[cand_rd_ptr];
  assign cand_bank  = CAND_BANK_W'(cand_rd_ptr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || stop) begin
      foreach (src_full[i]) src_full[i] <= 1'b0;
      foreach (cand_full[i]) cand_full[i] <= 1'b0;
      src_wr_ptr  <= 0;
      src_rd_ptr  <= 0;
      src_next    <= 0;
      cand_wr_ptr <= 0;
      cand_rd_ptr <= 0;
      cand_next   <= 0;
    end else begin
      if (src_done) begin
        src_full[src_rd_ptr] <= 1'b0;
        src_rd_ptr <= (src_rd_ptr + 1) % SRC_BANKS;
      end
      if (cand_done) begin
        cand_full[cand_rd_ptr] <= 1'b0;
        cand_rd_ptr <= (cand_rd_ptr + 1) % 2;
      end
      if (!src_full[src_wr_ptr] && src_next < sb_count &&
          (stall == 0 || $urandom_range(0, 7) == 0)) begin
        src_full[src_wr_ptr] <= 1'b1;
        src_sb[src_wr_ptr] <= src_next;
        src_wr_ptr <= (src_wr_ptr + 1) % SRC_BANKS;
        src_next <= src_next + 1;
      end
      if (!cand_full[cand_wr_ptr] && cand_next < sb_count &&
          (stall == 0 || $urandom_range(0, 7) == 0)) begin
        cand_full[cand_wr_ptr] <= 1'b1;
        cand_sb[cand_wr_ptr] <= cand_next;
        cand_wr_ptr <= (cand_wr_ptr + 1) % 2;
        cand_next <= cand_next + 1;
      end
    end
  end

  // Reads return one cycle later and only from the bank being consumed
  always @(posedge clk) begin
    if (rst_n && src_en) begin
      int bank;
      int word;
      bank = int'(src_addr[SRC_BANK_W+SRC_WADDR_W-1:SRC_WADDR_W]);
      word = int'(src_addr[SRC_WADDR_W-1:0]);
      if (bank != src_rd_ptr || !src_full[bank] || word >= int'(SRC_BANK_WORDS)) begin
        fail($sformatf("source read outside the held bank: bank %0d word %0d", bank, word));
      end
      for (int part = 0; part < 4; part++) begin
        src_data[32*part+:32] <= md_search_ref_src(src_sb[bank], word, part);
      end
    end
    if (rst_n && cand_en) begin
      int bank;
      int address;
      bank    = int'(cand_addr[CAND_BANK_W+CAND_ADDR_W-1:CAND_ADDR_W]);
      address = int'(cand_addr[CAND_ADDR_W-1:0]);
      if (bank != cand_rd_ptr || !cand_full[bank]) begin
        fail("candidate read outside the held bank");
      end
      for (int k = 0; k < 3; k++) begin
        cand_data[CAND_STRIDE*k+:4] <= 4'(md_search_ref_cand_mode(cand_sb[bank], address, k));
        cand_data[CAND_STRIDE*k+4+:24] <= 24'(md_search_ref_cand_cost(cand_sb[bank], address, k));
      end
    end
  end

  // ===========================================================================
  // Cost tables, two cycles from read to data
  // ===========================================================================
  logic [COST_W-1:0] cost_stage;
  logic [BAND_W-1:0] coef_cost_stage;
  logic [BAND_W-1:0] coef_cost_words[int];

  always @(posedge clk) begin
    if (rst_n && cost_en) begin
      cost_stage <= COST_W'(md_search_ref_cost(int'(cost_addr)));
    end else begin
      cost_stage <= 'x;
    end
    cost_data <= cost_stage;

    if (rst_n && coef_cost_en && coef_cost_words.exists(int'(coef_cost_addr))) begin
      coef_cost_stage <= coef_cost_words[int'(coef_cost_addr)];
    end else if (rst_n && coef_cost_en) begin
      logic [BAND_W-1:0] word;
      int slice;
      int band;
      slice = int'(coef_cost_addr) / 6;
      band  = int'(coef_cost_addr) % 6;
      word  = '0;
      for (int ctx = 0; ctx < 6; ctx++) begin
        int offset;
        offset = COEF_CTX_BITS * ctx;
        for (int component = 0; component < 15; component++) begin
          int value;
          value = md_search_ref_coef_cost(slice, band, ctx, component);
          if (component < 6) begin
            word[offset+:12] = 12'(value);
            offset += 12;
          end else begin
            word[offset+:14] = 14'(value);
            offset += 14;
          end
        end
      end
      coef_cost_words[int'(coef_cost_addr)] = word;
      coef_cost_stage <= word;
    end else begin
      coef_cost_stage <= 'x;
    end
    coef_cost_data <= coef_cost_stage;
  end

  // ===========================================================================
  // Output bank checker, standing in for tokenizer and loop filter
  // ===========================================================================
  function automatic int morton(input int row4, input int col4);
    int value = 0;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      value |= ((col4 >> bit_index) & 1) << (2 * bit_index);
      value |= ((row4 >> bit_index) & 1) << (2 * bit_index + 1);
    end
    return value;
  endfunction

  function automatic logic [ITEM_W-1:0] expected_item(input int sb, input int index);
    wv_item_part_t  part;
    wv_item_block_t block;
    wv_item_txb_t   txb;
    int             kind;
    kind = md_search_ref_item(sb, index, F_KIND);
    if (kind == int'(ITEM_PARTITION)) begin
      part           = '0;
      part.kind      = ITEM_PARTITION;
      part.mi_row    = 3'(md_search_ref_item(sb, index, F_MI_ROW));
      part.mi_col    = 3'(md_search_ref_item(sb, index, F_MI_COL));
      part.bsl       = 2'(md_search_ref_item(sb, index, F_BSL));
      part.partition = wv_partition_e'(md_search_ref_item(sb, index, F_PARTITION));
      part.code      = wv_part_code_e'(md_search_ref_item(sb, index, F_CODE));
      part.ctx       = 4'(md_search_ref_item(sb, index, F_CTX));
      return part;
    end
    if (kind == int'(ITEM_BLOCK)) begin
      block           = '0;
      block.kind      = ITEM_BLOCK;
      block.mi_row    = 3'(md_search_ref_item(sb, index, F_MI_ROW));
      block.mi_col    = 3'(md_search_ref_item(sb, index, F_MI_COL));
      block.bsize     = wv_bsize_e'(md_search_ref_item(sb, index, F_BSIZE));
      block.skip      = 1'(md_search_ref_item(sb, index, F_SKIP));
      block.skip_ctx  = 2'(md_search_ref_item(sb, index, F_SKIP_CTX));
      block.tx_size   = wv_tx_size_e'(md_search_ref_item(sb, index, F_TX_SIZE));
      block.uv_mode   = wv_pred_mode_e'(md_search_ref_item(sb, index, F_UV_MODE));
      for (int s = 0; s < 4; s++) begin
        block.sub_mode[s]   = 4'(md_search_ref_item(sb, index, F_SUB_MODE + s));
        block.above_mode[s] = 4'(md_search_ref_item(sb, index, F_ABOVE_MODE + s));
        block.left_mode[s]  = 4'(md_search_ref_item(sb, index, F_LEFT_MODE + s));
      end
      block.seg_id    = 3'(md_search_ref_item(sb, index, F_SEG_ID));
      block.ref_frame = REF_INTRA;
      return block;
    end
    if (kind == int'(ITEM_TXB)) begin
      txb         = '0;
      txb.kind    = ITEM_TXB;
      txb.row4    = 4'(md_search_ref_item(sb, index, F_ROW4));
      txb.col4    = 4'(md_search_ref_item(sb, index, F_COL4));
      txb.plane   = wv_plane_e'(md_search_ref_item(sb, index, F_PLANE));
      txb.tx_size = wv_tx_size_e'(md_search_ref_item(sb, index, F_TX_SIZE));
      txb.tx_type = wv_tx_type_e'(md_search_ref_item(sb, index, F_TX_TYPE));
      txb.nz_ctx  = 2'(md_search_ref_item(sb, index, F_NZ_CTX));
      txb.eob     = 11'(md_search_ref_item(sb, index, F_EOB));
      return txb;
    end
    return ITEM_W'(ITEM_SB_END);
  endfunction

  task automatic check_bank(input int sb, input logic bank);
    int           count;
    logic [127:0] expected;
    logic [127:0] got;
    int           txb_row4 [$];
    int           txb_col4 [$];
    int           txb_plane[$];
    int           txb_size [$];

    // Items
    count = md_search_ref_item_count(sb);
    for (int index = 0; index < count; index++) begin
      @(negedge clk);
      item_en   = 1'b1;
      item_addr = {bank, ITEM_ADDR_W'(index)};
      @(negedge clk);
      item_en  = 1'b0;
      got      = item_data;
      expected = expected_item(sb, index);
      if (got !== expected) begin
        fail($sformatf("SB %0d item %0d: got %h expected %h", sb, index, got, expected));
      end
      if (expected[1:0] == ITEM_TXB) begin
        txb_row4.push_back(int'(expected[5:2]));
        txb_col4.push_back(int'(expected[9:6]));
        txb_plane.push_back(int'(expected[11:10]));
        txb_size.push_back(4 << int'(expected[13:12]));
      end
    end

    // Levels of every transform block item
    foreach (txb_row4[t]) begin
      int base;
      int start;
      int size;
      base  = (txb_plane[t] == 0) ? 0 : (txb_plane[t] == 1) ? 4096 : 5120;
      start = base + 16 * morton(txb_row4[t], txb_col4[t]);
      size  = txb_size[t];
      for (int position = 0; position < size * size; position += 32) begin
        int word;
        word = (start + position) / 32;
        @(negedge clk);
        coef_en   = 1'b1;
        coef_addr = {bank, COEF_WADDR_W'(word)};
        @(negedge clk);
        coef_en = 1'b0;
        for (int lane = 0; lane < 32; lane++) begin
          int level_index;
          int want;
          int have;
          level_index = word * 32 + lane;
          if (level_index >= start && level_index < start + size * size) begin
            want = md_search_ref_level(sb, level_index);
            have = int'($signed(coef_data[16*lane+:16]));
            if (want != have) begin
              fail($sformatf("SB %0d level %0d: got %0d expected %0d", sb, level_index, have,
                             want));
            end
          end
        end
      end
    end

    // Filter information of the units inside the frame
    for (int unit = 0; unit < 64; unit++) begin
      wv_lf_mi_t want;
      @(negedge clk);
      mi_en   = 1'b1;
      mi_addr = {bank, 6'(unit)};
      @(negedge clk);
      mi_en = 1'b0;
      if (md_search_ref_lfi(sb, unit, 0) >= 0) begin
        want         = '0;
        want.bsize   = wv_bsize_e'(md_search_ref_lfi(sb, unit, 0));
        want.tx_size = wv_tx_size_e'(md_search_ref_lfi(sb, unit, 1));
        want.level   = LF_LEVEL_W'(lf_level);
        if (mi_data !== want) begin
          fail($sformatf("SB %0d filter info %0d: got %h expected %h", sb, unit, mi_data, want));
        end
      end
    end

    // Reconstruction of the coded transform blocks
    for (int word = 0; word < int'(SRC_BANK_WORDS); word++) begin
      @(negedge clk);
      rec_en   = 1'b1;
      rec_addr = {bank, SRC_WADDR_W'(word)};
      @(negedge clk);
      rec_en = 1'b0;
      for (int lane = 0; lane < 16; lane++) begin
        int want;
        if (word < 256) begin
          want = md_search_ref_recon(sb, 0, word / 4, (word % 4) * 16 + lane);
        end else begin
          want = md_search_ref_recon(sb, 1 + (lane % 2), (word - 256) / 4,
                                     ((word - 256) % 4) * 8 + lane / 2);
        end
        if (want >= 0 && int'(rec_data[8*lane+:8]) != want) begin
          fail($sformatf("SB %0d recon word %0d lane %0d: got %0d expected %0d", sb, word, lane,
                         rec_data[8*lane+:8], want));
        end
      end
    end
  endtask

  initial begin
    tok_done  = 1'b0;
    lf_done   = 1'b0;
    item_en   = 1'b0;
    coef_en   = 1'b0;
    mi_en     = 1'b0;
    rec_en    = 1'b0;
    item_addr = '0;
    coef_addr = '0;
    mi_addr   = '0;
    rec_addr  = '0;
  end

  // Banks are taken in ring order, tokenizer side first
  initial begin
    int sb;
    sb = 0;
    wait (rst_n === 1'b1);
    wait (consume);
    forever begin
      @(negedge clk);
      if (tok_valid && lf_valid && sb < sb_limit) begin
        if (tok_bank !== lf_bank) begin
          fail("tokenizer and filter see different banks");
        end
        check_bank(sb, tok_bank);
        sb++;
        repeat (stall ? $urandom_range(0, 40) : 0) @(negedge clk);
        tok_done = 1'b1;
        @(negedge clk);
        tok_done = 1'b0;
        repeat (stall ? $urandom_range(0, 40) : 0) @(negedge clk);
        lf_done = 1'b1;
        @(negedge clk);
        lf_done = 1'b0;

        // Counted once released, so that a stop never meets a release
        checked_sbs++;
      end
    end
  end

  // ===========================================================================
  // Cycles per SB, from one source bank release to the next
  // ===========================================================================
  longint cycle;
  longint last_release;
  int     sb_cycles;
  int     max_sb_cycles;
  int     released_sbs;
  bit     done_seen;

  always @(posedge clk) begin
    if (rst_n && consume) begin
      cycle++;
      sb_cycles++;
      if (src_done) begin
        released_sbs++;
        last_release = cycle;
        if (sb_cycles > max_sb_cycles) begin
          max_sb_cycles = sb_cycles;
        end
        sb_cycles = 0;
      end
      if (done) begin
        done_seen = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int idle;
    int last_checked;
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("qindex=%d", qindex));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("prune=%d", prune));
    void'($value$plusargs("guard=%d", guard));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("probs=%d", probs));
    void'($value$plusargs("texture=%d", texture));
    void'($value$plusargs("edges=%d", edges));
    void'($value$plusargs("stall=%d", stall));
    void'($value$plusargs("check_sbs=%d", check_sbs));
    void'($value$plusargs("require_parts=%d", require_parts));
    void'($value$plusargs("require_closed_row=%d", require_closed_row));
    void'($value$plusargs("require_closed_col=%d", require_closed_col));
    void'($value$plusargs("outdir=%s", outdir));
    void'($urandom(seed));

    sb_count = md_search_ref_setup(width, height, qindex, seed, prune, guard, limit, probs,
                                   texture, edges, outdir);
    if (sb_count <= 0) begin
      $error("reference setup failed");
      $display("TEST FAILED: reference setup failed");
      $finish;
    end
    sb_limit = (check_sbs > 0 && check_sbs < sb_count) ? check_sbs : sb_count;

    cfg                         = '0;
    cfg.frame_type              = FRAME_KEY;
    cfg.width                   = DIM_W'(width);
    cfg.height                  = DIM_W'(height);
    cfg.mi_cols                 = MI_COL_W'((width + 7) / 8);
    cfg.mi_rows                 = MI_ROW_W'((height + 7) / 8);
    cfg.sb_cols                 = (SB_COL_W + 1)'(((width + 7) / 8 + 7) / 8);
    cfg.sb_rows                 = (SB_ROW_W + 1)'(((height + 7) / 8 + 7) / 8);
    cfg.fixed_part              = FIXED_PART_OFF;
    cfg.search_ctrl.prune_en    = 1'(prune);
    cfg.search_ctrl.guard_en    = 1'(guard);
    cfg.search_ctrl.guard_limit = 16'(limit);
    cfg.base_qindex             = QINDEX_W'(qindex);
    cfg.lf_level                = LF_LEVEL_W'(lf_level);
    stop                        = 1'b0;
    pipe_start                  = 1'b0;
    cycle                       = 0;
    last_release                = 0;
    sb_cycles                   = 0;
    max_sb_cycles               = 0;
    released_sbs                = 0;
    done_seen                   = 1'b0;

    rst_n                       = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    pipe_start = 1'b1;
    @(negedge clk);
    pipe_start = 1'b0;
    consume    = 1'b1;

    // Watchdog on the progress of the checked SBs
    idle         = 0;
    last_checked = 0;
    while (checked_sbs < sb_limit && errors == 0 && idle < SB_WATCHDOG) begin
      @(posedge clk);
      idle = (checked_sbs == last_checked) ? idle + 1 : 0;
      last_checked = checked_sbs;
    end
    if (idle >= SB_WATCHDOG) begin
      $error("watchdog: no SB finished in %0d cycles after SB %0d", SB_WATCHDOG, checked_sbs);
      $display("TEST FAILED: watchdog");
      $finish;
    end

    // A whole frame must end with its done pulse, a partial one is stopped
    if (errors == 0 && sb_limit == sb_count) begin
      idle = 0;
      while (!done_seen && idle < SB_WATCHDOG) begin
        @(posedge clk);
        idle++;
      end
      if (!done_seen) begin
        fail("no done pulse after the last SB");
      end
    end else begin
      @(negedge clk);
      stop = 1'b1;
      @(negedge clk);
      stop = 1'b0;
    end
    repeat (10) @(negedge clk);

    // Partitions chosen by the reference, and the guard's closed nodes
    for (int level = 0; level < 4; level++) begin
      string line;
      line = $sformatf("level %0d:", level);
      for (int partition = 0; partition < 4; partition++) begin
        int n;
        n = md_search_ref_parts(level, partition, sb_limit);
        line = {line, $sformatf(" %0d", n)};
        if (require_parts != 0 && n == 0) begin
          fail($sformatf("no node of level %0d chose partition %0d", level, partition));
        end
      end
      $display("md_search: NONE HORZ VERT SPLIT at %s", line);
    end
    for (int level = 0; level < 3; level++) begin
      $display("md_search: edge nodes at level %0d: no rows HORZ %0d SPLIT %0d, no columns VERT %0d SPLIT %0d, neither %0d",
               level, md_search_ref_edge(level, PART_CODE_HORZ, PARTITION_HORZ, sb_limit),
               md_search_ref_edge(level, PART_CODE_HORZ, PARTITION_SPLIT, sb_limit),
               md_search_ref_edge(level, PART_CODE_VERT, PARTITION_VERT, sb_limit),
               md_search_ref_edge(level, PART_CODE_VERT, PARTITION_SPLIT, sb_limit),
               md_search_ref_edge(level, PART_CODE_NONE, PARTITION_SPLIT, sb_limit));
    end
    $display("md_search: %0d closed nodes, %0d cut by the last mi row, %0d by the last mi column",
             md_search_ref_closed(0), md_search_ref_closed(1), md_search_ref_closed(2));
    if (require_closed_row != 0 && md_search_ref_closed(1) == 0) begin
      fail("no closed node at the partial SB row");
    end
    if (require_closed_col != 0 && md_search_ref_closed(2) == 0) begin
      fail("no closed node at the partial SB column");
    end
    $display(
        "md_search: %0dx%0d q%0d prune %0d guard %0d limit %0d, %0d of %0d SBs checked, mean %0d cycles per SB, max %0d",
        width, height, qindex, prune, guard, limit, checked_sbs, sb_count,
        (released_sbs > 0) ? int'(last_release / released_sbs) : 0, max_sb_cycles);
    if (errors != 0 || checked_sbs != sb_limit) begin
      $display("TEST FAILED: %0d mismatches against the reference, %0d of %0d SBs checked",
               errors, checked_sbs, sb_limit);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule : tb_md_search
