// =============================================================================
// wv_tq_fwd_pass.sv : forward 1-D transform of a beat
// =============================================================================

module wv_tq_fwd_pass
  import wv_pkg::*;
  import wv_tq_pkg::*;
#(
    parameter bit          COLUMN = 1'b0,
    parameter int unsigned IN_W   = 16
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  wv_tq_meta_t  in_meta_i,
    input  wv_tq_lanes_t in_data_i,
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output wv_tq_meta_t  out_meta_o,
    output wv_tq_lanes_t out_data_o
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned TAPS = 16;
  localparam int unsigned SAMPLE_W = IN_W + 1;
  localparam int unsigned PROD_W = 34;
  localparam int unsigned PART_W = 38;
  localparam int unsigned PARTS = 4;
  localparam int unsigned PAIRS = PARTS / 2;
  localparam int unsigned TAPS_PER_PART = TAPS / PARTS;
  localparam int unsigned ROW_SHIFT = 13;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [PART_W-1:0] partial_t;

  // Blocks of 4x4 and 8x8 take the short path and never reach this pass
  typedef enum logic [1:0] {
    KIND_DCT16,
    KIND_ADST16,
    KIND_DCT32
  } kind_e;

  logic                     advance;
  logic        [STAGES-1:0] valid_q;
  wv_tq_meta_t [STAGES-1:0] meta_q;
  kind_e                    kind;
  kind_e                    kind_q;
  logic                     adst;

  assign advance = !valid_q[STAGES-1] || out_ready_i;
  assign in_ready_o = advance;

  assign adst = COLUMN ? vert_adst(
      in_meta_i.tx_size, in_meta_i.tx_type
  ) : horz_adst(
      in_meta_i.tx_size, in_meta_i.tx_type
  );

  always_comb begin
    if (in_meta_i.tx_size == TX_32X32) begin
      kind = KIND_DCT32;
    end else begin
      kind = adst ? KIND_ADST16 : KIND_DCT16;
    end
  end

  // ===========================================================================
  // Stage 1, inputs and the folded 32-point inputs
  // ===========================================================================
  // Row k of the 32-point DCT matrix is symmetric for even k and antisymmetric
  // for odd k, so its 32 products fold into 16 on x[n] + x[31-n] or
  // x[n] - x[31-n]. The exact sum does not change.
  sample_t [LANES-1:0] sample_q;
  sample_t [ TAPS-1:0] fold_sum_q;
  sample_t [ TAPS-1:0] fold_diff_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sample_q[lane] <= SAMPLE_W'($signed(in_data_i[lane][IN_W-1:0]));
      end
      for (int tap = 0; tap < TAPS; tap++) begin
        fold_sum_q[tap] <= SAMPLE_W'($signed(
            in_data_i[tap][IN_W-1:0]
        )) + SAMPLE_W'($signed(
            in_data_i[31-tap][IN_W-1:0]
        ));
        fold_diff_q[tap] <= SAMPLE_W'($signed(
            in_data_i[tap][IN_W-1:0]
        )) - SAMPLE_W'($signed(
            in_data_i[31-tap][IN_W-1:0]
        ));
      end
      kind_q <= kind;
    end
  end

  // ===========================================================================
  // Stage 2, products
  // ===========================================================================
  // Each product picks its coefficient from the three matrices by constant
  // index, so that only a three-way select of constants sits before the
  // multiplier.
  product_t [LANES-1:0][TAPS-1:0] product;
  product_t [LANES-1:0][TAPS-1:0] product_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      localparam int unsigned INDEX16 = (lane / 16 * 16 + tap) % LANES;

      logic signed [15:0] coef;
      sample_t            sample;

      always_comb begin
        coef   = '0;
        sample = '0;
        case (kind_q)
          KIND_DCT16, KIND_ADST16: begin
            coef   = fwd_coef(TX_16X16, kind_q == KIND_ADST16, lane % 16, tap);
            sample = sample_q[INDEX16];
          end
          default: begin
            coef   = fwd_coef(TX_32X32, 1'b0, lane, tap);
            sample = (lane % 2 == 0) ? fold_sum_q[tap] : fold_diff_q[tap];
          end
        endcase
      end

      assign product[lane][tap] = PROD_W'(sample) * PROD_W'(coef);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      product_q <= product;
    end
  end

  // ===========================================================================
  // Stage 3, partial sums
  // ===========================================================================
  partial_t [LANES-1:0][PARTS-1:0] partial;
  partial_t [LANES-1:0][PARTS-1:0] partial_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        partial[lane][part] = '0;
        for (int tap = 0; tap < TAPS_PER_PART; tap++) begin
          partial[lane][part] += PART_W'(product_q[lane][part*TAPS_PER_PART+tap]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      partial_q <= partial;
    end
  end

  // ===========================================================================
  // Stage 4, pair sums
  // ===========================================================================
  partial_t [LANES-1:0][PAIRS-1:0] pair;
  partial_t [LANES-1:0][PAIRS-1:0] pair_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int half = 0; half < PAIRS; half++) begin
        pair[lane][half] = partial_q[lane][2*half] + partial_q[lane][2*half+1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      pair_q <= pair;
    end
  end

  // ===========================================================================
  // Stage 5, sum, rounding shift and saturation
  // ===========================================================================
  wv_tq_lanes_t result;
  wv_tq_lanes_t result_q;

  always_comb begin
    int unsigned shift;
    if (!COLUMN) begin
      shift = ROW_SHIFT;
    end else begin
      case (meta_q[3].tx_size)
        TX_4X4:   shift = 13;
        TX_8X8:   shift = 14;
        TX_16X16: shift = 15;
        default:  shift = 17;
      endcase
    end
    for (int lane = 0; lane < LANES; lane++) begin
      partial_t scaled;
      scaled = (pair_q[lane][0] + pair_q[lane][1] + (PART_W'(1) <<< (shift - 1))) >>> shift;
      if (scaled > 32767) begin
        result[lane] = 16'sd32767;
      end else if (scaled < -32767) begin
        result[lane] = -16'sd32767;
      end else begin
        result[lane] = ELEM_W'(scaled);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      result_q <= result;
    end
  end

  // ===========================================================================
  // Valid and block fields
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      meta_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
      meta_q  <= {meta_q[STAGES-2:0], in_meta_i};
    end
  end

  assign out_valid_o = valid_q[STAGES-1];
  assign out_meta_o  = meta_q[STAGES-1];
  assign out_data_o  = result_q;

endmodule : wv_tq_fwd_pass
