// =============================================================================
// wv_tq_rate_sum.sv : scan pass of the coefficient rate
// =============================================================================

module wv_tq_rate_sum
  import wv_pkg::*;
  import wv_prob_cost_pkg::wv_coef_cost_t;
  import wv_tq_rate_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     clear_i,
    // Chunk read from the store
    input  logic                                                     chunk_valid_i,
    input  logic                                                     chunk_first_i,
    input  logic                                                     chunk_last_i,
    input  logic          [   CHUNK_W-1:0]                           chunk_index_i,
    input  wv_tx_size_e                                              chunk_size_i,
    input  logic          [      SCAN_W:0]                           chunk_eob_i,
    input  wv_rate_pos_t  [RATE_LANES-1:0]                           chunk_pos_i,
    input  logic                                                     chunk_slot_i,
    // Components of the two held slices, by band and context
    input  wv_coef_cost_t [           1:0][BANDS-1:0][BAND_CTXS-1:0] slice_i,
    // Sign and extra-bit cost of the block, taken with its first chunk
    input  logic          [     SUM_W-1:0]                           base_i,
    output logic                                                     base_take_o,
    // Block rate
    output logic                                                     rate_valid_o,
    output logic          [    RATE_W-1:0]                           rate_o
);

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [LANE_COST_W-1:0] cost_t;

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_LANES = RATE_LANES / GROUPS;

  // ===========================================================================
  // B0: chunk register
  // ===========================================================================
  logic                          b0_valid_q;
  logic                          b0_first_q;
  logic                          b0_last_q;
  logic         [   CHUNK_W-1:0] b0_chunk_q;
  wv_tx_size_e                   b0_size_q;
  logic         [      SCAN_W:0] b0_eob_q;
  wv_rate_pos_t [RATE_LANES-1:0] b0_pos_q;
  logic                          b0_carry_q;
  logic                          b0_slot_q;
  logic                          last_nonzero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b0_valid_q <= 1'b0;
    end else if (clear_i) begin
      b0_valid_q <= 1'b0;
    end else begin
      b0_valid_q <= chunk_valid_i;
    end
  end

  // The last token of a chunk decides the more-coefficients bit of the first
  // position of the next chunk. Position 0 always has the bit.
  always_ff @(posedge clk_i) begin
    if (chunk_valid_i) begin
      b0_first_q <= chunk_first_i;
      b0_last_q <= chunk_last_i;
      b0_chunk_q <= chunk_index_i;
      b0_size_q <= chunk_size_i;
      b0_eob_q <= chunk_eob_i;
      b0_pos_q <= chunk_pos_i;
      b0_slot_q <= chunk_slot_i;
      b0_carry_q <= chunk_first_i || last_nonzero_q;
      last_nonzero_q <= (chunk_pos_i[RATE_LANES-1].token != TOKEN_ZERO);
    end
  end

  // ===========================================================================
  // B1: lane costs
  // ===========================================================================
  logic                   b1_valid_q;
  logic                   b1_first_q;
  logic                   b1_last_q;
  cost_t [RATE_LANES-1:0] b1_cost_q;
  logic  [      SCAN_W:0] entries;

  assign entries = (SCAN_W + 1)'(16) << (2 * b0_size_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
    end else if (clear_i) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= b0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b0_valid_q) begin
      b1_first_q <= b0_first_q;
      b1_last_q  <= b0_last_q;
      for (int lane = 0; lane < RATE_LANES; lane++) begin
        logic          [SCAN_W:0] position;
        logic          [     2:0] band;
        logic                     below;
        logic                     at_eob;
        logic                     more;
        wv_coef_cost_t            comp;
        cost_t                    token_cost;
        cost_t                    lane_cost;
        position = (SCAN_W + 1)'({b0_chunk_q, 5'(lane)});
        band     = (b0_chunk_q == '0) ? first_chunk_band(b0_size_q == TX_4X4, lane) : 3'd5;
        // Contexts above 5 and tokens past CAT6 never occur. The clamps keep
        // every index inside its array.
        comp     = slice_i[b0_slot_q][band][(b0_pos_q[lane].ctx>3'd5)?3'd5 : b0_pos_q[lane].ctx];
        below    = (position < b0_eob_q);
        at_eob   = (position == b0_eob_q) && (position < entries);
        more     = (lane == 0) ? b0_carry_q : (b0_pos_q[lane-1].token != TOKEN_ZERO);
        case (b0_pos_q[lane].token)
          TOKEN_ZERO: token_cost = cost_t'(comp.zero);
          TOKEN_ONE:  token_cost = cost_t'(comp.nonzero) + cost_t'(comp.one);
          default: begin
            token_cost = cost_t'(comp.nonzero) + cost_t'(comp.above_one) +
                cost_t'(comp.tail[(b0_pos_q[lane].token > TOKEN_CAT6) ?
                4'd8 : 4'(b0_pos_q[lane].token - TOKEN_TWO)]);
          end
        endcase
        lane_cost = '0;
        if (below) begin
          lane_cost = token_cost + (more ? cost_t'(comp.more) : '0);
        end
        if (at_eob) begin
          lane_cost = cost_t'(comp.eob);
        end
        b1_cost_q[lane] <= lane_cost;
      end
    end
  end

  // ===========================================================================
  // B2: partial sums, B3: block total
  // ===========================================================================
  logic                         b2_valid_q;
  logic                         b2_first_q;
  logic                         b2_last_q;
  logic [GROUPS-1:0][SUM_W-1:0] b2_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
    end else if (clear_i) begin
      b2_valid_q <= 1'b0;
    end else begin
      b2_valid_q <= b1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b1_valid_q) begin
      b2_first_q <= b1_first_q;
      b2_last_q  <= b1_last_q;
      for (int group = 0; group < GROUPS; group++) begin
        b2_sum_q[group] <= sum8(b1_cost_q[group*GROUP_LANES+:GROUP_LANES]);
      end
    end
  end

  sum_t acc_q;
  sum_t chunk_sum;
  sum_t acc_next;

  always_comb begin
    chunk_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      chunk_sum = chunk_sum + b2_sum_q[group];
    end
    acc_next = (b2_first_q ? base_i : acc_q) + chunk_sum;
  end

  assign base_take_o = b2_valid_q && b2_first_q;

  always_ff @(posedge clk_i) begin
    if (b2_valid_q) begin
      acc_q <= acc_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_valid_o <= 1'b0;
    end else if (clear_i) begin
      rate_valid_o <= 1'b0;
    end else begin
      rate_valid_o <= b2_valid_q && b2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b2_valid_q && b2_last_q) begin
      rate_o <= (acc_next > sum_t'(RATE_MAX)) ? RATE_MAX : RATE_W'(acc_next);
    end
  end

endmodule : wv_tq_rate_sum
