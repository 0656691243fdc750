// =============================================================================
// wv_tq_quant.sv : deadzone quantizer, dequantizer and end of block
// =============================================================================

module wv_tq_quant
  import wv_pkg::*;
  import wv_quant_pkg::*;
  import wv_tq_pkg::*;
  import wv_tq_tables_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    input  wv_tq_meta_t              in_meta_i,
    input  wv_tq_lanes_t             in_data_i,
    output logic                     out_valid_o,
    input  logic                     out_ready_i,
    output wv_tq_meta_t              out_meta_o,
    output wv_tq_lanes_t             out_level_o,
    output wv_tq_lanes_t             out_dequant_o,
    output logic         [EOB_W-1:0] out_eob_o
);

  localparam int unsigned STAGES = 10;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned PAIRS = 2;
  localparam int unsigned GROUPS_PER_PAIR = GROUPS / PAIRS;
  localparam int unsigned GROUP_LANES = LANES / GROUPS;
  localparam int unsigned MAG_W = 15;
  localparam int unsigned VALUE_W = 17;
  localparam int unsigned RECIP_W = 15;
  localparam int unsigned PROD_W = VALUE_W + RECIP_W;
  localparam int unsigned LEVEL_W = 16;
  localparam int unsigned DEQ_W = 27;
  localparam int unsigned DC_ROUND = 48;
  localparam int unsigned AC_ROUND = 40;

  typedef logic [LANES-1:0][MAG_W-1:0] mag_lanes_t;
  typedef logic [LANES-1:0][VALUE_W-1:0] value_lanes_t;
  typedef logic [LANES-1:0][PROD_W-1:0] prod_lanes_t;
  typedef logic [LANES-1:0][LEVEL_W-1:0] level_lanes_t;
  typedef logic [LANES-1:0][DEQ_W-1:0] deq_lanes_t;
  typedef logic [LANES-1:0][EOB_W-1:0] pos_lanes_t;

  logic                     advance;
  logic        [STAGES-1:0] valid_q;
  wv_tq_meta_t [STAGES-1:0] meta_q;

  assign advance    = !valid_q[STAGES-1] || out_ready_i;
  assign in_ready_o = advance;

  // ===========================================================================
  // Stage 1, magnitude and step lookups
  // ===========================================================================
  mag_lanes_t               mag_q;
  logic       [  LANES-1:0] neg1_q;
  wv_qstep_t                dc_step_q;
  wv_qstep_t                ac_step_q;
  logic       [RECIP_W-1:0] dc_recip_q;
  logic       [RECIP_W-1:0] ac_recip_q;
  mag_lanes_t               mag;
  logic       [  LANES-1:0] neg;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [ELEM_W-1:0] coef;
      logic                     used;
      used = (lane < 16) || (in_meta_i.tx_size != TX_4X4);
      coef = used ? $signed(in_data_i[lane]) : '0;
      neg[lane] = coef < 0;
      mag[lane] = MAG_W'(coef < 0 ? -coef : coef);
    end
  end

  // ===========================================================================
  // Stage 2, rounded magnitude
  // ===========================================================================
  value_lanes_t                          value_q;
  logic         [LANES-1:0]              neg2_q;
  logic         [LANES-1:0][QSTEP_W-1:0] step2_q;
  logic         [LANES-1:0][RECIP_W-1:0] recip2_q;
  value_lanes_t                          value;
  logic         [LANES-1:0][QSTEP_W-1:0] step;
  logic         [LANES-1:0][RECIP_W-1:0] recip;

  always_comb begin
    logic wide;
    wide = (meta_q[0].tx_size == TX_32X32);
    for (int lane = 0; lane < LANES; lane++) begin
      logic               is_dc;
      logic [QSTEP_W+6:0] scaled;
      is_dc = (lane == 0) && (meta_q[0].beat == '0);
      step[lane] = is_dc ? dc_step_q : ac_step_q;
      recip[lane] = is_dc ? dc_recip_q : ac_recip_q;
      scaled = (QSTEP_W + 7)'(step[lane]) * (QSTEP_W + 7)'(is_dc ? DC_ROUND : AC_ROUND);
      value[lane] = (VALUE_W'(mag_q[lane]) << wide) + VALUE_W'(scaled >> 7);
    end
  end

  // ===========================================================================
  // Stage 3, partial products of the reciprocal
  // ===========================================================================
  // The reciprocal is split at bit RECIP_SPLIT and its two products are
  // added in the next stage, because one full product missed the clock.
  localparam int unsigned RECIP_SPLIT = 8;

  prod_lanes_t                           prod_low3_q;
  prod_lanes_t                           prod_high3_q;
  logic         [LANES-1:0]              neg3_q;
  logic         [LANES-1:0][QSTEP_W-1:0] step3_q;

  // ===========================================================================
  // Stage 4, reciprocal product
  // ===========================================================================
  prod_lanes_t                           prod_q;
  logic         [LANES-1:0]              neg4_q;
  logic         [LANES-1:0][QSTEP_W-1:0] step4_q;

  // ===========================================================================
  // Stage 5, level and its dequantized value
  // ===========================================================================
  level_lanes_t                          level5_q;
  deq_lanes_t                            deq5_q;
  logic         [LANES-1:0]              neg5_q;
  logic         [LANES-1:0][QSTEP_W-1:0] step5_q;
  level_lanes_t                          level5;
  deq_lanes_t                            deq5;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      level5[lane] = LEVEL_W'(prod_q[lane] >> 16);
      deq5[lane]   = DEQ_W'(level5[lane]) * DEQ_W'(step4_q[lane]);
    end
  end

  // ===========================================================================
  // Stage 6, 16-bit dequantization limit and signs
  // ===========================================================================
  wv_tq_lanes_t             level6_q;
  wv_tq_lanes_t             deq6_q;
  logic         [LANES-1:0] nonzero6_q;
  wv_tq_lanes_t             level6;
  wv_tq_lanes_t             deq6;
  logic         [LANES-1:0] nonzero6;

  always_comb begin
    logic             wide;
    logic [DEQ_W-1:0] limit;
    wide  = (meta_q[4].tx_size == TX_32X32);
    limit = wide ? DEQ_W'(65535) : DEQ_W'(32767);
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LEVEL_W-1:0] level_mag;
      logic [  DEQ_W-1:0] deq_mag;
      level_mag = level5_q[lane];
      deq_mag   = deq5_q[lane];
      if (deq_mag > limit) begin
        level_mag = level_mag - 1'b1;
        deq_mag   = deq_mag - DEQ_W'(step5_q[lane]);
      end
      deq_mag = deq_mag >> wide;
      level6[lane] = neg5_q[lane] ? -level_mag : level_mag;
      deq6[lane] = neg5_q[lane] ? -ELEM_W'(deq_mag) : ELEM_W'(deq_mag);
      nonzero6[lane] = (level_mag != '0);
    end
  end

  // ===========================================================================
  // Stage 7, scan position of each nonzero level
  // ===========================================================================
  wv_tq_lanes_t level7_q;
  wv_tq_lanes_t deq7_q;
  pos_lanes_t   pos7_q;
  pos_lanes_t   pos7;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [9:0] raster;
      raster = 10'({meta_q[5].beat, 5'(lane)});
      pos7[lane] = nonzero6_q[lane] ?
          EOB_W'(scan_pos(meta_q[5].tx_size, meta_q[5].tx_type, raster)) + 1'b1 : '0;
    end
  end

  // ===========================================================================
  // Stage 8, largest position in each group of four lanes
  // ===========================================================================
  wv_tq_lanes_t                         level8_q;
  wv_tq_lanes_t                         deq8_q;
  logic         [GROUPS-1:0][EOB_W-1:0] group_max8_q;
  logic         [GROUPS-1:0][EOB_W-1:0] group_max;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_max[group] = '0;
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        if (pos7_q[group*GROUP_LANES+lane] > group_max[group]) begin
          group_max[group] = pos7_q[group*GROUP_LANES+lane];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 9, largest position in each half beat
  // ===========================================================================
  wv_tq_lanes_t                        level9_q;
  wv_tq_lanes_t                        deq9_q;
  logic         [PAIRS-1:0][EOB_W-1:0] pair_max9_q;
  logic         [PAIRS-1:0][EOB_W-1:0] pair_max;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_max[pair] = '0;
      for (int group = 0; group < GROUPS_PER_PAIR; group++) begin
        if (group_max8_q[pair*GROUPS_PER_PAIR+group] > pair_max[pair]) begin
          pair_max[pair] = group_max8_q[pair*GROUPS_PER_PAIR+group];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 10, running end of block
  // ===========================================================================
  wv_tq_lanes_t             level10_q;
  wv_tq_lanes_t             deq10_q;
  logic         [EOB_W-1:0] eob10_q;
  logic         [EOB_W-1:0] beat_max;

  assign beat_max = (pair_max9_q[1] > pair_max9_q[0]) ? pair_max9_q[1] : pair_max9_q[0];

  // ===========================================================================
  // Pipeline
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      meta_q  <= '0;
      eob10_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      eob10_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
      meta_q  <= {meta_q[STAGES-2:0], in_meta_i};
      if (valid_q[8]) begin
        eob10_q <= (meta_q[8].beat == '0 || beat_max > eob10_q) ? beat_max : eob10_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      mag_q      <= mag;
      neg1_q     <= neg;
      dc_step_q  <= dc_q(in_meta_i.qindex);
      ac_step_q  <= ac_q(in_meta_i.qindex);
      dc_recip_q <= RECIP_DC[in_meta_i.qindex];
      ac_recip_q <= RECIP_AC[in_meta_i.qindex];

      value_q    <= value;
      neg2_q     <= neg1_q;
      step2_q    <= step;
      recip2_q   <= recip;

      for (int lane = 0; lane < LANES; lane++) begin
        prod_low3_q[lane] <= PROD_W'(value_q[lane]) * PROD_W'(recip2_q[lane][RECIP_SPLIT-1:0]);
        prod_high3_q[lane] <= PROD_W'(value_q[lane]) *
            PROD_W'(recip2_q[lane][RECIP_W-1:RECIP_SPLIT]);
      end
      neg3_q  <= neg2_q;
      step3_q <= step2_q;

      for (int lane = 0; lane < LANES; lane++) begin
        prod_q[lane] <= prod_low3_q[lane] + (prod_high3_q[lane] << RECIP_SPLIT);
      end
      neg4_q       <= neg3_q;
      step4_q      <= step3_q;

      level5_q     <= level5;
      deq5_q       <= deq5;
      neg5_q       <= neg4_q;
      step5_q      <= step4_q;

      level6_q     <= level6;
      deq6_q       <= deq6;
      nonzero6_q   <= nonzero6;

      level7_q     <= level6_q;
      deq7_q       <= deq6_q;
      pos7_q       <= pos7;

      level8_q     <= level7_q;
      deq8_q       <= deq7_q;
      group_max8_q <= group_max;

      level9_q     <= level8_q;
      deq9_q       <= deq8_q;
      pair_max9_q  <= pair_max;

      level10_q    <= level9_q;
      deq10_q      <= deq9_q;
    end
  end

  assign out_valid_o   = valid_q[STAGES-1];
  assign out_meta_o    = meta_q[STAGES-1];
  assign out_level_o   = level10_q;
  assign out_dequant_o = deq10_q;
  assign out_eob_o     = eob10_q;

endmodule : wv_tq_quant
