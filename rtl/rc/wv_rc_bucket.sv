// =============================================================================
// wv_rc_bucket.sv : one layer's bucket sizes, drains and fold
// =============================================================================

module wv_rc_bucket
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
  import wv_rc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Sizes and drains from the rates
    input  logic                     param_start_i,
    input  logic   [     RATE_W-1:0] param_drain_rate_i,
    input  logic   [     RATE_W-1:0] param_target_rate_i,
    input  logic   [     RATE_W-1:0] param_share_rate_i,
    input  logic   [      DUR_W-1:0] param_frame_dur_i,
    input  logic   [SCALED_MS_W-1:0] param_size_i,
    input  logic   [SCALED_MS_W-1:0] param_initial_i,
    output logic                     param_valid_o,
    output level_t                   param_size_o,
    output level_t                   param_target_size_o,
    output level_t                   param_share_bits_o,
    // Fold of one frame
    input  logic                     fold_start_i,
    input  logic                     fold_init_i,
    input  logic                     fold_corr_i,
    input  logic                     fold_active_i,
    input  logic                     fold_check_i,
    input  level_t                   fold_level_i,
    input  level_t                   fold_target_level_i,
    input  level_t                   fold_charge_i,
    output logic                     fold_valid_o,
    output level_t                   fold_level_o,
    output level_t                   fold_target_level_o,
    output logic                     fold_overflow_o,
    output level_t                   corr_level_o,
    output level_t                   corr_target_level_o
);

  localparam int unsigned FOLD_STAGES = 5;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned SUM_W = LEVEL_W + 1;
  localparam int unsigned DIFF_W = LEVEL_W + 2;
  localparam int unsigned HALF_W = LEVEL_W / 2;

  // ===========================================================================
  // Products of the rates, sizes already in ms x 1000
  // ===========================================================================
  logic                param_busy_q;
  logic   [STEP_W-1:0] step_q;
  logic                mul_start;
  logic                mul_step;
  level_t              drain_q;
  level_t              target_drain_q;
  level_t              share_q;
  level_t              size_q;
  level_t              target_size_q;
  level_t              initial_q;
  level_t              target_initial_q;
  logic                param_valid_q;

  assign mul_start = param_start_i && !param_busy_q;
  assign mul_step  = param_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_busy_q  <= 1'b0;
      step_q        <= '0;
      param_valid_q <= 1'b0;
    end else begin
      param_valid_q <= 1'b0;
      if (mul_start) begin
        param_busy_q <= 1'b1;
        step_q       <= '0;
      end else if (param_busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == STEP_W'(MUL_STEPS - 1)) begin
          param_busy_q  <= 1'b0;
          param_valid_q <= 1'b1;
        end
      end
    end
  end

  wv_rc_mul #(
      .MULTIPLICAND_W(RATE_W),
      .MULTIPLIER_W  (SCALED_MS_W)
  ) u_mul_drain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .step_i        (mul_step),
      .multiplicand_i(param_drain_rate_i),
      .multiplier_i  (SCALED_MS_W'(param_frame_dur_i)),
      .product_o     (drain_q)
  );

  wv_rc_mul #(
      .MULTIPLICAND_W(RATE_W),
      .MULTIPLIER_W  (SCALED_MS_W)
  ) u_mul_target_drain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .step_i        (mul_step),
      .multiplicand_i(param_target_rate_i),
      .multiplier_i  (SCALED_MS_W'(param_frame_dur_i)),
      .product_o     (target_drain_q)
  );

  wv_rc_mul #(
      .MULTIPLICAND_W(RATE_W),
      .MULTIPLIER_W  (SCALED_MS_W)
  ) u_mul_share (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .step_i        (mul_step),
      .multiplicand_i(param_share_rate_i),
      .multiplier_i  (SCALED_MS_W'(param_frame_dur_i)),
      .product_o     (share_q)
  );

  wv_rc_mul #(
      .MULTIPLICAND_W(RATE_W),
      .MULTIPLIER_W  (SCALED_MS_W)
  ) u_mul_size (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .step_i        (mul_step),
      .multiplicand_i(param_drain_rate_i),
      .multiplier_i  (param_size_i),
      .product_o     (size_q)
  );

  wv_rc_mul #(
      .MULTIPLICAND_W(RATE_W),
      .MULTIPLIER_W  (SCALED_MS_W)
  ) u_mul_target_size (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .step_i        (mul_step),
      .multiplicand_i(param_target_rate_i),
      .multiplier_i  (param_size_i),
      .product_o     (target_size_q)
  );

  wv_rc_mul #(
      .MULTIPLICAND_W(RATE_W),
      .MULTIPLIER_W  (SCALED_MS_W)
  ) u_mul_initial (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .step_i        (mul_step),
      .multiplicand_i(param_drain_rate_i),
      .multiplier_i  (param_initial_i),
      .product_o     (initial_q)
  );

  wv_rc_mul #(
      .MULTIPLICAND_W(RATE_W),
      .MULTIPLIER_W  (SCALED_MS_W)
  ) u_mul_target_initial (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .step_i        (mul_step),
      .multiplicand_i(param_target_rate_i),
      .multiplier_i  (param_initial_i),
      .product_o     (target_initial_q)
  );

  assign param_valid_o       = param_valid_q;
  assign param_size_o        = size_q;
  assign param_target_size_o = target_size_q;
  assign param_share_bits_o  = share_q;

  // ===========================================================================
  // Fold pipeline
  // ===========================================================================
  logic   [   FOLD_STAGES-1:0] fold_valid_q;
  logic                        init_q;
  logic                        active_q;
  logic                        check_q;
  level_t                      keep_level_q;
  level_t                      keep_target_q;
  level_t                      charge_q;
  level_t                      charge_target_q;
  level_t                      clip_level_q;
  level_t                      clip_target_q;
  logic   [          HALF_W:0] low_level_q;
  logic   [          HALF_W:0] low_target_q;
  logic   [LEVEL_W-HALF_W-1:0] high_level_q;
  logic   [LEVEL_W-HALF_W-1:0] high_charge_q;
  logic   [LEVEL_W-HALF_W-1:0] high_target_q;
  logic   [LEVEL_W-HALF_W-1:0] high_tcharge_q;
  logic   [         SUM_W-1:0] sum_level_q;
  logic   [         SUM_W-1:0] sum_target_q;
  logic   [        DIFF_W-1:0] diff_level_q;
  logic   [        DIFF_W-1:0] diff_target_q;
  level_t                      new_level_q;
  level_t                      new_target_q;
  logic                        overflow_q;
  level_t                      stage1_level;
  level_t                      stage1_target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q <= '0;
    end else begin
      fold_valid_q <= {fold_valid_q[FOLD_STAGES-2:0], fold_start_i};
    end
  end

  // Stage 1: clamp to the size, or take the initial levels
  assign stage1_level  = fold_init_i ? initial_q : fold_level_i;
  assign stage1_target = fold_init_i ? target_initial_q : fold_target_level_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q          <= 1'b0;
      active_q        <= 1'b0;
      check_q         <= 1'b0;
      keep_level_q    <= '0;
      keep_target_q   <= '0;
      charge_q        <= '0;
      charge_target_q <= '0;
      clip_level_q    <= '0;
      clip_target_q   <= '0;
    end else if (fold_start_i) begin
      init_q          <= fold_init_i;
      active_q        <= fold_active_i;
      check_q         <= fold_check_i;
      keep_level_q    <= fold_level_i;
      keep_target_q   <= fold_target_level_i;
      charge_q        <= fold_corr_i ? (size_q >> 1) : (fold_init_i ? '0 : fold_charge_i);
      charge_target_q <= fold_corr_i ? (target_size_q >> 1) : (fold_init_i ? '0 : fold_charge_i);
      clip_level_q    <= (stage1_level > size_q) ? size_q : stage1_level;
      clip_target_q   <= (stage1_target > target_size_q) ? target_size_q : stage1_target;
    end
  end

  // Stage 2: charge, added in two halves with the carry registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_level_q <= '0;
      low_target_q <= '0;
      high_level_q <= '0;
      high_charge_q <= '0;
      high_target_q <= '0;
      high_tcharge_q <= '0;
    end else if (fold_valid_q[0]) begin
      low_level_q <= (HALF_W + 1)'(clip_level_q[HALF_W-1:0]) + (HALF_W + 1)'(charge_q[HALF_W-1:0]);
      low_target_q   <= (HALF_W + 1)'(clip_target_q[HALF_W-1:0])
          + (HALF_W + 1)'(charge_target_q[HALF_W-1:0]);
      high_level_q <= clip_level_q[LEVEL_W-1:HALF_W];
      high_charge_q <= charge_q[LEVEL_W-1:HALF_W];
      high_target_q <= clip_target_q[LEVEL_W-1:HALF_W];
      high_tcharge_q <= charge_target_q[LEVEL_W-1:HALF_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_level_q  <= '0;
      sum_target_q <= '0;
    end else if (fold_valid_q[1]) begin
      sum_level_q <= {
        (SUM_W - HALF_W)'(high_level_q) + (SUM_W - HALF_W)'(high_charge_q)
          + (SUM_W - HALF_W)'(low_level_q[HALF_W]),
        low_level_q[HALF_W-1:0]
      };
      sum_target_q <= {
        (SUM_W - HALF_W)'(high_target_q) + (SUM_W - HALF_W)'(high_tcharge_q)
          + (SUM_W - HALF_W)'(low_target_q[HALF_W]),
        low_target_q[HALF_W-1:0]
      };
    end
  end

  // Stage 3: drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_level_q  <= '0;
      diff_target_q <= '0;
    end else if (fold_valid_q[2]) begin
      diff_level_q  <= DIFF_W'(sum_level_q) - (init_q ? '0 : DIFF_W'(drain_q));
      diff_target_q <= DIFF_W'(sum_target_q) - (init_q ? '0 : DIFF_W'(target_drain_q));
    end
  end

  // Stage 4: limit to 0 and the size, and flag an overflow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_level_q  <= '0;
      new_target_q <= '0;
      overflow_q   <= 1'b0;
    end else if (fold_valid_q[3]) begin
      overflow_q <= check_q && !diff_level_q[DIFF_W-1]
          && (diff_level_q[DIFF_W-2:0] > (DIFF_W - 1)'(size_q));
      if (!active_q) begin
        new_level_q  <= init_q ? '0 : keep_level_q;
        new_target_q <= init_q ? '0 : keep_target_q;
      end else begin
        if (diff_level_q[DIFF_W-1]) begin
          new_level_q <= '0;
        end else if (diff_level_q[DIFF_W-2:0] > (DIFF_W - 1)'(size_q)) begin
          new_level_q <= size_q;
        end else begin
          new_level_q <= LEVEL_W'(diff_level_q);
        end
        if (diff_target_q[DIFF_W-1]) begin
          new_target_q <= '0;
        end else if (diff_target_q[DIFF_W-2:0] > (DIFF_W - 1)'(target_size_q)) begin
          new_target_q <= target_size_q;
        end else begin
          new_target_q <= LEVEL_W'(diff_target_q);
        end
      end
    end
  end

  assign fold_valid_o        = fold_valid_q[FOLD_STAGES-1];
  assign fold_level_o        = new_level_q;
  assign fold_target_level_o = new_target_q;
  assign fold_overflow_o     = overflow_q;
  assign corr_level_o        = LEVEL_W'(sum_level_q);
  assign corr_target_level_o = LEVEL_W'(sum_target_q);

endmodule : wv_rc_bucket
