// =============================================================================
// wv_rc_bucket.sv : one layer's bucket sizes, drains and fold
// =============================================================================

module wv_rc_bucket
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
  import wv_rc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // Sizes and drains from the rates
    input  logic                param_start_i,
    input  logic   [RATE_W-1:0] param_drain_rate_i,
    input  logic   [RATE_W-1:0] param_target_rate_i,
    input  logic   [RATE_W-1:0] param_share_rate_i,
    input  logic   [ DUR_W-1:0] param_frame_dur_i,
    input  logic   [  MS_W-1:0] param_size_ms_i,
    input  logic   [  MS_W-1:0] param_initial_ms_i,
    output logic                param_valid_o,
    output level_t              param_size_o,
    output level_t              param_target_size_o,
    output level_t              param_share_bits_o,
    // Fold of one frame
    input  logic                fold_start_i,
    input  logic                fold_init_i,
    input  logic                fold_corr_i,
    input  logic                fold_active_i,
    input  logic                fold_check_i,
    input  level_t              fold_level_i,
    input  level_t              fold_target_level_i,
    input  level_t              fold_charge_i,
    output logic                fold_valid_o,
    output level_t              fold_level_o,
    output level_t              fold_target_level_o,
    output logic                fold_overflow_o,
    output level_t              corr_level_o,
    output level_t              corr_target_level_o
);

  localparam int unsigned FOLD_STAGES = 4;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned SUM_W = LEVEL_W + 1;
  localparam int unsigned DIFF_W = LEVEL_W + 2;

  // ===========================================================================
  // Bit-serial products, multiplier bits from the top
  // ===========================================================================
  typedef enum logic [1:0] {
    P_IDLE,
    P_MUL,
    P_SCALE_A,
    P_SCALE_B
  } param_state_e;

  param_state_e                param_state_q;
  logic         [  STEP_W-1:0] step_q;
  logic         [  RATE_W-1:0] drain_rate_q;
  logic         [  RATE_W-1:0] target_rate_q;
  logic         [  RATE_W-1:0] share_rate_q;
  logic         [   DUR_W-1:0] dur_bits_q;
  logic         [   DUR_W-1:0] size_bits_q;
  logic         [   DUR_W-1:0] initial_bits_q;
  level_t                      drain_q;
  level_t                      target_drain_q;
  level_t                      share_q;
  level_t                      size_q;
  level_t                      target_size_q;
  level_t                      initial_q;
  level_t                      target_initial_q;
  level_t                      size_eighth_q;
  level_t                      target_size_eighth_q;
  level_t                      initial_eighth_q;
  level_t                      target_initial_eighth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_state_q <= P_IDLE;
      step_q        <= '0;
    end else begin
      unique case (param_state_q)
        P_IDLE: begin
          if (param_start_i) begin
            param_state_q <= P_MUL;
            step_q        <= '0;
          end
        end
        P_MUL: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(MUL_STEPS - 1)) begin
            param_state_q <= P_SCALE_A;
          end
        end
        P_SCALE_A: begin
          param_state_q <= P_SCALE_B;
        end
        default: begin
          param_state_q <= P_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_rate_q   <= '0;
      target_rate_q  <= '0;
      share_rate_q   <= '0;
      dur_bits_q     <= '0;
      size_bits_q    <= '0;
      initial_bits_q <= '0;
    end else if (param_start_i && (param_state_q == P_IDLE)) begin
      drain_rate_q   <= param_drain_rate_i;
      target_rate_q  <= param_target_rate_i;
      share_rate_q   <= param_share_rate_i;
      dur_bits_q     <= param_frame_dur_i;
      size_bits_q    <= DUR_W'(param_size_ms_i);
      initial_bits_q <= DUR_W'(param_initial_ms_i);
    end else if (param_state_q == P_MUL) begin
      dur_bits_q     <= dur_bits_q << 1;
      size_bits_q    <= size_bits_q << 1;
      initial_bits_q <= initial_bits_q << 1;
    end
  end

  // Sizes in ms x kbit/s become millibits by x 1000 = x 1024 - x 32 + x 8
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q          <= '0;
      target_drain_q   <= '0;
      share_q          <= '0;
      size_q           <= '0;
      target_size_q    <= '0;
      initial_q        <= '0;
      target_initial_q <= '0;
    end else begin
      unique case (param_state_q)
        P_IDLE: begin
          if (param_start_i) begin
            drain_q          <= '0;
            target_drain_q   <= '0;
            share_q          <= '0;
            size_q           <= '0;
            target_size_q    <= '0;
            initial_q        <= '0;
            target_initial_q <= '0;
          end
        end
        P_MUL: begin
          drain_q <= (drain_q << 1) + (dur_bits_q[DUR_W-1] ? LEVEL_W'(drain_rate_q) : '0);
          target_drain_q <= (target_drain_q << 1)
              + (dur_bits_q[DUR_W-1] ? LEVEL_W'(target_rate_q) : '0);
          share_q <= (share_q << 1) + (dur_bits_q[DUR_W-1] ? LEVEL_W'(share_rate_q) : '0);
          size_q <= (size_q << 1) + (size_bits_q[DUR_W-1] ? LEVEL_W'(drain_rate_q) : '0);
          target_size_q <= (target_size_q << 1)
              + (size_bits_q[DUR_W-1] ? LEVEL_W'(target_rate_q) : '0);
          initial_q <= (initial_q << 1) + (initial_bits_q[DUR_W-1] ? LEVEL_W'(drain_rate_q) : '0);
          target_initial_q <= (target_initial_q << 1)
              + (initial_bits_q[DUR_W-1] ? LEVEL_W'(target_rate_q) : '0);
        end
        P_SCALE_A: begin
          size_q           <= (size_q << 10) - (size_q << 5);
          target_size_q    <= (target_size_q << 10) - (target_size_q << 5);
          initial_q        <= (initial_q << 10) - (initial_q << 5);
          target_initial_q <= (target_initial_q << 10) - (target_initial_q << 5);
        end
        default: begin
          size_q           <= size_q + size_eighth_q;
          target_size_q    <= target_size_q + target_size_eighth_q;
          initial_q        <= initial_q + initial_eighth_q;
          target_initial_q <= target_initial_q + target_initial_eighth_q;
        end
      endcase
    end
  end

  // Raw products times 8, for the last scaling step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_eighth_q           <= '0;
      target_size_eighth_q    <= '0;
      initial_eighth_q        <= '0;
      target_initial_eighth_q <= '0;
    end else if (param_state_q == P_SCALE_A) begin
      size_eighth_q           <= size_q << 3;
      target_size_eighth_q    <= target_size_q << 3;
      initial_eighth_q        <= initial_q << 3;
      target_initial_eighth_q <= target_initial_q << 3;
    end
  end

  logic param_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_valid_q <= 1'b0;
    end else begin
      param_valid_q <= (param_state_q == P_SCALE_B);
    end
  end

  assign param_valid_o       = param_valid_q;
  assign param_size_o        = size_q;
  assign param_target_size_o = target_size_q;
  assign param_share_bits_o  = share_q;

  // ===========================================================================
  // Fold pipeline
  // ===========================================================================
  logic   [FOLD_STAGES-1:0]              fold_valid_q;
  logic                                  init_q;
  logic                                  active_q;
  logic                                  check_q;
  level_t                                keep_level_q;
  level_t                                keep_target_q;
  level_t                                charge_q;
  level_t                                charge_target_q;
  level_t                                clip_level_q;
  level_t                                clip_target_q;
  logic   [            SUM_W-1:0]        sum_level_q;
  logic   [            SUM_W-1:0]        sum_target_q;
  logic   [           DIFF_W-1:0]        diff_level_q;
  logic   [           DIFF_W-1:0]        diff_target_q;
  level_t                                new_level_q;
  level_t                                new_target_q;
  logic                                  overflow_q;
  level_t                                stage1_level;
  level_t                                stage1_target;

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

  // Stage 2: charge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_level_q  <= '0;
      sum_target_q <= '0;
    end else if (fold_valid_q[0]) begin
      sum_level_q  <= SUM_W'(clip_level_q) + SUM_W'(charge_q);
      sum_target_q <= SUM_W'(clip_target_q) + SUM_W'(charge_target_q);
    end
  end

  // Stage 3: drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_level_q  <= '0;
      diff_target_q <= '0;
    end else if (fold_valid_q[1]) begin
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
    end else if (fold_valid_q[2]) begin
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
