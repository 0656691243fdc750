// =============================================================================
// wv_fctl_formal.sv : proof harness for the frame shadows
// =============================================================================

module wv_fctl_formal
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           cmdq_valid_i,
    input logic        [DESC_PART_BITS-1:0]               cmdq_word_i,
    input wv_globals_t                                    globals_i,
    input logic                                           abort_i,
    input logic                                           kf_req_i,
    input logic                                           err_clear_i,
    input logic        [  STAT_LEVEL_W-1:0]               stat_level_i,
    input logic                                           rc_ack_i,
    input logic        [      QINDEX_W-1:0]               rc_qindex_i,
    input logic        [      SEGMENTS-1:0][QINDEX_W-1:0] rc_seg_qindex_i,
    input logic        [    LF_LEVEL_W-1:0]               rc_lf_level_i,
    input logic                                           prob_setup_done_i,
    input logic        [               4:0]               stage_done_i,
    input logic                                           enc_wr_idle_i,
    input logic                                           prob_end_done_i,
    input logic                                           bsw_done_i,
    input logic        [              31:0]               bsw_bytes_i,
    input logic                                           wr_wr_idle_i,
    input logic                                           rc_drop_valid_i,
    input logic                                           rc_drop_i,
    input logic                                           rd_err_i,
    input logic                                           wr_err_i,
    input logic        [      AXI_ID_W-1:0]               err_id_i,
    input logic                                           tok_overflow_i,
    input logic                                           bsw_overflow_i,
    input logic                                           mem_idle_i
);

  localparam logic [DESC_PART_W-1:0] PART_LAST = DESC_PART_W'(DESC_PARTS - 1);

  logic                   rst_n_q;
  logic                   pop;
  logic                   drain_q;
  logic [DESC_PART_W-1:0] drain_part_q;
  logic                   word_valid_q;
  logic [DESC_PART_W-1:0] word_index_q;
  logic                   queue_valid;

  // Reset in the first cycle only
  initial rst_n_q = 1'b0;
  always_ff @(posedge clk_i) begin
    rst_n_q <= 1'b1;
  end

  // ===========================================================================
  // Queue read-out
  // ===========================================================================
  // The queue streams twelve parts of a popped entry on the cycles after the
  // pop and offers no entry meanwhile, as wv_cmdq does. The words themselves
  // are free.
  assign queue_valid = cmdq_valid_i && !drain_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      drain_q      <= 1'b0;
      drain_part_q <= '0;
      word_valid_q <= 1'b0;
      word_index_q <= '0;
    end else begin
      if (pop) begin
        drain_q      <= 1'b1;
        drain_part_q <= '0;
      end else if (drain_q) begin
        drain_q      <= (drain_part_q != PART_LAST);
        drain_part_q <= drain_part_q + 1'b1;
      end
      word_valid_q <= drain_q;
      word_index_q <= drain_part_q;
    end
  end

  // The status FIFO holds at most its depth, and the memory engine raises
  // one error a cycle.
  always_comb begin
    if (rst_n_q) begin
      assume (stat_level_i <= STAT_LEVEL_W'(STAT_DEPTH));
      assume (!(rd_err_i && wr_err_i));
    end
  end

`ifdef SHADOW_REACH
  // Depth check for the ports run: the first frame's setup pulse, write-phase
  // start and commit all fall inside its depth.
  always_comb begin
    if (rst_n_q) begin
      cover (u_dut.fctl_prob_setup_o);
      cover (u_dut.fctl_bsw_start_o);
      cover (u_dut.fctl_commit_o);
    end
  end
`endif

  wv_fctl u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n_q),
      .cmdq_fctl_valid_i     (queue_valid),
      .fctl_cmdq_pop_o       (pop),
      .cmdq_fctl_word_valid_i(word_valid_q),
      .cmdq_fctl_word_index_i(word_index_q),
      .cmdq_fctl_word_i      (cmdq_word_i),
      .cmdq_fctl_word_last_i (word_valid_q && (word_index_q == PART_LAST)),
      .reg_fctl_globals_i    (globals_i),
      .reg_fctl_abort_i      (abort_i),
      .reg_fctl_kf_req_i     (kf_req_i),
      .reg_fctl_err_clear_i  (err_clear_i),
      .stat_fctl_level_i     (stat_level_i),
      .fctl_stat_push_o      (),
      .fctl_stat_rec_o       (),
      .fctl_reg_irq_set_o    (),
      .fctl_reg_halted_o     (),
      .fctl_reg_enc_busy_o   (),
      .fctl_reg_wr_busy_o    (),
      .fctl_reg_stopping_o   (),
      .fctl_reg_kf_pending_o (),
      .fctl_enc_cfg_o        (),
      .fctl_rc_req_o         (),
      .fctl_rc_cfg_o         (),
      .rc_fctl_ack_i         (rc_ack_i),
      .rc_fctl_qindex_i      (rc_qindex_i),
      .rc_fctl_seg_qindex_i  (rc_seg_qindex_i),
      .rc_fctl_lf_level_i    (rc_lf_level_i),
      .fctl_prob_setup_o     (),
      .prob_fctl_setup_done_i(prob_setup_done_i),
      .fctl_pipe_start_o     (),
      .mem_fctl_done_i       (stage_done_i[0]),
      .ie_fctl_done_i        (stage_done_i[1]),
      .md_fctl_done_i        (stage_done_i[2]),
      .lf_fctl_done_i        (stage_done_i[3]),
      .tok_fctl_done_i       (stage_done_i[4]),
      .mem_fctl_enc_wr_idle_i(enc_wr_idle_i),
      .fctl_prob_end_o       (),
      .prob_fctl_end_done_i  (prob_end_done_i),
      .fctl_wr_cfg_o         (),
      .fctl_bsw_start_o      (),
      .bsw_fctl_done_i       (bsw_done_i),
      .bsw_fctl_bytes_i      (bsw_bytes_i),
      .mem_fctl_wr_wr_idle_i (wr_wr_idle_i),
      .fctl_rc_bytes_valid_o (),
      .fctl_rc_wr_cfg_o      (),
      .fctl_rc_transfer_o    (),
      .fctl_rc_bytes_o       (),
      .fctl_rc_drop_o        (),
      .fctl_rc_wr_discard_o  (),
      .rc_fctl_drop_valid_i  (rc_drop_valid_i),
      .rc_fctl_drop_i        (rc_drop_i),
      .fctl_commit_o         (),
      .fctl_commit_cfg_o     (),
      .fctl_discard_o        (),
      .fctl_stop_o           (),
      .mem_fctl_rd_err_i     (rd_err_i),
      .mem_fctl_wr_err_i     (wr_err_i),
      .mem_fctl_err_id_i     (err_id_i),
      .tok_fctl_overflow_i   (tok_overflow_i),
      .bsw_fctl_overflow_i   (bsw_overflow_i),
      .mem_fctl_idle_i       (mem_idle_i)
  );

endmodule : wv_fctl_formal

`ifdef SHADOW_LOADS
bind wv_fctl wv_fctl_formal_chk #(
    .PORT_CHECKS(1'b0)
) u_wv_fctl_formal_chk (
    .enc_state_q(4'(enc_state_q)),
    .*
);
`else
bind wv_fctl wv_fctl_formal_chk u_wv_fctl_formal_chk (
    .enc_state_q(4'(enc_state_q)),
    .*
);
`endif
