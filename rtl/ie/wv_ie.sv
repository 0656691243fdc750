// =============================================================================
// wv_ie.sv : intra estimation, stage E
// =============================================================================

module wv_ie
  import wv_pkg::*;
  import wv_ie_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       fctl_ie_stop_i,
    // frame control
    input  logic                                       fctl_ie_pipe_start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the geometry fields are read
    input  wv_frame_cfg_t                              fctl_ie_enc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       ie_fctl_done_o,
    // source bank
    input  logic                                       mem_ie_src_valid_i,
    input  logic          [            SRC_BANK_W-1:0] mem_ie_src_bank_i,
    output logic                                       ie_mem_src_done_o,
    output logic          [SRC_BANK_W+SRC_WADDR_W-1:0] ie_mem_src_addr_o,
    output logic                                       ie_mem_src_en_o,
    input  logic          [                     127:0] mem_ie_src_data_i,
    // candidate table
    output logic                                       ie_md_cand_valid_o,
    output logic                                       ie_md_cand_bank_o,
    input  logic                                       md_ie_cand_done_i,
    input  logic          [           CAND_ADDR_W-1:0] md_ie_cand_addr_i,
    input  logic                                       md_ie_cand_en_i,
    output wv_ie_cand_t                                ie_md_cand_data_o,
    // cost tables
    output logic                                       ie_prob_cost_en_o,
    output logic          [                      15:0] ie_prob_cost_addr_o,
    input  logic          [                      15:0] prob_ie_cost_i
);

  localparam int unsigned LOAD_WORDS = SRC_BANK_WORDS;
  localparam int unsigned LINE_WORDS = 8;
  localparam int unsigned BEAT_FIFO_W = IE_LANES * 8 + 1 + 2 + IE_TAG_W;

  logic clear;
  assign clear = fctl_ie_stop_i;

  // ===========================================================================
  // Frame and SB position
  // ===========================================================================
  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,
    ST_WAIT = 3'd1,
    ST_LOAD = 3'd2,
    ST_RUN  = 3'd3
  } state_e;

  state_e                   state_q;
  logic   [   MI_COL_W-1:0] mi_cols_q;
  logic   [   MI_ROW_W-1:0] mi_rows_q;
  logic   [     SB_COL_W:0] sb_cols_q;
  logic   [     SB_ROW_W:0] sb_rows_q;
  logic   [TILE_LOG2_W-1:0] tile_log2_q;
  logic   [   SB_COL_W-1:0] sb_col_q;
  logic   [   SB_ROW_W-1:0] sb_row_q;
  logic                     sb_last_col;
  logic                     sb_last;
  logic                     tile_start;
  logic                     cand_ready;
  logic                     cand_done;
  logic                     sb_begin;
  logic                     sb_begin_q;
  logic                     load_end;
  logic                     write_end;
  logic                     sb_end;
  logic   [            8:0] load_count_q;
  logic   [            9:0] write_count_q;
  logic                     walk_done_q;
  logic                     seq_done;
  logic                     table_we;

  assign sb_last_col = (7'(sb_col_q) == sb_cols_q - 1'b1);
  assign sb_last     = sb_last_col && (7'(sb_row_q) == sb_rows_q - 1'b1);
  assign sb_begin    = (state_q == ST_WAIT) && mem_ie_src_valid_i && cand_ready;
  assign sb_end      = (state_q == ST_RUN) && walk_done_q && (write_count_q == 10'(CAND_ENTRIES));
  assign cand_done   = sb_end;

  // A column starts a tile when (t * sb_cols) >> log2 names it for some t
  always_comb begin
    tile_start = 1'b0;
    for (int tile = 0; tile < MAX_TILE_COLS; tile++) begin
      if (tile < (1 << tile_log2_q)) begin
        if (((10'(tile) * 10'(sb_cols_q)) >> tile_log2_q) == 10'(sb_col_q)) begin
          tile_start = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      sb_col_q       <= '0;
      sb_row_q       <= '0;
      ie_fctl_done_o <= 1'b0;
    end else if (clear) begin
      state_q        <= ST_IDLE;
      sb_col_q       <= '0;
      sb_row_q       <= '0;
      ie_fctl_done_o <= 1'b0;
    end else begin
      ie_fctl_done_o <= 1'b0;
      unique case (state_q)
        ST_IDLE: begin
          if (fctl_ie_pipe_start_i) begin
            state_q  <= ST_WAIT;
            sb_col_q <= '0;
            sb_row_q <= '0;
          end
        end
        ST_WAIT: begin
          if (sb_begin) begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (load_end) begin
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (sb_end) begin
            if (sb_last) begin
              state_q        <= ST_IDLE;
              ie_fctl_done_o <= 1'b1;
            end else begin
              state_q <= ST_WAIT;
            end
            sb_col_q <= sb_last_col ? '0 : sb_col_q + 1'b1;
            if (sb_last_col) begin
              sb_row_q <= sb_row_q + 1'b1;
            end
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // The configuration follows the port while idle and holds from the start
  // on. The start pulse then drives the state alone and not the configuration
  // registers, which keeps the input path short.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mi_cols_q   <= '0;
      mi_rows_q   <= '0;
      sb_cols_q   <= '0;
      sb_rows_q   <= '0;
      tile_log2_q <= '0;
    end else if (state_q == ST_IDLE) begin
      mi_cols_q   <= fctl_ie_enc_cfg_i.mi_cols;
      mi_rows_q   <= fctl_ie_enc_cfg_i.mi_rows;
      sb_cols_q   <= fctl_ie_enc_cfg_i.sb_cols;
      sb_rows_q   <= fctl_ie_enc_cfg_i.sb_rows;
      tile_log2_q <= fctl_ie_enc_cfg_i.tile_cols_log2;
    end
  end

  // ===========================================================================
  // Source copy
  // ===========================================================================
  logic [SRC_BANK_W-1:0] src_bank_q;
  logic                  load_issue;
  logic                  load_data_q;
  logic [           8:0] load_word_q;
  logic                  line_issue;
  logic                  line_data_q;
  logic [           2:0] line_word_q;

  assign load_issue = (state_q == ST_LOAD) && (load_count_q < 9'(LOAD_WORDS));
  assign line_issue = (state_q == ST_LOAD) && (load_count_q < 9'(LINE_WORDS));
  assign load_end   = load_data_q && (load_word_q == 9'(LOAD_WORDS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_bank_q        <= '0;
      load_count_q      <= '0;
      load_data_q       <= 1'b0;
      line_data_q       <= 1'b0;
      ie_mem_src_done_o <= 1'b0;
      walk_done_q       <= 1'b0;
      write_count_q     <= '0;
    end else if (clear) begin
      load_count_q      <= '0;
      load_data_q       <= 1'b0;
      line_data_q       <= 1'b0;
      ie_mem_src_done_o <= 1'b0;
      walk_done_q       <= 1'b0;
      write_count_q     <= '0;
    end else begin
      load_data_q       <= load_issue;
      line_data_q       <= line_issue;
      ie_mem_src_done_o <= load_end;
      if (sb_begin) begin
        src_bank_q    <= mem_ie_src_bank_i;
        load_count_q  <= '0;
        walk_done_q   <= 1'b0;
        write_count_q <= '0;
      end else if (load_issue) begin
        load_count_q <= load_count_q + 1'b1;
      end
      if (seq_done) begin
        walk_done_q <= 1'b1;
      end
      if (table_we) begin
        write_count_q <= write_count_q + 1'b1;
      end
    end
  end

  // The SB edges and sizes are captured one cycle after the start, so that
  // mem_ie_src_valid_i reaches only the few registers of the load control and
  // not the wide captures. The line buffer overwrites sb_above_q one cycle
  // later still.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_begin_q <= 1'b0;
    end else begin
      sb_begin_q <= sb_begin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_word_q <= '0;
    end else if (load_issue) begin
      load_word_q <= load_count_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_issue) begin
      line_word_q <= load_count_q[2:0];
    end
  end

  assign ie_mem_src_en_o   = load_issue;
  assign ie_mem_src_addr_o = {src_bank_q, load_count_q};

  // Every source word is registered before the copy and line RAMs. After
  // hold repair the port leaves no time for the write select, so the writes,
  // the chroma hold and the SB edges run one cycle behind the port.
  logic [127:0] src_word_q;
  logic         write_valid_q;
  logic [  8:0] write_word_q;

  assign write_end = write_valid_q && (write_word_q == 9'(LOAD_WORDS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_word_q  <= '0;
    end else if (clear) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= load_data_q;
      if (load_data_q) begin
        write_word_q <= load_word_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_data_q) begin
      src_word_q <= mem_ie_src_data_i;
    end
  end

  // Chroma words carry eight U and eight V pixels. Two of them make one
  // 16-pixel word per plane, and U and V go to different banks, so both are
  // written in the same cycle.
  logic [         127:0]                  chroma_hold_q;
  logic [COPY_BANKS-1:0]                  copy_we;
  logic [COPY_BANKS-1:0][COPY_ADDR_W-1:0] copy_waddr;
  logic [COPY_BANKS-1:0][          127:0] copy_wdata;
  logic [         127:0]                  u_word;
  logic [         127:0]                  v_word;
  logic [           5:0]                  write_row;
  logic [           1:0]                  write_column;
  logic                                   write_chroma;

  assign write_chroma = write_word_q[8];
  assign write_row    = write_chroma ? {1'b0, write_word_q[6:2]} : write_word_q[7:2];
  assign write_column = write_word_q[1:0];

  always_comb begin
    for (int pos = 0; pos < 8; pos++) begin
      u_word[pos*8+:8]    = chroma_hold_q[pos*16+:8];
      u_word[64+pos*8+:8] = src_word_q[pos*16+:8];
      v_word[pos*8+:8]    = chroma_hold_q[pos*16+8+:8];
      v_word[64+pos*8+:8] = src_word_q[pos*16+8+:8];
    end
    copy_we    = '0;
    copy_waddr = '0;
    copy_wdata = '0;
    if (write_valid_q && !write_chroma) begin
      copy_we[{write_row[1:0], write_column[0]}]    = 1'b1;
      copy_waddr[{write_row[1:0], write_column[0]}] = {1'b0, write_row[5:2], write_column[1]};
      copy_wdata[{write_row[1:0], write_column[0]}] = src_word_q;
    end
    if (write_valid_q && write_chroma && write_column[0]) begin
      copy_we[{write_row[1:0], write_column[1]}]     = 1'b1;
      copy_waddr[{write_row[1:0], write_column[1]}]  = {3'd4, write_row[4:2]};
      copy_wdata[{write_row[1:0], write_column[1]}]  = u_word;
      copy_we[{write_row[1:0], !write_column[1]}]    = 1'b1;
      copy_waddr[{write_row[1:0], !write_column[1]}] = {3'd5, write_row[4:2]};
      copy_wdata[{write_row[1:0], !write_column[1]}] = v_word;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_q && write_chroma && !write_column[0]) begin
      chroma_hold_q <= src_word_q;
    end
  end

  logic [COPY_BANKS-1:0]                  copy_re;
  logic [COPY_BANKS-1:0][COPY_ADDR_W-1:0] copy_raddr;
  logic [COPY_BANKS-1:0][          127:0] copy_rdata;

  for (genvar bank = 0; bank < COPY_BANKS; bank++) begin : g_copy
    wv_ram_1r1w #(
        .WIDTH(128),
        .DEPTH(COPY_DEPTH)
    ) u_copy (
        .clk_i  (clk_i),
        .we_i   (copy_we[bank]),
        .waddr_i(copy_waddr[bank]),
        .wdata_i(copy_wdata[bank]),
        .re_i   (copy_re[bank]),
        .raddr_i(copy_raddr[bank]),
        .rdata_o(copy_rdata[bank])
    );
  end

  // ===========================================================================
  // SB neighbours
  // ===========================================================================
  // The line buffer holds the bottom source row of the SB row above, as four
  // luma words and four interleaved chroma words per SB column.
  logic                   line_en;
  logic                   line_we;
  logic [LINE_ADDR_W-1:0] line_addr;
  logic [          127:0] line_rdata;
  logic                   line_write;

  assign line_write = write_valid_q &&
      ((!write_chroma && write_row == 6'd63) || (write_chroma && write_row == 6'd31));
  assign line_en = line_issue || line_write;
  assign line_we = line_write;
  assign line_addr  = line_write ? {sb_col_q, write_chroma, write_column} :
      {sb_col_q, load_count_q[2:0]};

  wv_ram_sp #(
      .WIDTH(128),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk_i  (clk_i),
      .en_i   (line_en),
      .we_i   (line_we),
      .addr_i (line_addr),
      .wdata_i(src_word_q),
      .rdata_o(line_rdata)
  );

  logic [2:0][63:0][7:0] sb_above_q;
  logic [2:0][63:0][7:0] sb_left_q;
  logic [2:0][63:0][7:0] sb_left_next_q;
  logic [2:0][ 7:0]      sb_corner_q;

  always_ff @(posedge clk_i) begin
    // Chroma rows fill half of each 64-entry array and the rest reads as zero
    if (sb_begin_q) begin
      sb_above_q[1][63:32]     <= '0;
      sb_above_q[2][63:32]     <= '0;
      sb_left_next_q[1][63:32] <= '0;
      sb_left_next_q[2][63:32] <= '0;
      sb_left_q                <= sb_left_next_q;
      sb_corner_q[0]           <= sb_above_q[0][63];
      sb_corner_q[1]           <= sb_above_q[1][31];
      sb_corner_q[2]           <= sb_above_q[2][31];
    end
    if (line_data_q) begin
      if (!line_word_q[2]) begin
        for (int pos = 0; pos < 16; pos++) begin
          sb_above_q[0][{line_word_q[1:0], 4'(pos)}] <= line_rdata[pos*8+:8];
        end
      end else begin
        for (int pos = 0; pos < 8; pos++) begin
          sb_above_q[1][{line_word_q[1:0], 3'(pos)}] <= line_rdata[pos*16+:8];
          sb_above_q[2][{line_word_q[1:0], 3'(pos)}] <= line_rdata[pos*16+8+:8];
        end
      end
    end
    if (write_valid_q && write_column == 2'd3) begin
      if (!write_chroma) begin
        sb_left_next_q[0][write_row] <= src_word_q[127:120];
      end else begin
        sb_left_next_q[1][write_row] <= src_word_q[119:112];
        sb_left_next_q[2][write_row] <= src_word_q[127:120];
      end
    end
  end

  // ===========================================================================
  // Block walk
  // ===========================================================================
  logic signed [14:0] luma_width_q;
  logic signed [14:0] luma_height_q;
  logic signed [14:0] chroma_width_q;
  logic signed [14:0] chroma_height_q;
  logic               sb_top_q;
  logic               sb_tile_start_q;

  always_ff @(posedge clk_i) begin
    if (sb_begin_q) begin
      luma_width_q    <= $signed({2'b0, mi_cols_q, 3'b0}) - $signed({3'b0, sb_col_q, 6'b0});
      luma_height_q   <= $signed({3'b0, mi_rows_q, 3'b0}) - $signed({3'b0, sb_row_q, 6'b0});
      chroma_width_q  <= $signed({3'b0, mi_cols_q, 2'b0}) - $signed({4'b0, sb_col_q, 5'b0});
      chroma_height_q <= $signed({4'b0, mi_rows_q, 2'b0}) - $signed({4'b0, sb_row_q, 5'b0});
      sb_top_q        <= (sb_row_q == '0);
      sb_tile_start_q <= tile_start;
    end
  end

  logic                            req_valid;
  logic                            req_ready;
  logic                            req_pass;
  wv_tx_size_e                     req_tx_size;
  logic        [        63:0][7:0] req_above;
  logic        [         6:0]      req_above_avail;
  logic        [        31:0][7:0] req_left;
  logic        [         5:0]      req_left_avail;
  logic        [         7:0]      req_above_left;
  logic                            beat_valid;
  logic                            beat_ready;
  logic        [IE_LANES-1:0][7:0] beat_src;
  logic                            beat_last;
  wv_tx_size_e                     beat_tx_size;
  wv_ie_tag_t                      beat_tag;

  wv_ie_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .start_i          (write_end),
      .done_o           (seq_done),
      .sb_top_i         (sb_top_q),
      .sb_tile_start_i  (sb_tile_start_q),
      .luma_width_i     (luma_width_q),
      .luma_height_i    (luma_height_q),
      .chroma_width_i   (chroma_width_q),
      .chroma_height_i  (chroma_height_q),
      .sb_above_i       (sb_above_q),
      .sb_left_i        (sb_left_q),
      .sb_corner_i      (sb_corner_q),
      .copy_re_o        (copy_re),
      .copy_raddr_o     (copy_raddr),
      .copy_rdata_i     (copy_rdata),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready),
      .req_pass_o       (req_pass),
      .req_tx_size_o    (req_tx_size),
      .req_above_o      (req_above),
      .req_above_avail_o(req_above_avail),
      .req_left_o       (req_left),
      .req_left_avail_o (req_left_avail),
      .req_above_left_o (req_above_left),
      .beat_valid_o     (beat_valid),
      .beat_ready_i     (beat_ready),
      .beat_src_o       (beat_src),
      .beat_last_o      (beat_last),
      .beat_tx_size_o   (beat_tx_size),
      .beat_tag_o       (beat_tag)
  );

  // ===========================================================================
  // Predictors
  // ===========================================================================
  logic [IE_PRED_UNITS-1:0]                    pred_req_ready;
  logic [IE_PRED_UNITS-1:0]                    pred_valid;
  logic [IE_PRED_UNITS-1:0][IE_LANES-1:0][7:0] pred_beat;
  /* verilator lint_off UNUSEDSIGNAL */  // compared with the beat FIFO by the checker
  logic [IE_PRED_UNITS-1:0]                    pred_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        pred_pop;

  assign req_ready = &pred_req_ready;

  for (genvar unit = 0; unit < IE_PRED_UNITS; unit++) begin : g_pred
    wv_pred_mode_e unit_mode;
    assign unit_mode = wv_pred_mode_e'(req_pass ? 4'(unit + IE_PRED_UNITS) : 4'(unit));

    wv_intra_pred u_pred (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (clear),
        .req_valid_i      (req_valid && req_ready),
        .req_ready_o      (pred_req_ready[unit]),
        .req_mode_i       (unit_mode),
        .req_tx_size_i    (req_tx_size),
        .req_above_i      (req_above),
        .req_above_avail_i(req_above_avail),
        .req_left_i       (req_left),
        .req_left_avail_i (req_left_avail),
        .req_above_left_i (req_above_left),
        .pred_valid_o     (pred_valid[unit]),
        .pred_ready_i     (pred_pop),
        .pred_o           (pred_beat[unit]),
        .pred_last_o      (pred_last[unit])
    );
  end

  // ===========================================================================
  // Source beats waiting for their predictions
  // ===========================================================================
  logic        [BEAT_FIFO_W-1:0]      fifo_push_data;
  logic        [BEAT_FIFO_W-1:0]      fifo_pop_data;
  logic                               fifo_pop_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // bounded by the checker
  logic        [            3:0]      fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   IE_LANES-1:0][7:0] src_beat;
  logic                               src_last;
  wv_tx_size_e                        src_tx_size;
  wv_ie_tag_t                         src_tag;

  assign fifo_push_data = {beat_src, beat_last, beat_tx_size, beat_tag};
  assign {src_beat, src_last, src_tx_size, src_tag} = fifo_pop_data;
  assign pred_pop = fifo_pop_valid && (&pred_valid);

  wv_fifo #(
      .WIDTH(BEAT_FIFO_W),
      .DEPTH(8)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(beat_valid),
      .push_ready_o(beat_ready),
      .push_data_i (fifo_push_data),
      .pop_valid_o (fifo_pop_valid),
      .pop_ready_i (pred_pop),
      .pop_data_o  (fifo_pop_data),
      .level_o     (fifo_level)
  );

  // ===========================================================================
  // SATD and costs
  // ===========================================================================
  logic       [IE_PRED_UNITS-1:0]             satd_valid;
  logic       [IE_PRED_UNITS-1:0][SATD_W-1:0] satd;
  /* verilator lint_off UNUSEDSIGNAL */  // the five units run in lockstep, unit 0 speaks for all
  wv_ie_tag_t [IE_PRED_UNITS-1:0]             satd_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar unit = 0; unit < IE_PRED_UNITS; unit++) begin : g_satd
    logic [IE_LANES-1:0][RES_W-1:0] residual;
    for (genvar lane = 0; lane < IE_LANES; lane++) begin : g_res
      assign residual[lane] = RES_W'({1'b0, src_beat[lane]}) -
          RES_W'({1'b0, pred_beat[unit][lane]});
    end

    wv_ie_satd u_satd (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (clear),
        .valid_i  (pred_pop),
        .tx_size_i(src_tx_size),
        .last_i   (src_last),
        .tag_i    (src_tag),
        .res_i    (residual),
        .valid_o  (satd_valid[unit]),
        .satd_o   (satd[unit]),
        .tag_o    (satd_tag[unit])
    );
  end

  logic        [CAND_ENTRY_W-1:0] table_entry;
  wv_ie_cand_t                    table_data;

  wv_ie_cost u_cost (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .start_i            (fctl_ie_pipe_start_i),
      .ie_prob_cost_en_o  (ie_prob_cost_en_o),
      .ie_prob_cost_addr_o(ie_prob_cost_addr_o),
      .prob_ie_cost_i     (prob_ie_cost_i),
      .satd_valid_i       (&satd_valid),
      .satd_i             (satd),
      .satd_tag_i         (satd_tag[0]),
      .wr_en_o            (table_we),
      .wr_entry_o         (table_entry),
      .wr_data_o          (table_data)
  );

  // ===========================================================================
  // Candidate table
  // ===========================================================================
  logic cand_bank;

  wv_bank_ctrl #(
      .BANKS    (CAND_BANKS),
      .CONSUMERS(1)
  ) u_cand_banks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .prod_done_i (cand_done),
      .prod_ready_o(cand_ready),
      .prod_bank_o (cand_bank),
      .cons_done_i (md_ie_cand_done_i),
      .cons_valid_o(ie_md_cand_valid_o),
      .cons_bank_o (ie_md_cand_bank_o)
  );

  wv_ram_1r1w #(
      .WIDTH($bits(wv_ie_cand_t)),
      .DEPTH(CAND_BANKS * (1 << CAND_ENTRY_W))
  ) u_cand_table (
      .clk_i  (clk_i),
      .we_i   (table_we),
      .waddr_i({cand_bank, table_entry}),
      .wdata_i(table_data),
      .re_i   (md_ie_cand_en_i),
      .raddr_i(md_ie_cand_addr_i),
      .rdata_o(ie_md_cand_data_o)
  );

endmodule : wv_ie
