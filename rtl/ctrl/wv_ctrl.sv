// =============================================================================
// wv_ctrl.sv : registers, command queue and frame control
// =============================================================================

module wv_ctrl
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
#(
    parameter bit TLAYER_EN = 1'b1,
    parameter bit ROI_EN    = 1'b1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // AXI4-Lite slave
    input  logic          [LITE_ADDR_W-1:0]               s_axil_awaddr,
    input  logic          [            2:0]               s_axil_awprot,
    input  logic                                          s_axil_awvalid,
    output logic                                          s_axil_awready,
    input  logic          [LITE_DATA_W-1:0]               s_axil_wdata,
    input  logic          [            3:0]               s_axil_wstrb,
    input  logic                                          s_axil_wvalid,
    output logic                                          s_axil_wready,
    output logic          [            1:0]               s_axil_bresp,
    output logic                                          s_axil_bvalid,
    input  logic                                          s_axil_bready,
    input  logic          [LITE_ADDR_W-1:0]               s_axil_araddr,
    input  logic          [            2:0]               s_axil_arprot,
    input  logic                                          s_axil_arvalid,
    output logic                                          s_axil_arready,
    output logic          [LITE_DATA_W-1:0]               s_axil_rdata,
    output logic          [            1:0]               s_axil_rresp,
    output logic                                          s_axil_rvalid,
    input  logic                                          s_axil_rready,
    output logic                                          irq_o,
    // Encode phase
    output wv_frame_cfg_t                                 fctl_enc_cfg_o,
    output logic                                          fctl_rc_req_o,
    output wv_rc_cfg_t                                    fctl_rc_cfg_o,
    input  logic                                          rc_fctl_ack_i,
    input  logic          [   QINDEX_W-1:0]               rc_fctl_qindex_i,
    input  logic          [   SEGMENTS-1:0][QINDEX_W-1:0] rc_fctl_seg_qindex_i,
    input  logic          [ LF_LEVEL_W-1:0]               rc_fctl_lf_level_i,
    output logic                                          fctl_prob_setup_o,
    input  logic                                          prob_fctl_setup_done_i,
    output logic                                          fctl_pipe_start_o,
    output logic                                          fctl_me_pipe_start_o,
    output logic                                          fctl_me_en_o,
    input  logic                                          mem_fctl_done_i,
    input  logic                                          ie_fctl_done_i,
    input  logic                                          md_fctl_done_i,
    input  logic                                          lf_fctl_done_i,
    input  logic                                          tok_fctl_done_i,
    input  logic                                          me_fctl_done_i,
    input  logic                                          mem_fctl_enc_wr_idle_i,
    output logic                                          fctl_prob_end_o,
    input  logic                                          prob_fctl_end_done_i,
    // Write phase
    output wv_frame_cfg_t                                 fctl_wr_cfg_o,
    output logic                                          fctl_bsw_start_o,
    input  logic                                          bsw_fctl_done_i,
    input  logic          [           31:0]               bsw_fctl_bytes_i,
    input  logic                                          mem_fctl_wr_wr_idle_i,
    output logic                                          fctl_rc_bytes_valid_o,
    output wv_rc_cfg_t                                    fctl_rc_wr_cfg_o,
    output logic                                          fctl_rc_transfer_o,
    output logic          [           31:0]               fctl_rc_bytes_o,
    input  logic                                          rc_fctl_drop_valid_i,
    input  logic                                          rc_fctl_drop_i,
    output logic                                          fctl_rc_drop_o,
    output logic                                          fctl_rc_wr_discard_o,
    output logic                                          fctl_commit_o,
    output wv_frame_cfg_t                                 fctl_commit_cfg_o,
    output logic                                          fctl_discard_o,
    // Stop and errors
    output logic                                          fctl_stop_o,
    input  logic                                          mem_fctl_rd_err_i,
    input  logic                                          mem_fctl_wr_err_i,
    input  logic          [   AXI_ID_W-1:0]               mem_fctl_err_id_i,
    input  logic                                          tok_fctl_overflow_i,
    input  logic                                          bsw_fctl_overflow_i,
    input  logic                                          mem_fctl_idle_i
);

  // ===========================================================================
  // Internal nets
  // ===========================================================================
  wv_desc_t                            reg_cmdq_desc;
  wv_globals_t                         reg_fctl_globals;
  logic                                reg_cmdq_push;
  logic                                reg_cmdq_flush;
  logic                                reg_fctl_abort;
  logic                                reg_fctl_kf_req;
  logic                                reg_fctl_err_clear;
  logic                                reg_stat_pop;
  logic                                cmdq_fctl_valid;
  logic                                fctl_cmdq_pop;
  logic                                cmdq_reg_busy;
  logic                                cmdq_fctl_word_valid;
  logic           [   DESC_PART_W-1:0] cmdq_fctl_word_index;
  logic           [DESC_PART_BITS-1:0] cmdq_fctl_word;
  logic                                cmdq_fctl_word_last;
  logic           [  CMDQ_LEVEL_W-1:0] cmdq_reg_level;
  logic                                cmdq_reg_full;
  logic                                cmdq_reg_ovf;
  logic                                fctl_stat_push;
  wv_status_rec_t                      fctl_stat_rec;
  logic                                stat_reg_valid;
  wv_status_rec_t                      stat_reg_rec;
  logic           [  STAT_LEVEL_W-1:0] stat_level;
  logic           [         IRQ_W-1:0] fctl_reg_irq_set;
  logic           [         IRQ_W-1:0] irq_set;
  logic                                fctl_reg_halted;
  logic                                fctl_reg_enc_busy;
  logic                                fctl_reg_wr_busy;
  logic                                fctl_reg_stopping;
  logic                                fctl_reg_kf_pending;
  // The start rule keeps room for every record, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                stat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wv_status_t                          status;

  // ===========================================================================
  // Register file
  // ===========================================================================
  wv_reg #(
      .TLAYER_EN(TLAYER_EN),
      .ROI_EN   (ROI_EN)
  ) u_reg (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .reg_cmdq_desc_o     (reg_cmdq_desc),
      .reg_fctl_globals_o  (reg_fctl_globals),
      .reg_cmdq_push_o     (reg_cmdq_push),
      .reg_cmdq_flush_o    (reg_cmdq_flush),
      .reg_fctl_abort_o    (reg_fctl_abort),
      .reg_fctl_kf_req_o   (reg_fctl_kf_req),
      .reg_fctl_err_clear_o(reg_fctl_err_clear),
      .reg_stat_pop_o      (reg_stat_pop),
      .cmdq_reg_busy_i     (cmdq_reg_busy),
      .status_i            (status),
      .stat_reg_valid_i    (stat_reg_valid),
      .stat_reg_rec_i      (stat_reg_rec),
      .irq_set_i           (irq_set),
      .irq_o               (irq_o)
  );

  assign status.kf_pending  = fctl_reg_kf_pending;
  assign status.stopping    = fctl_reg_stopping;
  assign status.stat_level  = stat_level;
  assign status.wr_busy     = fctl_reg_wr_busy;
  assign status.enc_busy    = fctl_reg_enc_busy;
  assign status.halted      = fctl_reg_halted;
  assign status.queue_full  = cmdq_reg_full;
  assign status.queue_level = cmdq_reg_level;

  assign irq_set            = fctl_reg_irq_set | (IRQ_W'(cmdq_reg_ovf) << IRQ_QUEUE_OVF);

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================
  wv_cmdq u_cmdq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .reg_cmdq_push_i       (reg_cmdq_push),
      .reg_cmdq_desc_i       (reg_cmdq_desc),
      .reg_cmdq_flush_i      (reg_cmdq_flush),
      .fctl_cmdq_pop_i       (fctl_cmdq_pop),
      .cmdq_fctl_valid_o     (cmdq_fctl_valid),
      .cmdq_reg_busy_o       (cmdq_reg_busy),
      .cmdq_fctl_word_valid_o(cmdq_fctl_word_valid),
      .cmdq_fctl_word_index_o(cmdq_fctl_word_index),
      .cmdq_fctl_word_o      (cmdq_fctl_word),
      .cmdq_fctl_word_last_o (cmdq_fctl_word_last),
      .cmdq_reg_level_o      (cmdq_reg_level),
      .cmdq_reg_full_o       (cmdq_reg_full),
      .cmdq_reg_ovf_o        (cmdq_reg_ovf)
  );

  // ===========================================================================
  // Status FIFO
  // ===========================================================================
  wv_fifo #(
      .WIDTH($bits(wv_status_rec_t)),
      .DEPTH(STAT_DEPTH)
  ) u_stat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(fctl_stat_push),
      .push_ready_o(stat_push_ready),
      .push_data_i (fctl_stat_rec),
      .pop_valid_o (stat_reg_valid),
      .pop_ready_i (reg_stat_pop),
      .pop_data_o  (stat_reg_rec),
      .level_o     (stat_level)
  );

  // ===========================================================================
  // Frame controller
  // ===========================================================================
  wv_fctl #(
      .TLAYER_EN(TLAYER_EN),
      .ROI_EN   (ROI_EN)
  ) u_fctl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmdq_fctl_valid_i     (cmdq_fctl_valid),
      .fctl_cmdq_pop_o       (fctl_cmdq_pop),
      .cmdq_fctl_word_valid_i(cmdq_fctl_word_valid),
      .cmdq_fctl_word_index_i(cmdq_fctl_word_index),
      .cmdq_fctl_word_i      (cmdq_fctl_word),
      .cmdq_fctl_word_last_i (cmdq_fctl_word_last),
      .reg_fctl_globals_i    (reg_fctl_globals),
      .reg_fctl_abort_i      (reg_fctl_abort),
      .reg_fctl_kf_req_i     (reg_fctl_kf_req),
      .reg_fctl_err_clear_i  (reg_fctl_err_clear),
      .stat_fctl_level_i     (stat_level),
      .fctl_stat_push_o      (fctl_stat_push),
      .fctl_stat_rec_o       (fctl_stat_rec),
      .fctl_reg_irq_set_o    (fctl_reg_irq_set),
      .fctl_reg_halted_o     (fctl_reg_halted),
      .fctl_reg_enc_busy_o   (fctl_reg_enc_busy),
      .fctl_reg_wr_busy_o    (fctl_reg_wr_busy),
      .fctl_reg_stopping_o   (fctl_reg_stopping),
      .fctl_reg_kf_pending_o (fctl_reg_kf_pending),
      .fctl_enc_cfg_o        (fctl_enc_cfg_o),
      .fctl_rc_req_o         (fctl_rc_req_o),
      .fctl_rc_cfg_o         (fctl_rc_cfg_o),
      .rc_fctl_ack_i         (rc_fctl_ack_i),
      .rc_fctl_qindex_i      (rc_fctl_qindex_i),
      .rc_fctl_seg_qindex_i  (rc_fctl_seg_qindex_i),
      .rc_fctl_lf_level_i    (rc_fctl_lf_level_i),
      .fctl_prob_setup_o     (fctl_prob_setup_o),
      .prob_fctl_setup_done_i(prob_fctl_setup_done_i),
      .fctl_pipe_start_o     (fctl_pipe_start_o),
      .fctl_me_pipe_start_o  (fctl_me_pipe_start_o),
      .fctl_me_en_o          (fctl_me_en_o),
      .mem_fctl_done_i       (mem_fctl_done_i),
      .ie_fctl_done_i        (ie_fctl_done_i),
      .md_fctl_done_i        (md_fctl_done_i),
      .lf_fctl_done_i        (lf_fctl_done_i),
      .tok_fctl_done_i       (tok_fctl_done_i),
      .me_fctl_done_i        (me_fctl_done_i),
      .mem_fctl_enc_wr_idle_i(mem_fctl_enc_wr_idle_i),
      .fctl_prob_end_o       (fctl_prob_end_o),
      .prob_fctl_end_done_i  (prob_fctl_end_done_i),
      .fctl_wr_cfg_o         (fctl_wr_cfg_o),
      .fctl_bsw_start_o      (fctl_bsw_start_o),
      .bsw_fctl_done_i       (bsw_fctl_done_i),
      .bsw_fctl_bytes_i      (bsw_fctl_bytes_i),
      .mem_fctl_wr_wr_idle_i (mem_fctl_wr_wr_idle_i),
      .fctl_rc_bytes_valid_o (fctl_rc_bytes_valid_o),
      .fctl_rc_wr_cfg_o      (fctl_rc_wr_cfg_o),
      .fctl_rc_transfer_o    (fctl_rc_transfer_o),
      .fctl_rc_bytes_o       (fctl_rc_bytes_o),
      .rc_fctl_drop_valid_i  (rc_fctl_drop_valid_i),
      .rc_fctl_drop_i        (rc_fctl_drop_i),
      .fctl_rc_drop_o        (fctl_rc_drop_o),
      .fctl_rc_wr_discard_o  (fctl_rc_wr_discard_o),
      .fctl_commit_o         (fctl_commit_o),
      .fctl_commit_cfg_o     (fctl_commit_cfg_o),
      .fctl_discard_o        (fctl_discard_o),
      .fctl_stop_o           (fctl_stop_o),
      .mem_fctl_rd_err_i     (mem_fctl_rd_err_i),
      .mem_fctl_wr_err_i     (mem_fctl_wr_err_i),
      .mem_fctl_err_id_i     (mem_fctl_err_id_i),
      .tok_fctl_overflow_i   (tok_fctl_overflow_i),
      .bsw_fctl_overflow_i   (bsw_fctl_overflow_i),
      .mem_fctl_idle_i       (mem_fctl_idle_i)
  );

endmodule : wv_ctrl
