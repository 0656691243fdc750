// =============================================================================
// wv_tq_rate_scan.sv : raster pass of the coefficient rate
// =============================================================================

module wv_tq_rate_scan
  import wv_pkg::*;
  import wv_tq_pkg::scan_pos;
  import wv_tq_rate_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    // Level beats as the paths deliver them
    input  logic                                       beat_valid_i,
    input  logic          [RATE_LANES-1:0][COEF_W-1:0] beat_level_i,
    input  wv_rate_info_t                              beat_info_i,
    input  logic          [   CHUNK_W-1:0]             beat_index_i,
    input  logic                                       beat_last_i,
    input  logic          [           1:0]             beat_buf_i,
    // Store writes
    output logic                                       wr_en_o,
    output logic          [           1:0]             wr_buf_o,
    output wv_tx_size_e                                wr_size_o,
    output wv_scan_kind_e                              wr_kind_o,
    output logic          [   CHUNK_W-1:0]             wr_beat_o,
    output wv_rate_pos_t  [RATE_LANES-1:0]             wr_data_o,
    // Block written to the store, with its end of block
    output logic                                       ready_o,
    output logic          [           1:0]             ready_buf_o,
    output logic          [      SCAN_W:0]             ready_eob_o,
    // Sign and extra-bit cost of the block, a few cycles later
    output logic                                       sum_valid_o,
    output logic          [     SUM_W-1:0]             sum_o
);

  typedef logic [SCAN_W:0] eob_t;
  typedef logic [SUM_W-1:0] sum_t;

  // ===========================================================================
  // A0: beat register
  // ===========================================================================
  logic                                       a0_valid_q;
  logic          [RATE_LANES-1:0][COEF_W-1:0] a0_level_q;
  wv_rate_info_t                              a0_info_q;
  logic          [   CHUNK_W-1:0]             a0_beat_q;
  logic                                       a0_last_q;
  logic          [           1:0]             a0_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a0_valid_q <= 1'b0;
    end else if (clear_i) begin
      a0_valid_q <= 1'b0;
    end else begin
      a0_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      a0_level_q <= beat_level_i;
      a0_info_q  <= beat_info_i;
      a0_beat_q  <= beat_index_i;
      a0_last_q  <= beat_last_i;
      a0_buf_q   <= beat_buf_i;
    end
  end

  // ===========================================================================
  // A1: tokens, energies and scan positions
  // ===========================================================================
  logic                                     a1_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the slice fields serve the loader
  wv_rate_info_t                            a1_info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [   CHUNK_W-1:0]           a1_beat_q;
  logic                                     a1_last_q;
  logic          [           1:0]           a1_buf_q;
  wv_token_e     [RATE_LANES-1:0]           a1_token_q;
  logic          [RATE_LANES-1:0][    13:0] a1_extra_q;
  logic          [RATE_LANES-1:0][SCAN_W:0] a1_eob_q;  // scan position + 1, or 0

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
    end else if (clear_i) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= a0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a0_valid_q) begin
      a1_info_q <= a0_info_q;
      a1_beat_q <= a0_beat_q;
      a1_last_q <= a0_last_q;
      a1_buf_q  <= a0_buf_q;
      for (int lane = 0; lane < RATE_LANES; lane++) begin
        logic      [COEF_W-1:0] level;
        logic      [      14:0] magnitude;
        wv_token_e              token;
        level     = a0_level_q[lane];
        magnitude = level[COEF_W-1] ? 15'(-level) : 15'(level);
        token     = token_of(magnitude);
        a1_token_q[lane] <= token;
        a1_extra_q[lane] <= 14'(magnitude - cat_base(token));
        a1_eob_q[lane] <= (magnitude == '0) ? '0 : (SCAN_W + 1)'(scan_pos(
            a0_info_q.tx_size, a0_info_q.tx_type, {a0_beat_q, 5'(lane)}
        )) + 1'b1;
        // Lanes past a 4x4 block carry no level
        if ((a0_info_q.tx_size == TX_4X4) && (lane >= 16)) begin
          a1_token_q[lane] <= TOKEN_ZERO;
          a1_eob_q[lane]   <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // A2: contexts, store writes, lane costs
  // ===========================================================================
  logic          [RATE_LANES-1:0][   ENERGY_W-1:0] energy;
  logic          [RATE_LANES-1:0][   ENERGY_W-1:0] prev_energy_q;
  logic          [RATE_LANES-1:0][TOKEN_CTX_W-1:0] token_ctx;
  wv_scan_kind_e                                   a1_kind;
  int unsigned                                     size_log2;

  assign a1_kind   = scan_kind(a1_info_q.tx_size, a1_info_q.tx_type);
  assign size_log2 = 2 + int'(a1_info_q.tx_size);

  always_comb begin
    for (int lane = 0; lane < RATE_LANES; lane++) begin
      energy[lane] = energy_of(a1_token_q[lane]);
    end
  end

  // Left neighbour in the same beat, above neighbour in the same beat or in
  // the last row of the beat before
  always_comb begin
    for (int lane = 0; lane < RATE_LANES; lane++) begin
      int unsigned                width;
      int unsigned                column;
      int unsigned                row_in_beat;
      logic                       first_row;
      logic        [ENERGY_W-1:0] left;
      logic        [ENERGY_W-1:0] above;
      width       = 1 << size_log2;
      column      = lane & (width - 1);
      row_in_beat = lane >> size_log2;
      first_row   = (row_in_beat == 0) && (a1_beat_q == '0);
      left        = (column != 0) ? energy[5'(lane+RATE_LANES-1)] : '0;
      if (row_in_beat != 0) begin
        above = energy[5'(lane+RATE_LANES-width)];
      end else begin
        above = prev_energy_q[5'(lane+RATE_LANES-width)];
      end
      if ((lane == 0) && (a1_beat_q == '0)) begin
        token_ctx[lane] = TOKEN_CTX_W'(a1_info_q.nz_ctx);
      end else if (first_row) begin
        token_ctx[lane] = left;
      end else if (column == 0) begin
        token_ctx[lane] = above;
      end else begin
        unique case (a1_kind)
          SCAN_ROW: token_ctx[lane] = left;
          SCAN_COL: token_ctx[lane] = above;
          default:  token_ctx[lane] = TOKEN_CTX_W'((4'd1 + 4'(above) + 4'(left)) >> 1);
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_valid_q) begin
      prev_energy_q <= energy;
    end
  end

  assign wr_en_o   = a1_valid_q;
  assign wr_buf_o  = a1_buf_q;
  assign wr_size_o = a1_info_q.tx_size;
  assign wr_kind_o = a1_kind;
  assign wr_beat_o = a1_beat_q;

  always_comb begin
    for (int lane = 0; lane < RATE_LANES; lane++) begin
      wr_data_o[lane].token = a1_token_q[lane];
      wr_data_o[lane].ctx   = token_ctx[lane];
    end
  end

  // End of block: the beat's largest nonzero scan position, merged with the
  // block's so far in the stage that writes the store
  eob_t beat_eob;
  eob_t block_eob_q;
  eob_t block_eob_next;

  // A tree of pairwise maxima, five levels deep
  always_comb begin
    eob_t candidate[RATE_LANES];
    for (int lane = 0; lane < RATE_LANES; lane++) begin
      candidate[lane] = a1_eob_q[lane];
    end
    for (int width = RATE_LANES / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        candidate[index] = (candidate[2*index] > candidate[2*index+1]) ? candidate[2*index] :
            candidate[2*index+1];
      end
    end
    beat_eob       = candidate[0];
    block_eob_next = ((a1_beat_q == '0) || (beat_eob > block_eob_q)) ? beat_eob : block_eob_q;
  end

  always_ff @(posedge clk_i) begin
    if (a1_valid_q) begin
      block_eob_q <= block_eob_next;
    end
  end

  assign ready_o     = a1_valid_q && a1_last_q;
  assign ready_buf_o = a1_buf_q;
  assign ready_eob_o = block_eob_next;

  // Sign and extra bits
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_LANES = RATE_LANES / GROUPS;

  logic                                   a2_valid_q;
  logic                                   a2_last_q;
  logic                                   a2_first_q;
  logic [RATE_LANES-1:0][LANE_COST_W-1:0] a2_cost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
    end else if (clear_i) begin
      a2_valid_q <= 1'b0;
    end else begin
      a2_valid_q <= a1_valid_q;
    end
  end

  logic [RATE_LANES-1:0][LANE_COST_W-1:0] lane_cost;

  for (genvar lane = 0; lane < RATE_LANES; lane++) begin : g_lane_cost
    assign lane_cost[lane] = level_cost(a1_token_q[lane], a1_extra_q[lane]);
  end

  always_ff @(posedge clk_i) begin
    if (a1_valid_q) begin
      a2_last_q  <= a1_last_q;
      a2_first_q <= (a1_beat_q == '0);
      a2_cost_q  <= lane_cost;
    end
  end

  // ===========================================================================
  // A3: partial sums, then the block total
  // ===========================================================================
  logic                         a3_valid_q;
  logic                         a3_last_q;
  logic                         a3_first_q;
  logic [GROUPS-1:0][SUM_W-1:0] a3_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a3_valid_q <= 1'b0;
    end else if (clear_i) begin
      a3_valid_q <= 1'b0;
    end else begin
      a3_valid_q <= a2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a2_valid_q) begin
      a3_last_q  <= a2_last_q;
      a3_first_q <= a2_first_q;
      for (int group = 0; group < GROUPS; group++) begin
        a3_sum_q[group] <= sum8(a2_cost_q[group*GROUP_LANES+:GROUP_LANES]);
      end
    end
  end

  sum_t block_sum_q;
  sum_t beat_sum;
  sum_t block_sum_next;

  always_comb begin
    beat_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      beat_sum = beat_sum + a3_sum_q[group];
    end
    block_sum_next = a3_first_q ? beat_sum : block_sum_q + beat_sum;
  end

  always_ff @(posedge clk_i) begin
    if (a3_valid_q) begin
      block_sum_q <= block_sum_next;
    end
  end

  assign sum_valid_o = a3_valid_q && a3_last_q;
  assign sum_o       = block_sum_next;

endmodule : wv_tq_rate_scan
