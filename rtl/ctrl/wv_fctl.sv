// =============================================================================
// wv_fctl.sv : frame sequencing, stop and status records
// =============================================================================

module wv_fctl
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
#(
    parameter bit TLAYER_EN = 1'b1,
    parameter bit ROI_EN    = 1'b1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Command queue and registers
    input  logic                                              cmdq_fctl_valid_i,
    output logic                                              fctl_cmdq_pop_o,
    input  logic                                              cmdq_fctl_word_valid_i,
    input  logic           [   DESC_PART_W-1:0]               cmdq_fctl_word_index_i,
    input  logic           [DESC_PART_BITS-1:0]               cmdq_fctl_word_i,
    input  logic                                              cmdq_fctl_word_last_i,
    input  wv_globals_t                                       reg_fctl_globals_i,
    input  logic                                              reg_fctl_abort_i,
    input  logic                                              reg_fctl_kf_req_i,
    input  logic                                              reg_fctl_err_clear_i,
    input  logic           [  STAT_LEVEL_W-1:0]               stat_fctl_level_i,
    output logic                                              fctl_stat_push_o,
    output wv_status_rec_t                                    fctl_stat_rec_o,
    output logic           [         IRQ_W-1:0]               fctl_reg_irq_set_o,
    output logic                                              fctl_reg_halted_o,
    output logic                                              fctl_reg_enc_busy_o,
    output logic                                              fctl_reg_wr_busy_o,
    output logic                                              fctl_reg_stopping_o,
    output logic                                              fctl_reg_kf_pending_o,
    // Encode phase
    output wv_frame_cfg_t                                     fctl_enc_cfg_o,
    output logic                                              fctl_rc_req_o,
    output wv_rc_cfg_t                                        fctl_rc_cfg_o,
    input  logic                                              rc_fctl_ack_i,
    input  logic           [      QINDEX_W-1:0]               rc_fctl_qindex_i,
    input  logic           [      SEGMENTS-1:0][QINDEX_W-1:0] rc_fctl_seg_qindex_i,
    input  logic           [    LF_LEVEL_W-1:0]               rc_fctl_lf_level_i,
    output logic                                              fctl_prob_setup_o,
    input  logic                                              prob_fctl_setup_done_i,
    output logic                                              fctl_pipe_start_o,
    output logic                                              fctl_me_pipe_start_o,
    output logic                                              fctl_me_en_o,
    input  logic                                              mem_fctl_done_i,
    input  logic                                              ie_fctl_done_i,
    input  logic                                              md_fctl_done_i,
    input  logic                                              lf_fctl_done_i,
    input  logic                                              tok_fctl_done_i,
    input  logic                                              me_fctl_done_i,
    input  logic                                              mem_fctl_enc_wr_idle_i,
    output logic                                              fctl_prob_end_o,
    input  logic                                              prob_fctl_end_done_i,
    // Write phase
    output wv_frame_cfg_t                                     fctl_wr_cfg_o,
    output logic                                              fctl_bsw_start_o,
    input  logic                                              bsw_fctl_done_i,
    input  logic           [              31:0]               bsw_fctl_bytes_i,
    input  logic                                              mem_fctl_wr_wr_idle_i,
    output wv_rc_cfg_t                                        fctl_rc_wr_cfg_o,
    output logic                                              fctl_rc_transfer_o,
    output logic                                              fctl_rc_bytes_valid_o,
    output logic           [              31:0]               fctl_rc_bytes_o,
    input  logic                                              rc_fctl_drop_valid_i,
    input  logic                                              rc_fctl_drop_i,
    output logic                                              fctl_rc_drop_o,
    output logic                                              fctl_rc_wr_discard_o,
    output logic                                              fctl_commit_o,
    output wv_frame_cfg_t                                     fctl_commit_cfg_o,
    output logic                                              fctl_discard_o,
    // Stop and errors
    output logic                                              fctl_stop_o,
    input  logic                                              mem_fctl_rd_err_i,
    input  logic                                              mem_fctl_wr_err_i,
    input  logic           [      AXI_ID_W-1:0]               mem_fctl_err_id_i,
    input  logic                                              tok_fctl_overflow_i,
    input  logic                                              bsw_fctl_overflow_i,
    input  logic                                              mem_fctl_idle_i
);

  // ===========================================================================
  // States
  // ===========================================================================
  typedef enum logic [3:0] {
    E_IDLE    = 4'd0,
    E_LOAD    = 4'd1,
    E_GEOM    = 4'd2,
    E_RESOLVE = 4'd3,
    E_RC      = 4'd4,
    E_SETUP   = 4'd5,
    E_PIPE    = 4'd6,
    E_END     = 4'd7,
    E_REFUSED = 4'd8,
    E_HOLD    = 4'd9
  } enc_state_e;

  typedef enum logic [2:0] {
    W_IDLE   = 3'd0,
    W_BSW    = 3'd1,
    W_BYTES  = 3'd2,
    W_RC     = 3'd3,
    W_COMMIT = 3'd4,
    W_HOLD   = 3'd5
  } wr_state_e;

  typedef enum logic [1:0] {
    S_RUN   = 2'd0,
    S_WAIT  = 2'd1,
    S_OLD   = 2'd2,
    S_YOUNG = 2'd3
  } stop_state_e;

  localparam int unsigned STAGES = 6;
  localparam int unsigned STOP_SETTLE = 4;
  localparam int unsigned SETTLE_W = 3;

  enc_state_e                       enc_state_q;
  wr_state_e                        wr_state_q;
  stop_state_e                      stop_state_q;

  // ===========================================================================
  // Frame slots
  // ===========================================================================
  wv_desc_t                         enc_desc_q;
  wv_globals_t                      enc_globals_q;
  wv_frame_geom_t                   enc_geom_q;
  wv_frame_res_t                    enc_res_q;
  wv_frame_quant_t                  enc_quant_q;
  logic                             enc_loading_q;
  logic                             enc_res_valid_q;
  logic                             enc_quant_valid_q;
  logic            [          31:0] enc_cycles_q;
  logic                             enc_fail_q;
  logic                             enc_inter;
  wv_outcome_e                      enc_fail_outcome_q;
  logic            [    STAGES-1:0] done_q;

  wv_desc_t                         wr_desc_q;
  wv_globals_t                      wr_globals_q;
  wv_frame_geom_t                   wr_geom_q;
  wv_frame_res_t                    wr_res_q;
  wv_frame_quant_t                  wr_quant_q;
  logic            [          31:0] wr_enc_cycles_q;
  logic            [          31:0] wr_cycles_q;
  logic            [          31:0] wr_bytes_q;

  // Stop bookkeeping
  logic                             stop_old_wr_q;
  wv_outcome_e                      stop_outcome_q;
  logic                             stop_young_q;
  logic                             stop_young_fail_q;
  wv_outcome_e                      stop_young_outcome_q;
  logic            [  SETTLE_W-1:0] settle_q;

  // Keyframe requests: not yet served, served by the encode frame, served by the write frame
  logic                             kf_pend_q;
  logic                             kf_enc_q;
  logic                             kf_wr_q;

  logic                             abort_pend_q;
  logic                             halted_q;

  // Registered pulses
  logic                             rc_req_q;
  logic                             prob_setup_q;
  logic                             pipe_start_q;
  logic                             me_start_q;
  logic                             me_en_q;
  logic                             prob_end_q;
  logic                             bsw_start_q;
  logic                             rc_bytes_valid_q;
  logic                             discard_q;
  logic                             stop_q;

  // ===========================================================================
  // Committed state and resolution
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wv_ref_state_t                    committed;
  /* verilator lint_on UNUSEDSIGNAL */
  wv_ref_state_t                    view;
  logic            [   PHASE_W-1:0] view_phase;
  logic                             wr_dropped;
  logic            [RECON_BUFS-1:0] recon_held;
  logic            [  MVF_BUFS-1:0] mvf_held;
  wv_frame_geom_t                   geom;
  wv_frame_res_t                    res;
  logic                             wr_busy;
  logic                             enc_busy;
  logic                             commit;

  assign enc_busy = (enc_state_q != E_IDLE);
  assign wr_busy  = (wr_state_q != W_IDLE);
  assign commit   = (wr_state_q == W_COMMIT);

  wv_fctl_state #(
      .TLAYER_EN(TLAYER_EN)
  ) u_state (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .commit_i    (commit),
      .drop_i      (wr_dropped),
      .wr_busy_i   (wr_busy),
      .wr_res_i    (wr_res_q),
      .wr_geom_i   (wr_geom_q),
      .committed_o (committed),
      .view_o      (view),
      .view_phase_o(view_phase),
      .recon_held_o(recon_held),
      .mvf_held_o  (mvf_held)
  );

  wv_fctl_geom #(
      .TLAYER_EN(TLAYER_EN)
  ) u_geom (
      .desc_i   (enc_desc_q),
      .globals_i(enc_globals_q),
      .geom_o   (geom)
  );

  wv_fctl_resolve #(
      .TLAYER_EN(TLAYER_EN),
      .ROI_EN   (ROI_EN)
  ) u_resolve (
      .desc_i      (enc_desc_q),
      .globals_i   (enc_globals_q),
      .geom_i      (enc_geom_q),
      .view_i      (view),
      .view_phase_i(view_phase),
      .kf_pending_i(kf_pend_q),
      .recon_held_i(recon_held),
      .mvf_held_i  (mvf_held),
      .res_o       (res)
  );

  // ===========================================================================
  // Events
  // ===========================================================================
  logic              stopping;
  logic              in_flight;
  logic        [1:0] flight_count;
  logic              retire_refused;
  logic              retire_now;
  logic              err_valid;
  logic              err_enc;
  logic              enc_err_now;
  wv_outcome_e       enc_err_outcome;
  logic              wr_err_now;
  wv_outcome_e       wr_err_outcome;
  logic              drop_go;
  logic              enc_oldest_fail;
  logic              abort_go;
  logic              stop_go;
  wv_outcome_e       stop_outcome;
  logic              start;
  logic              restart;
  logic              resolve;
  logic              transfer;
  logic              stages_done;

  assign stopping = (stop_state_q != S_RUN);
  assign in_flight = enc_busy || wr_busy;
  assign flight_count = 2'(enc_busy) + 2'(wr_busy);
  assign retire_refused = (enc_state_q == E_REFUSED) && !wr_busy;
  assign retire_now = commit || retire_refused;

  // Error attribution by AXI ID
  assign err_valid = mem_fctl_rd_err_i || mem_fctl_wr_err_i;
  assign err_enc = mem_fctl_rd_err_i ? (mem_fctl_err_id_i <= AXI_ID_W'(RID_MVF))
                                     : (mem_fctl_err_id_i <= AXI_ID_W'(WID_SYM));
  assign enc_err_now = !stopping && enc_busy && ((err_valid && err_enc) || tok_fctl_overflow_i);
  assign enc_err_outcome = (err_valid && err_enc) ? OUTCOME_BUS_ERROR : OUTCOME_OVERFLOW;
  assign wr_err_now = !stopping && wr_busy && ((err_valid && !err_enc) || bsw_fctl_overflow_i);
  assign wr_err_outcome = (err_valid && !err_enc) ? OUTCOME_BUS_ERROR : OUTCOME_OVERFLOW;

  // Stop causes, oldest frame first
  assign drop_go = (wr_state_q == W_RC) && rc_fctl_drop_valid_i && rc_fctl_drop_i;
  assign enc_oldest_fail = !wr_busy && enc_busy && (enc_fail_q || enc_err_now);
  assign abort_go = abort_pend_q && in_flight;
  assign stop_go = !stopping && !retire_now
      && (wr_err_now || drop_go || enc_oldest_fail || abort_go);

  always_comb begin
    if (wr_busy) begin
      if (wr_err_now) begin
        stop_outcome = wr_err_outcome;
      end else if (drop_go) begin
        stop_outcome = OUTCOME_DROPPED;
      end else begin
        stop_outcome = OUTCOME_ABORTED;
      end
    end else if (enc_fail_q) begin
      stop_outcome = enc_fail_outcome_q;
    end else if (enc_err_now) begin
      stop_outcome = enc_err_outcome;
    end else begin
      stop_outcome = OUTCOME_ABORTED;
    end
  end

  // Sequencing
  assign start = (enc_state_q == E_IDLE) && cmdq_fctl_valid_i && !halted_q && !stopping
      && !stop_go && ((32'(stat_fctl_level_i) + 32'(flight_count)) < STAT_DEPTH);
  assign restart = (enc_state_q == E_HOLD) && !stopping && !stop_go && !halted_q && !enc_loading_q;
  assign resolve = (enc_state_q == E_RESOLVE) && !stop_go;
  assign stages_done = (done_q == '1) && mem_fctl_enc_wr_idle_i && !wr_busy && !enc_fail_q;
  assign transfer = (enc_state_q == E_END) && prob_fctl_end_done_i && !stop_go;

  // ===========================================================================
  // Encode phase
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_state_q <= E_IDLE;
    end else if (stop_go) begin
      enc_state_q <= enc_busy ? E_HOLD : E_IDLE;
    end else begin
      unique case (enc_state_q)
        E_IDLE: begin
          if (start) begin
            enc_state_q <= E_LOAD;
          end
        end
        E_LOAD: begin
          if (cmdq_fctl_word_last_i) begin
            enc_state_q <= E_GEOM;
          end
        end
        E_GEOM: begin
          enc_state_q <= E_RESOLVE;
        end
        E_RESOLVE: begin
          enc_state_q <= res.cfg_error ? E_REFUSED : E_RC;
        end
        E_RC: begin
          if (rc_fctl_ack_i) begin
            enc_state_q <= E_SETUP;
          end
        end
        E_SETUP: begin
          if (prob_fctl_setup_done_i) begin
            enc_state_q <= E_PIPE;
          end
        end
        E_PIPE: begin
          if (stages_done) begin
            enc_state_q <= E_END;
          end
        end
        E_END: begin
          if (prob_fctl_end_done_i) begin
            enc_state_q <= E_IDLE;
          end
        end
        E_REFUSED: begin
          if (!wr_busy) begin
            enc_state_q <= E_IDLE;
          end
        end
        E_HOLD: begin
          if (stop_state_q == S_OLD && !stop_old_wr_q) begin
            enc_state_q <= E_IDLE;
          end else if (stop_state_q == S_YOUNG) begin
            enc_state_q <= E_IDLE;
          end else if (restart) begin
            enc_state_q <= E_GEOM;
          end
        end
        default: begin
          enc_state_q <= E_IDLE;
        end
      endcase
    end
  end

  // Shadow: globals at the pop, descriptor parts as they arrive. A part that
  // arrives after a stop is still taken, so a restart finds the whole shadow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_globals_q <= '0;
    end else if (start) begin
      enc_globals_q <= reg_fctl_globals_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_desc_q <= '0;
    end else if (cmdq_fctl_word_valid_i) begin
      enc_desc_q[cmdq_fctl_word_index_i*DESC_PART_WORDS+:DESC_PART_WORDS] <= cmdq_fctl_word_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_loading_q <= 1'b0;
    end else if (start) begin
      enc_loading_q <= 1'b1;
    end else if (cmdq_fctl_word_last_i) begin
      enc_loading_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_geom_q <= '0;
    end else if (enc_state_q == E_GEOM) begin
      enc_geom_q <= geom;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_res_q       <= '0;
      enc_res_valid_q <= 1'b0;
    end else if (start) begin
      enc_res_valid_q <= 1'b0;
    end else if (resolve) begin
      enc_res_q       <= res;
      enc_res_valid_q <= !res.cfg_error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_quant_q       <= '0;
      enc_quant_valid_q <= 1'b0;
    end else if (start) begin
      enc_quant_valid_q <= 1'b0;
    end else if ((enc_state_q == E_RC) && rc_fctl_ack_i && !stop_go) begin
      enc_quant_q.base_qindex <= rc_fctl_qindex_i;
      enc_quant_q.seg_qindex  <= rc_fctl_seg_qindex_i;
      enc_quant_q.lf_level    <= rc_fctl_lf_level_i;
      enc_quant_valid_q <= 1'b1;
    end
  end

  // Stage done flags
  assign enc_inter = (enc_res_q.frame_type == FRAME_INTER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (stop_go) begin
      done_q <= '0;
    end else if ((enc_state_q == E_SETUP) && prob_fctl_setup_done_i) begin
      // Motion estimation takes no part in keyframes and intra-only frames
      done_q <= {!enc_inter, (STAGES - 1)'(0)};
    end else if (enc_state_q == E_PIPE) begin
      done_q <= done_q | {me_fctl_done_i, tok_fctl_done_i, lf_fctl_done_i, md_fctl_done_i,
                          ie_fctl_done_i, mem_fctl_done_i};
    end
  end

  // Failure of the younger frame, held until it is the oldest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_fail_q         <= 1'b0;
      enc_fail_outcome_q <= OUTCOME_DONE;
    end else if (start || (enc_state_q == E_IDLE)) begin
      enc_fail_q <= 1'b0;
    end else if (enc_err_now && !enc_fail_q) begin
      enc_fail_q         <= 1'b1;
      enc_fail_outcome_q <= enc_err_outcome;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_cycles_q <= '0;
    end else if (start || restart) begin
      enc_cycles_q <= '0;
    end else if (enc_busy) begin
      enc_cycles_q <= enc_cycles_q + 32'd1;
    end
  end

  // ===========================================================================
  // Write phase
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= W_IDLE;
    end else if (stop_go) begin
      wr_state_q <= wr_busy ? W_HOLD : W_IDLE;
    end else begin
      unique case (wr_state_q)
        W_IDLE: begin
          if (transfer) begin
            wr_state_q <= W_BSW;
          end
        end
        W_BSW: begin
          if (bsw_fctl_done_i) begin
            wr_state_q <= W_BYTES;
          end
        end
        W_BYTES: begin
          if (mem_fctl_wr_wr_idle_i) begin
            wr_state_q <= W_RC;
          end
        end
        W_RC: begin
          if (rc_fctl_drop_valid_i) begin
            wr_state_q <= W_COMMIT;
          end
        end
        W_COMMIT: begin
          wr_state_q <= W_IDLE;
        end
        W_HOLD: begin
          if (stop_state_q == S_OLD) begin
            wr_state_q <= W_IDLE;
          end
        end
        default: begin
          wr_state_q <= W_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_desc_q       <= '0;
      wr_globals_q    <= '0;
      wr_geom_q       <= '0;
      wr_res_q        <= '0;
      wr_quant_q      <= '0;
      wr_enc_cycles_q <= '0;
    end else if (transfer) begin
      wr_desc_q       <= enc_desc_q;
      wr_globals_q    <= enc_globals_q;
      wr_geom_q       <= enc_geom_q;
      wr_res_q        <= enc_res_q;
      wr_quant_q      <= enc_quant_q;
      wr_enc_cycles_q <= enc_cycles_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bytes_q <= '0;
    end else if (transfer) begin
      wr_bytes_q <= '0;
    end else if ((wr_state_q == W_BSW) && bsw_fctl_done_i) begin
      wr_bytes_q <= bsw_fctl_bytes_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_cycles_q <= '0;
    end else if (transfer) begin
      wr_cycles_q <= '0;
    end else if (wr_busy) begin
      wr_cycles_q <= wr_cycles_q + 32'd1;
    end
  end

  // ===========================================================================
  // Stop
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_state_q <= S_RUN;
    end else begin
      unique case (stop_state_q)
        S_RUN: begin
          if (stop_go) begin
            stop_state_q <= S_WAIT;
          end
        end
        S_WAIT: begin
          if ((settle_q == SETTLE_W'(STOP_SETTLE)) && mem_fctl_idle_i) begin
            stop_state_q <= S_OLD;
          end
        end
        S_OLD: begin
          stop_state_q <= (stop_young_q && stop_young_fail_q) ? S_YOUNG : S_RUN;
        end
        S_YOUNG: begin
          stop_state_q <= S_RUN;
        end
        default: begin
          stop_state_q <= S_RUN;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (stop_go) begin
      settle_q <= '0;
    end else if ((stop_state_q == S_WAIT) && (settle_q != SETTLE_W'(STOP_SETTLE))) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_old_wr_q        <= 1'b0;
      stop_outcome_q       <= OUTCOME_DONE;
      stop_young_q         <= 1'b0;
      stop_young_fail_q    <= 1'b0;
      stop_young_outcome_q <= OUTCOME_DONE;
    end else if (stop_go) begin
      stop_old_wr_q        <= wr_busy;
      stop_outcome_q       <= stop_outcome;
      stop_young_q         <= wr_busy && enc_busy;
      stop_young_fail_q    <= enc_fail_q || enc_err_now;
      stop_young_outcome_q <= enc_fail_q ? enc_fail_outcome_q : enc_err_outcome;
    end
  end

  // ===========================================================================
  // Requests, halt and keyframe flags
  // ===========================================================================
  logic abort_taken;

  assign abort_taken = stop_go && !wr_err_now && !drop_go && !enc_oldest_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pend_q <= 1'b0;
    end else if (reg_fctl_abort_i) begin
      abort_pend_q <= 1'b1;
    end else if (abort_taken || (!stopping && !in_flight)) begin
      abort_pend_q <= 1'b0;
    end
  end

  logic halt_set;
  logic rec_push;
  wv_status_rec_t rec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (halt_set) begin
      halted_q <= 1'b1;
    end else if (reg_fctl_err_clear_i) begin
      halted_q <= 1'b0;
    end
  end

  // A request written in the cycle a keyframe is resolved is not served by it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kf_pend_q <= 1'b0;
      kf_enc_q  <= 1'b0;
      kf_wr_q   <= 1'b0;
    end else if (stop_go) begin
      kf_pend_q <= kf_pend_q || kf_enc_q || kf_wr_q || reg_fctl_kf_req_i;
      kf_enc_q  <= 1'b0;
      kf_wr_q   <= 1'b0;
    end else begin
      if (resolve && res.kf_served) begin
        kf_pend_q <= reg_fctl_kf_req_i;
        kf_enc_q  <= 1'b1;
      end else if (retire_refused) begin
        kf_pend_q <= kf_pend_q || kf_enc_q || reg_fctl_kf_req_i;
        kf_enc_q  <= 1'b0;
      end else begin
        kf_pend_q <= kf_pend_q || reg_fctl_kf_req_i;
        if (transfer) begin
          kf_enc_q <= 1'b0;
        end
      end
      if (transfer) begin
        kf_wr_q <= kf_enc_q;
      end else if (commit) begin
        kf_wr_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Status records
  // ===========================================================================
  logic        rec_from_wr;
  wv_outcome_e rec_outcome;

  assign rec_push = commit || retire_refused || (stop_state_q == S_OLD)
      || (stop_state_q == S_YOUNG);
  assign rec_from_wr = commit || ((stop_state_q == S_OLD) && stop_old_wr_q);

  always_comb begin
    if (commit) begin
      rec_outcome = OUTCOME_DONE;
    end else if (retire_refused) begin
      rec_outcome = OUTCOME_CONFIG_ERROR;
    end else if (stop_state_q == S_OLD) begin
      rec_outcome = stop_outcome_q;
    end else begin
      rec_outcome = stop_young_outcome_q;
    end
  end

  wv_fctl_rec u_rec (
      .from_wr_i        (rec_from_wr),
      .outcome_i        (rec_outcome),
      .enc_tag_i        (enc_desc_q[DW_FRAME_CTRL][TAG_W-1:0]),
      .enc_res_i        (enc_res_q),
      .enc_res_valid_i  (enc_res_valid_q),
      .enc_quant_i      (enc_quant_q),
      .enc_quant_valid_i(enc_quant_valid_q),
      .enc_cycles_i     (enc_cycles_q),
      .wr_tag_i         (wr_desc_q[DW_FRAME_CTRL][TAG_W-1:0]),
      .wr_res_i         (wr_res_q),
      .wr_quant_i       (wr_quant_q),
      .wr_enc_cycles_i  (wr_enc_cycles_q),
      .wr_cycles_i      (wr_cycles_q),
      .wr_bytes_i       (wr_bytes_q),
      .rec_o            (rec)
  );

  assign halt_set = rec_push && (rec.outcome == OUTCOME_BUS_ERROR);

  // Outcome of the write-phase frame for rate control
  assign wr_dropped = (stop_state_q == S_OLD) && stop_old_wr_q && (stop_outcome_q == OUTCOME_DROPPED);
  assign fctl_rc_drop_o = wr_dropped;
  assign fctl_rc_wr_discard_o = (stop_state_q == S_OLD) && stop_old_wr_q
      && (stop_outcome_q != OUTCOME_DROPPED);

  assign fctl_stat_push_o = rec_push;
  assign fctl_stat_rec_o = rec;
  assign fctl_reg_irq_set_o[IRQ_FRAME_DONE] = rec_push;
  assign fctl_reg_irq_set_o[IRQ_FRAME_ERR] = rec_push && ((rec.outcome == OUTCOME_CONFIG_ERROR)
      || (rec.outcome == OUTCOME_BUS_ERROR) || (rec.outcome == OUTCOME_OVERFLOW));
  assign fctl_reg_irq_set_o[IRQ_QUEUE_OVF] = 1'b0;
  assign fctl_reg_irq_set_o[IRQ_HALTED] = halt_set;

  // Rate-control view of each slot, registered at the resolve cycle and moved
  // with the frame, so the pattern counts are off the request path
  wv_rc_cfg_t                               enc_rc_cfg_q;
  wv_rc_cfg_t                               wr_rc_cfg_q;
  logic       [LAYER_MAX-1:0][PHASES_W-1:0] enc_phases_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_phases_q <= '0;
    end else if (enc_state_q == E_GEOM) begin
      enc_phases_q <= layer_phases(enc_desc_q, TLAYER_EN);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_rc_cfg_q <= '0;
    end else if (resolve) begin
      enc_rc_cfg_q <= rc_cfg(enc_desc_q, res, enc_geom_q, enc_phases_q, TLAYER_EN);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rc_cfg_q <= '0;
    end else if (transfer) begin
      wr_rc_cfg_q <= enc_rc_cfg_q;
    end
  end

  // ===========================================================================
  // Pulses to the units
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_req_q         <= 1'b0;
      prob_setup_q     <= 1'b0;
      pipe_start_q     <= 1'b0;
      me_start_q       <= 1'b0;
      me_en_q          <= 1'b0;
      prob_end_q       <= 1'b0;
      bsw_start_q      <= 1'b0;
      rc_bytes_valid_q <= 1'b0;
      discard_q        <= 1'b0;
      stop_q           <= 1'b0;
    end else begin
      rc_req_q <= resolve && !res.cfg_error;
      prob_setup_q <= (enc_state_q == E_RC) && rc_fctl_ack_i && !stop_go;
      pipe_start_q <= (enc_state_q == E_SETUP) && prob_fctl_setup_done_i && !stop_go;
      me_start_q <= (enc_state_q == E_SETUP) && prob_fctl_setup_done_i && !stop_go && enc_inter;
      if ((enc_state_q == E_SETUP) && prob_fctl_setup_done_i && !stop_go) begin
        me_en_q <= enc_inter;
      end
      prob_end_q <= (enc_state_q == E_PIPE) && stages_done && !stop_go;
      bsw_start_q <= transfer;
      rc_bytes_valid_q <= (wr_state_q == W_BYTES) && mem_fctl_wr_wr_idle_i && !stop_go;
      discard_q        <= rec_push && (rec.outcome != OUTCOME_DONE)
          && (rec.outcome != OUTCOME_CONFIG_ERROR);
      stop_q <= stop_go;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign fctl_cmdq_pop_o = start;
  assign fctl_enc_cfg_o = frame_cfg(enc_desc_q, enc_globals_q, enc_geom_q, enc_res_q, enc_quant_q);
  assign fctl_wr_cfg_o = frame_cfg(wr_desc_q, wr_globals_q, wr_geom_q, wr_res_q, wr_quant_q);
  assign fctl_commit_cfg_o = fctl_wr_cfg_o;
  assign fctl_rc_cfg_o = enc_rc_cfg_q;
  assign fctl_rc_wr_cfg_o = wr_rc_cfg_q;
  assign fctl_rc_transfer_o = bsw_start_q;
  assign fctl_rc_req_o = rc_req_q;
  assign fctl_prob_setup_o = prob_setup_q;
  assign fctl_pipe_start_o = pipe_start_q;
  assign fctl_me_pipe_start_o = me_start_q;
  assign fctl_me_en_o = me_en_q;
  assign fctl_prob_end_o = prob_end_q;
  assign fctl_bsw_start_o = bsw_start_q;
  assign fctl_rc_bytes_valid_o = rc_bytes_valid_q;
  assign fctl_rc_bytes_o = wr_bytes_q;
  assign fctl_commit_o = commit;
  assign fctl_discard_o = discard_q;
  assign fctl_stop_o = stop_q;
  assign fctl_reg_halted_o = halted_q;
  assign fctl_reg_enc_busy_o = enc_busy;
  assign fctl_reg_wr_busy_o = wr_busy;
  assign fctl_reg_stopping_o = stopping;
  assign fctl_reg_kf_pending_o = kf_pend_q || kf_enc_q || kf_wr_q;

endmodule : wv_fctl
