// =============================================================================
// wv_ie_cost.sv : block costs and three-candidate selection
// =============================================================================

module wv_ie_cost
  import wv_pkg::*;
  import wv_ie_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    // Mode rates, read from the cost tables at frame start
    input  logic                                        start_i,
    output logic                                        ie_prob_cost_en_o,
    output logic        [             15:0]             ie_prob_cost_addr_o,
    input  logic        [             15:0]             prob_ie_cost_i,
    // SATD of one transform block for five modes
    input  logic                                        satd_valid_i,
    input  logic        [IE_PRED_UNITS-1:0][SATD_W-1:0] satd_i,
    input  wv_ie_tag_t                                  satd_tag_i,
    // candidate table write
    output logic                                        wr_en_o,
    output logic        [ CAND_ENTRY_W-1:0]             wr_entry_o,
    output wv_ie_cand_t                                 wr_data_o
);

  typedef logic [INTRA_MODES-1:0][IE_COST_W-1:0] cost_vec_t;
  typedef logic [INTRA_MODES-1:0][IE_RATE_W-1:0] rate_vec_t;

  localparam int unsigned READ_CNT_W = $clog2(IE_RATE_READS + 1);

  // ===========================================================================
  // Rate reads
  // ===========================================================================
  // The twenty entries are read one a cycle after the frame starts. The
  // first SB copies its source bank for 384 cycles, so every rate is held
  // long before a cost needs it.
  logic      [READ_CNT_W-1:0] read_count_q;
  logic                       read_busy_q;
  logic      [           1:0] capture_valid_q;
  logic      [READ_CNT_W-1:0] capture_index_q [2];
  rate_vec_t                  rate_luma_q;
  rate_vec_t                  rate_chroma_q;
  logic      [ IE_RATE_W-1:0] read_rate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q     <= 1'b0;
      read_count_q    <= '0;
      capture_valid_q <= '0;
    end else if (clear_i) begin
      read_busy_q     <= 1'b0;
      read_count_q    <= '0;
      capture_valid_q <= '0;
    end else begin
      if (start_i) begin
        read_busy_q  <= 1'b1;
        read_count_q <= '0;
      end else if (read_busy_q) begin
        read_count_q <= read_count_q + 1'b1;
        if (read_count_q == READ_CNT_W'(IE_RATE_READS - 1)) begin
          read_busy_q <= 1'b0;
        end
      end
      capture_valid_q <= {capture_valid_q[0], read_busy_q && !start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    capture_index_q[0] <= read_count_q;
    capture_index_q[1] <= capture_index_q[0];
  end

  assign ie_prob_cost_en_o = read_busy_q && !start_i;
  assign ie_prob_cost_addr_o = (read_count_q < READ_CNT_W'(INTRA_MODES)) ?
      IE_COST_ADDR_Y + 16'(read_count_q) :
      IE_COST_ADDR_UV + 16'(read_count_q) - 16'(INTRA_MODES);

  // Entries never exceed 14,336, so the quarter-bit rate fits eight bits
  assign read_rate = IE_RATE_W'(prob_ie_cost_i >> IE_RATE_SHIFT);

  always_ff @(posedge clk_i) begin
    if (capture_valid_q[1]) begin
      for (int mode = 0; mode < INTRA_MODES; mode++) begin
        if (capture_index_q[1] == READ_CNT_W'(mode)) begin
          rate_luma_q[mode] <= read_rate;
        end
        if (capture_index_q[1] == READ_CNT_W'(mode + INTRA_MODES)) begin
          rate_chroma_q[mode] <= read_rate;
        end
      end
    end
  end

  // ===========================================================================
  // Pass pairing and block sums
  // ===========================================================================
  logic      [IE_PRED_UNITS-1:0][IE_COST_W-1:0] first_pass_q;
  cost_vec_t                                    both_passes;
  cost_vec_t                                    u_block_q;
  cost_vec_t                                    sum64_q;
  logic                                         pending64_q;
  logic                                         second_pass;
  logic                                         luma_select;
  logic                                         chroma_select;

  always_comb begin
    for (int unit = 0; unit < IE_PRED_UNITS; unit++) begin
      both_passes[unit] = first_pass_q[unit];
      both_passes[unit+IE_PRED_UNITS] = satd_tag_i.outside ? '0 : IE_COST_W'(satd_i[unit]);
    end
  end

  assign second_pass   = satd_valid_i && satd_tag_i.pass;
  assign luma_select   = second_pass && !satd_tag_i.chroma;
  assign chroma_select = second_pass && satd_tag_i.chroma && satd_tag_i.plane_v;

  always_ff @(posedge clk_i) begin
    if (satd_valid_i && !satd_tag_i.pass) begin
      for (int unit = 0; unit < IE_PRED_UNITS; unit++) begin
        first_pass_q[unit] <= satd_tag_i.outside ? '0 : IE_COST_W'(satd_i[unit]);
      end
    end
    if (second_pass && satd_tag_i.chroma && !satd_tag_i.plane_v) begin
      u_block_q <= both_passes;
    end
    if (luma_select && satd_tag_i.tx_size == TX_32X32) begin
      for (int mode = 0; mode < INTRA_MODES; mode++) begin
        sum64_q[mode] <= (satd_tag_i.index[1:0] == 2'd0) ? both_passes[mode] :
            sum64_q[mode] + both_passes[mode];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending64_q <= 1'b0;
    end else if (clear_i) begin
      pending64_q <= 1'b0;
    end else begin
      pending64_q <= luma_select && satd_tag_i.tx_size == TX_32X32 && satd_tag_i.index[1:0] == 2'd3;
    end
  end

  // ===========================================================================
  // Selection request
  // ===========================================================================
  // The 64x64 request takes the cycle after the last 32x32 result. That cycle
  // never carries another request, because a first-pass result always
  // follows a second-pass one.
  logic                         sel_valid_d;
  logic      [CAND_ENTRY_W-1:0] sel_entry_d;
  cost_vec_t                    sel_cost_d;
  logic      [CAND_ENTRY_W-1:0] entry_base;

  always_comb begin
    unique case ({
      satd_tag_i.chroma, satd_tag_i.tx_size
    })
      {1'b0, TX_4X4} :   entry_base = CAND_ENTRY_W'(ENTRY_Y4);
      {1'b0, TX_8X8} :   entry_base = CAND_ENTRY_W'(ENTRY_Y8);
      {1'b0, TX_16X16} : entry_base = CAND_ENTRY_W'(ENTRY_Y16);
      {1'b0, TX_32X32} : entry_base = CAND_ENTRY_W'(ENTRY_Y32);
      {1'b1, TX_4X4} :   entry_base = CAND_ENTRY_W'(ENTRY_UV4);
      {1'b1, TX_8X8} :   entry_base = CAND_ENTRY_W'(ENTRY_UV8);
      {1'b1, TX_16X16} : entry_base = CAND_ENTRY_W'(ENTRY_UV16);
      default:           entry_base = CAND_ENTRY_W'(ENTRY_UV32);
    endcase
  end

  always_comb begin
    sel_valid_d = pending64_q || luma_select || chroma_select;
    sel_entry_d = entry_base + CAND_ENTRY_W'(satd_tag_i.index);
    for (int mode = 0; mode < INTRA_MODES; mode++) begin
      if (pending64_q) begin
        sel_cost_d[mode] = sum64_q[mode] + IE_COST_W'(rate_luma_q[mode]);
      end else if (chroma_select) begin
        sel_cost_d[mode] = u_block_q[mode] + both_passes[mode] + IE_COST_W'(rate_chroma_q[mode]);
      end else begin
        sel_cost_d[mode] = both_passes[mode] + IE_COST_W'(rate_luma_q[mode]);
      end
    end
    if (pending64_q) begin
      sel_entry_d = CAND_ENTRY_W'(ENTRY_Y64);
    end
  end

  // ===========================================================================
  // Rank and pick
  // ===========================================================================
  logic                                sel1_valid_q;
  logic        [CAND_ENTRY_W-1:0]      sel1_entry_q;
  cost_vec_t                           sel1_cost_q;
  logic                                sel2_valid_q;
  logic        [CAND_ENTRY_W-1:0]      sel2_entry_q;
  cost_vec_t                           sel2_cost_q;
  logic        [ INTRA_MODES-1:0][3:0] rank_d;
  logic        [ INTRA_MODES-1:0][3:0] sel2_rank_q;
  wv_ie_cand_t                         pick_d;

  // A rank counts the cheaper modes and the equal ones of lower number
  always_comb begin
    for (int mode = 0; mode < INTRA_MODES; mode++) begin
      rank_d[mode] = '0;
      for (int other = 0; other < INTRA_MODES; other++) begin
        if (other != mode) begin
          if (sel1_cost_q[other] < sel1_cost_q[mode] ||
              (sel1_cost_q[other] == sel1_cost_q[mode] && other < mode)) begin
            rank_d[mode] = rank_d[mode] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    pick_d = '0;
    for (int cand = 0; cand < IE_CANDS; cand++) begin
      for (int mode = 0; mode < INTRA_MODES; mode++) begin
        if (sel2_rank_q[mode] == 4'(cand)) begin
          pick_d[cand].mode = wv_pred_mode_e'(mode);
          pick_d[cand].cost = sel2_cost_q[mode];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel1_valid_q <= 1'b0;
      sel2_valid_q <= 1'b0;
      wr_en_o      <= 1'b0;
    end else if (clear_i) begin
      sel1_valid_q <= 1'b0;
      sel2_valid_q <= 1'b0;
      wr_en_o      <= 1'b0;
    end else begin
      sel1_valid_q <= sel_valid_d;
      sel2_valid_q <= sel1_valid_q;
      wr_en_o      <= sel2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid_d) begin
      sel1_entry_q <= sel_entry_d;
      sel1_cost_q  <= sel_cost_d;
    end
    if (sel1_valid_q) begin
      sel2_entry_q <= sel1_entry_q;
      sel2_cost_q  <= sel1_cost_q;
      sel2_rank_q  <= rank_d;
    end
    if (sel2_valid_q) begin
      wr_entry_o <= sel2_entry_q;
      wr_data_o  <= pick_d;
    end
  end

endmodule : wv_ie_cost
