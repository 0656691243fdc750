// =============================================================================
// wv_venc_top.sv : Wompoo-VENC top level
// =============================================================================

module wv_venc_top
  import wv_pkg::*;
  import wv_prob_cost_pkg::BAND_W;
#(
    parameter bit TLAYER_EN = 1'b1,
    parameter bit ROI_EN    = 1'b1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // AXI4 master
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [            3:0] m_axi_awcache,
    output logic [            2:0] m_axi_awprot,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    output logic [   AXI_ID_W-1:0] m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [            3:0] m_axi_arcache,
    output logic [            2:0] m_axi_arprot,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    input  logic [   AXI_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    // AXI4-Lite slave
    input  logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [LITE_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    // interrupt
    output logic                   irq_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_n;

  wv_rst_sync u_rst_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_ni),
      .rst_n_o(rst_n)
  );

  // ===========================================================================
  // Frame control wires
  // ===========================================================================
  wv_frame_cfg_t                                        fctl_enc_cfg;
  wv_frame_cfg_t                                        fctl_wr_cfg;
  wv_frame_cfg_t                                        fctl_commit_cfg;
  wv_ctrl_pkg::wv_rc_cfg_t                              fctl_rc_cfg;
  logic                                                 fctl_stop;
  logic                                                 fctl_rc_req;
  logic                                                 rc_fctl_ack;
  logic                    [QINDEX_W-1:0]               rc_fctl_qindex;
  logic                    [SEGMENTS-1:0][QINDEX_W-1:0] rc_fctl_seg_qindex;
  logic                    [LF_LEVEL_W-1:0]             rc_fctl_lf_level;
  wv_ctrl_pkg::wv_rc_cfg_t                              fctl_rc_wr_cfg;
  logic                                                 fctl_rc_transfer;
  logic                                                 fctl_rc_drop;
  logic                                                 fctl_rc_wr_discard;
  logic                                                 fctl_prob_setup;
  logic                                                 prob_fctl_setup_done;
  logic                                                 fctl_pipe_start;
  logic                                                 fctl_me_pipe_start;
  logic                                                 fctl_me_en;
  logic                                                 me_fctl_done;
  logic                                                 mem_fctl_done;
  logic                                                 ie_fctl_done;
  logic                                                 md_fctl_done;
  logic                                                 lf_fctl_done;
  logic                                                 tok_fctl_done;
  logic                                                 mem_fctl_enc_wr_idle;
  logic                                                 fctl_prob_end;
  logic                                                 prob_fctl_end_done;
  logic                                                 fctl_bsw_start;
  logic                                                 bsw_fctl_done;
  logic                    [        31:0]               bsw_fctl_bytes;
  logic                                                 mem_fctl_wr_wr_idle;
  logic                                                 fctl_rc_bytes_valid;
  logic                    [        31:0]               fctl_rc_bytes;
  logic                                                 rc_fctl_drop_valid;
  logic                                                 rc_fctl_drop;
  logic                                                 fctl_commit;
  logic                                                 fctl_discard;
  logic                                                 mem_fctl_rd_err;
  logic                                                 mem_fctl_wr_err;
  logic                    [AXI_ID_W-1:0]               mem_fctl_err_id;
  logic                                                 tok_fctl_overflow;
  logic                                                 bsw_fctl_overflow;
  logic                                                 mem_fctl_idle;

  // ===========================================================================
  // Registers, queue and frame controller
  // ===========================================================================
  wv_ctrl #(
      .TLAYER_EN(TLAYER_EN),
      .ROI_EN   (ROI_EN)
  ) u_ctrl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .irq_o                 (irq_o),
      .fctl_enc_cfg_o        (fctl_enc_cfg),
      .fctl_rc_req_o         (fctl_rc_req),
      .fctl_rc_cfg_o         (fctl_rc_cfg),
      .rc_fctl_ack_i         (rc_fctl_ack),
      .rc_fctl_qindex_i      (rc_fctl_qindex),
      .rc_fctl_seg_qindex_i  (rc_fctl_seg_qindex),
      .rc_fctl_lf_level_i    (rc_fctl_lf_level),
      .fctl_prob_setup_o     (fctl_prob_setup),
      .prob_fctl_setup_done_i(prob_fctl_setup_done),
      .fctl_pipe_start_o     (fctl_pipe_start),
      .fctl_me_pipe_start_o  (fctl_me_pipe_start),
      .fctl_me_en_o          (fctl_me_en),
      .mem_fctl_done_i       (mem_fctl_done),
      .ie_fctl_done_i        (ie_fctl_done),
      .md_fctl_done_i        (md_fctl_done),
      .lf_fctl_done_i        (lf_fctl_done),
      .tok_fctl_done_i       (tok_fctl_done),
      .me_fctl_done_i        (me_fctl_done),
      .mem_fctl_enc_wr_idle_i(mem_fctl_enc_wr_idle),
      .fctl_prob_end_o       (fctl_prob_end),
      .prob_fctl_end_done_i  (prob_fctl_end_done),
      .fctl_wr_cfg_o         (fctl_wr_cfg),
      .fctl_bsw_start_o      (fctl_bsw_start),
      .bsw_fctl_done_i       (bsw_fctl_done),
      .bsw_fctl_bytes_i      (bsw_fctl_bytes),
      .mem_fctl_wr_wr_idle_i (mem_fctl_wr_wr_idle),
      .fctl_rc_bytes_valid_o (fctl_rc_bytes_valid),
      .fctl_rc_wr_cfg_o      (fctl_rc_wr_cfg),
      .fctl_rc_transfer_o    (fctl_rc_transfer),
      .fctl_rc_bytes_o       (fctl_rc_bytes),
      .rc_fctl_drop_valid_i  (rc_fctl_drop_valid),
      .rc_fctl_drop_i        (rc_fctl_drop),
      .fctl_rc_drop_o        (fctl_rc_drop),
      .fctl_rc_wr_discard_o  (fctl_rc_wr_discard),
      .fctl_commit_o         (fctl_commit),
      .fctl_commit_cfg_o     (fctl_commit_cfg),
      .fctl_discard_o        (fctl_discard),
      .fctl_stop_o           (fctl_stop),
      .mem_fctl_rd_err_i     (mem_fctl_rd_err),
      .mem_fctl_wr_err_i     (mem_fctl_wr_err),
      .mem_fctl_err_id_i     (mem_fctl_err_id),
      .tok_fctl_overflow_i   (tok_fctl_overflow),
      .bsw_fctl_overflow_i   (bsw_fctl_overflow),
      .mem_fctl_idle_i       (mem_fctl_idle)
  );

  // ===========================================================================
  // Rate control
  // ===========================================================================
  wv_rc #(
      .TLAYER_EN(TLAYER_EN),
      .ROI_EN   (ROI_EN)
  ) u_rc (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .fctl_rc_stop_i       (fctl_stop),
      .fctl_rc_req_i        (fctl_rc_req),
      .fctl_rc_cfg_i        (fctl_rc_cfg),
      .rc_fctl_ack_o        (rc_fctl_ack),
      .rc_fctl_qindex_o     (rc_fctl_qindex),
      .rc_fctl_seg_qindex_o (rc_fctl_seg_qindex),
      .rc_fctl_lf_level_o   (rc_fctl_lf_level),
      .fctl_rc_wr_cfg_i     (fctl_rc_wr_cfg),
      .fctl_rc_transfer_i   (fctl_rc_transfer),
      .fctl_rc_bytes_valid_i(fctl_rc_bytes_valid),
      .fctl_rc_bytes_i      (fctl_rc_bytes),
      .rc_fctl_drop_valid_o (rc_fctl_drop_valid),
      .rc_fctl_drop_o       (rc_fctl_drop),
      .fctl_rc_commit_i     (fctl_commit),
      .fctl_rc_drop_i       (fctl_rc_drop),
      .fctl_rc_wr_discard_i (fctl_rc_wr_discard)
  );

  // ===========================================================================
  // Stage wires
  // ===========================================================================
  // source buffer
  logic                   [SRC_BANK_W+SRC_WADDR_W-1:0]                  ie_mem_src_addr;
  logic                                                                 ie_mem_src_en;
  axi_data_t                                                            mem_ie_src_data;
  logic                                                                 mem_ie_src_valid;
  logic                   [            SRC_BANK_W-1:0]                  mem_ie_src_bank;
  logic                                                                 ie_mem_src_done;
  logic                   [SRC_BANK_W+SRC_WADDR_W-1:0]                  md_mem_src_addr;
  logic                                                                 md_mem_src_en;
  axi_data_t                                                            mem_md_src_data;
  logic                                                                 mem_md_src_valid;
  logic                   [            SRC_BANK_W-1:0]                  mem_md_src_bank;
  logic                                                                 md_mem_src_done;

  logic                   [SRC_BANK_W+SRC_WADDR_W-1:0]                  me_mem_src_addr;
  logic                                                                 me_mem_src_en;
  axi_data_t                                                            mem_me_src_data;
  logic                                                                 mem_me_src_valid;
  logic                   [            SRC_BANK_W-1:0]                  mem_me_src_bank;
  logic                                                                 me_mem_src_done;

  // window fills and MV field
  logic                   [   wv_me_pkg::ME_REFS-1:0]                  win_mem_rd_cmd_valid;
  logic                   [   wv_me_pkg::ME_REFS-1:0]                  mem_win_rd_cmd_ready;
  wv_dma_cmd_t            [   wv_me_pkg::ME_REFS-1:0]                  win_mem_rd_cmd;
  logic                   [   wv_me_pkg::ME_REFS-1:0]                  mem_win_rd_valid;
  logic                   [   wv_me_pkg::ME_REFS-1:0]                  win_mem_rd_ready;
  wv_dma_rdata_t          [   wv_me_pkg::ME_REFS-1:0]                  mem_win_rd_data;
  logic                                                                 me_mem_mvf_rd_cmd_valid;
  logic                                                                 mem_me_mvf_rd_cmd_ready;
  wv_dma_cmd_t                                                          me_mem_mvf_rd_cmd;
  logic                                                                 mem_me_mvf_rd_valid;
  logic                                                                 me_mem_mvf_rd_ready;
  wv_dma_rdata_t                                                        mem_me_mvf_rd_data;
  logic                                                                 lf_mem_mvf_wr_cmd_valid;
  logic                                                                 mem_lf_mvf_wr_cmd_ready;
  wv_dma_cmd_t                                                          lf_mem_mvf_wr_cmd;
  logic                                                                 lf_mem_mvf_wr_valid;
  logic                                                                 mem_lf_mvf_wr_ready;
  wv_dma_wdata_t                                                        lf_mem_mvf_wr_data;

  // motion estimation to mode decision
  logic                                                                 md_me_win_done;
  logic                                                                 me_md_cand_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // read by mode decision once its ports exist
  logic                                                                 me_md_cand_bank;
  logic                                                                 md_me_cand_done;
  logic                   [wv_me_pkg::ME_CAND_ADDR_W-1:0]               md_me_cand_addr;
  logic                                                                 md_me_cand_en;
  wv_me_pkg::wv_me_cand_t                                               me_md_cand_data;
  logic                                                                 md_me_win_rd_valid;
  logic                                                                 me_md_win_rd_ready;
  wv_me_pkg::wv_me_span_req_t                                           md_me_win_rd;
  logic                                                                 me_md_win_rd_valid;
  logic                   [  wv_me_pkg::MD_SPAN_BYTES-1:0][         7:0] me_md_win_rd_data;
  logic                                                                 md_me_pmv_en;
  logic                   [wv_me_pkg::PMV_ADDR_W-1:0]                   md_me_pmv_addr;
  logic                   [   wv_me_pkg::PMV_ENTRY_W-1:0]               me_md_pmv_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // candidate table
  logic                                                                 ie_md_cand_valid;
  logic                                                                 ie_md_cand_bank;
  logic                                                                 md_ie_cand_done;
  logic                   [wv_ie_pkg::CAND_ADDR_W-1:0]                  md_ie_cand_addr;
  logic                                                                 md_ie_cand_en;
  wv_ie_pkg::wv_ie_cand_t                                               ie_md_cand_data;

  // M to P banks
  logic                                                                 md_tok_bank_valid;
  logic                                                                 md_tok_bank;
  logic                                                                 tok_md_bank_done;
  logic                   [             ITEM_ADDR_W:0]                  tok_md_item_addr;
  logic                                                                 tok_md_item_en;
  logic                   [                ITEM_W-1:0]                  md_tok_item_data;
  logic                   [            COEF_WADDR_W:0]                  tok_md_coef_addr;
  logic                                                                 tok_md_coef_en;
  logic                   [       TQ_LANES*COEF_W-1:0]                  md_tok_coef_data;
  logic                                                                 md_lf_bank_valid;
  logic                                                                 md_lf_bank;
  logic                                                                 lf_md_bank_done;
  logic                   [                       6:0]                  lf_md_mi_addr;
  logic                                                                 lf_md_mi_en;
  wv_lf_mi_t                                                            md_lf_mi_data;
  logic                   [             SRC_WADDR_W:0]                  lf_md_rec_addr;
  logic                                                                 lf_md_rec_en;
  axi_data_t                                                            md_lf_rec_data;

  // recon words
  logic                                                                 lf_mem_rec_valid;
  logic                                                                 mem_lf_rec_ready;
  wv_rec_word_t                                                         lf_mem_rec;

  // symbol write
  logic                                                                 tok_mem_wr_cmd_valid;
  logic                                                                 mem_tok_wr_cmd_ready;
  wv_dma_cmd_t                                                          tok_mem_wr_cmd;
  logic                                                                 tok_mem_wr_valid;
  logic                                                                 mem_tok_wr_ready;
  wv_dma_wdata_t                                                        tok_mem_wr_data;
  logic                   [         MAX_TILE_COLS-1:0][           31:0] tok_bsw_tile_beats;

  // counts for the frame end
  logic                                                                 prob_tok_cnt_en;
  logic                   [wv_tok_pkg::CNT_ADDR_W-1:0]                  prob_tok_cnt_addr;
  logic                   [wv_tok_pkg::CNT_WORD_W-1:0]                  tok_prob_cnt_data;

  // writer clients
  logic                                                                 bsw_mem_sym_rd_cmd_valid;
  logic                                                                 mem_bsw_sym_rd_cmd_ready;
  wv_dma_cmd_t                                                          bsw_mem_sym_rd_cmd;
  logic                                                                 mem_bsw_sym_rd_valid;
  logic                                                                 bsw_mem_sym_rd_ready;
  wv_dma_rdata_t                                                        mem_bsw_sym_rd_data;
  logic                                                                 bsw_mem_stg_rd_cmd_valid;
  logic                                                                 mem_bsw_stg_rd_cmd_ready;
  wv_dma_cmd_t                                                          bsw_mem_stg_rd_cmd;
  logic                                                                 mem_bsw_stg_rd_valid;
  logic                                                                 bsw_mem_stg_rd_ready;
  wv_dma_rdata_t                                                        mem_bsw_stg_rd_data;
  logic                                                                 bsw_mem_stg_wr_cmd_valid;
  logic                                                                 mem_bsw_stg_wr_cmd_ready;
  wv_dma_cmd_t                                                          bsw_mem_stg_wr_cmd;
  logic                                                                 bsw_mem_stg_wr_valid;
  logic                                                                 mem_bsw_stg_wr_ready;
  wv_dma_wdata_t                                                        bsw_mem_stg_wr_data;
  logic                                                                 mem_bsw_stg_wr_idle;
  logic                                                                 bsw_mem_bs_wr_cmd_valid;
  logic                                                                 mem_bsw_bs_wr_cmd_ready;
  wv_dma_cmd_t                                                          bsw_mem_bs_wr_cmd;
  logic                                                                 bsw_mem_bs_wr_valid;
  logic                                                                 mem_bsw_bs_wr_ready;
  wv_dma_wdata_t                                                        bsw_mem_bs_wr_data;
  logic                                                                 mem_bsw_bs_wr_idle;

  // probabilities for the writer
  logic                   [                       1:0]                  bsw_prob_rd_en;
  logic                   [                       1:0][PROB_ADDR_W-1:0] bsw_prob_rd_addr;
  logic                   [                       1:0][            7:0] prob_bsw_rd_data;
  logic                                                                 bsw_prob_upd_en;
  logic                   [           PROB_ADDR_W-1:0]                  bsw_prob_upd_addr;
  logic                   [    wv_prob_pkg::UPD_W-1:0]                  prob_bsw_upd_data;
  logic                   [ wv_prob_pkg::TX_SIZES-1:0]                  prob_bsw_upd_tx;
  logic                   [               SEGMENTS-1:0][wv_md_pkg::SEG_COUNT_W-1:0] md_prob_seg_count;
  logic                   [               SEGMENTS-2:0][                 7:0] prob_bsw_seg_tree;

  // cost tables
  logic                                                                 md_prob_cost_en;
  logic                   [                      15:0]                  md_prob_cost_addr;
  logic                   [                      15:0]                  prob_md_cost;
  logic                   [                BAND_W-1:0]                  prob_tq_cost;
  logic                                                                 ie_prob_cost_en;
  logic                   [                      15:0]                  ie_prob_cost_addr;
  logic                   [                      15:0]                  prob_ie_cost;
  logic                                                                 tq_prob_cost_en;
  logic                   [                       6:0]                  tq_prob_cost_addr;

  // ===========================================================================
  // Memory engine (stage F source fetch, recon write, DMA clients)
  // ===========================================================================
  wv_mem u_mem (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_n),
      .fctl_mem_stop_i             (fctl_stop),
      .fctl_mem_pipe_start_i       (fctl_pipe_start),
      .fctl_mem_enc_cfg_i          (fctl_enc_cfg),
      .mem_fctl_done_o             (mem_fctl_done),
      .mem_fctl_idle_o             (mem_fctl_idle),
      .mem_fctl_enc_wr_idle_o      (mem_fctl_enc_wr_idle),
      .mem_fctl_wr_wr_idle_o       (mem_fctl_wr_wr_idle),
      .mem_fctl_rd_err_o           (mem_fctl_rd_err),
      .mem_fctl_wr_err_o           (mem_fctl_wr_err),
      .mem_fctl_err_id_o           (mem_fctl_err_id),
      .ie_mem_src_addr_i           (ie_mem_src_addr),
      .ie_mem_src_en_i             (ie_mem_src_en),
      .mem_ie_src_data_o           (mem_ie_src_data),
      .mem_ie_src_valid_o          (mem_ie_src_valid),
      .mem_ie_src_bank_o           (mem_ie_src_bank),
      .ie_mem_src_done_i           (ie_mem_src_done),
      .fctl_mem_me_en_i            (fctl_me_en),
      .me_mem_src_addr_i           (me_mem_src_addr),
      .me_mem_src_en_i             (me_mem_src_en),
      .mem_me_src_data_o           (mem_me_src_data),
      .mem_me_src_valid_o          (mem_me_src_valid),
      .mem_me_src_bank_o           (mem_me_src_bank),
      .me_mem_src_done_i           (me_mem_src_done),
      .md_mem_src_addr_i           (md_mem_src_addr),
      .md_mem_src_en_i             (md_mem_src_en),
      .mem_md_src_data_o           (mem_md_src_data),
      .mem_md_src_valid_o          (mem_md_src_valid),
      .mem_md_src_bank_o           (mem_md_src_bank),
      .md_mem_src_done_i           (md_mem_src_done),
      .lf_mem_rec_valid_i          (lf_mem_rec_valid),
      .mem_lf_rec_ready_o          (mem_lf_rec_ready),
      .lf_mem_rec_i                (lf_mem_rec),
      .winlast_mem_rd_cmd_valid_i  (win_mem_rd_cmd_valid[0]),
      .mem_winlast_rd_cmd_ready_o  (mem_win_rd_cmd_ready[0]),
      .winlast_mem_rd_cmd_i        (win_mem_rd_cmd[0]),
      .mem_winlast_rd_valid_o      (mem_win_rd_valid[0]),
      .winlast_mem_rd_ready_i      (win_mem_rd_ready[0]),
      .mem_winlast_rd_data_o       (mem_win_rd_data[0]),
      .wingolden_mem_rd_cmd_valid_i(win_mem_rd_cmd_valid[1]),
      .mem_wingolden_rd_cmd_ready_o(mem_win_rd_cmd_ready[1]),
      .wingolden_mem_rd_cmd_i      (win_mem_rd_cmd[1]),
      .mem_wingolden_rd_valid_o    (mem_win_rd_valid[1]),
      .wingolden_mem_rd_ready_i    (win_mem_rd_ready[1]),
      .mem_wingolden_rd_data_o     (mem_win_rd_data[1]),
      .winaltref_mem_rd_cmd_valid_i(win_mem_rd_cmd_valid[2]),
      .mem_winaltref_rd_cmd_ready_o(mem_win_rd_cmd_ready[2]),
      .winaltref_mem_rd_cmd_i      (win_mem_rd_cmd[2]),
      .mem_winaltref_rd_valid_o    (mem_win_rd_valid[2]),
      .winaltref_mem_rd_ready_i    (win_mem_rd_ready[2]),
      .mem_winaltref_rd_data_o     (mem_win_rd_data[2]),
      .mvf_mem_rd_cmd_valid_i      (me_mem_mvf_rd_cmd_valid),
      .mem_mvf_rd_cmd_ready_o      (mem_me_mvf_rd_cmd_ready),
      .mvf_mem_rd_cmd_i            (me_mem_mvf_rd_cmd),
      .mem_mvf_rd_valid_o          (mem_me_mvf_rd_valid),
      .mvf_mem_rd_ready_i          (me_mem_mvf_rd_ready),
      .mem_mvf_rd_data_o           (mem_me_mvf_rd_data),
      .sym_mem_rd_cmd_valid_i      (bsw_mem_sym_rd_cmd_valid),
      .mem_sym_rd_cmd_ready_o      (mem_bsw_sym_rd_cmd_ready),
      .sym_mem_rd_cmd_i            (bsw_mem_sym_rd_cmd),
      .mem_sym_rd_valid_o          (mem_bsw_sym_rd_valid),
      .sym_mem_rd_ready_i          (bsw_mem_sym_rd_ready),
      .mem_sym_rd_data_o           (mem_bsw_sym_rd_data),
      .stg_mem_rd_cmd_valid_i      (bsw_mem_stg_rd_cmd_valid),
      .mem_stg_rd_cmd_ready_o      (mem_bsw_stg_rd_cmd_ready),
      .stg_mem_rd_cmd_i            (bsw_mem_stg_rd_cmd),
      .mem_stg_rd_valid_o          (mem_bsw_stg_rd_valid),
      .stg_mem_rd_ready_i          (bsw_mem_stg_rd_ready),
      .mem_stg_rd_data_o           (mem_bsw_stg_rd_data),
      .mvf_mem_wr_cmd_valid_i      (lf_mem_mvf_wr_cmd_valid),
      .mem_mvf_wr_cmd_ready_o      (mem_lf_mvf_wr_cmd_ready),
      .mvf_mem_wr_cmd_i            (lf_mem_mvf_wr_cmd),
      .mvf_mem_wr_valid_i          (lf_mem_mvf_wr_valid),
      .mem_mvf_wr_ready_o          (mem_lf_mvf_wr_ready),
      .mvf_mem_wr_data_i           (lf_mem_mvf_wr_data),
      .mem_mvf_wr_idle_o           (),
      .sym_mem_wr_cmd_valid_i      (tok_mem_wr_cmd_valid),
      .mem_sym_wr_cmd_ready_o      (mem_tok_wr_cmd_ready),
      .sym_mem_wr_cmd_i            (tok_mem_wr_cmd),
      .sym_mem_wr_valid_i          (tok_mem_wr_valid),
      .mem_sym_wr_ready_o          (mem_tok_wr_ready),
      .sym_mem_wr_data_i           (tok_mem_wr_data),
      .mem_sym_wr_idle_o           (),
      .stg_mem_wr_cmd_valid_i      (bsw_mem_stg_wr_cmd_valid),
      .mem_stg_wr_cmd_ready_o      (mem_bsw_stg_wr_cmd_ready),
      .stg_mem_wr_cmd_i            (bsw_mem_stg_wr_cmd),
      .stg_mem_wr_valid_i          (bsw_mem_stg_wr_valid),
      .mem_stg_wr_ready_o          (mem_bsw_stg_wr_ready),
      .stg_mem_wr_data_i           (bsw_mem_stg_wr_data),
      .mem_stg_wr_idle_o           (mem_bsw_stg_wr_idle),
      .bs_mem_wr_cmd_valid_i       (bsw_mem_bs_wr_cmd_valid),
      .mem_bs_wr_cmd_ready_o       (mem_bsw_bs_wr_cmd_ready),
      .bs_mem_wr_cmd_i             (bsw_mem_bs_wr_cmd),
      .bs_mem_wr_valid_i           (bsw_mem_bs_wr_valid),
      .mem_bs_wr_ready_o           (mem_bsw_bs_wr_ready),
      .bs_mem_wr_data_i            (bsw_mem_bs_wr_data),
      .mem_bs_wr_idle_o            (mem_bsw_bs_wr_idle),
      .m_axi_awid                  (m_axi_awid),
      .m_axi_awaddr                (m_axi_awaddr),
      .m_axi_awlen                 (m_axi_awlen),
      .m_axi_awsize                (m_axi_awsize),
      .m_axi_awburst               (m_axi_awburst),
      .m_axi_awlock                (m_axi_awlock),
      .m_axi_awcache               (m_axi_awcache),
      .m_axi_awprot                (m_axi_awprot),
      .m_axi_awvalid               (m_axi_awvalid),
      .m_axi_awready               (m_axi_awready),
      .m_axi_wdata                 (m_axi_wdata),
      .m_axi_wstrb                 (m_axi_wstrb),
      .m_axi_wlast                 (m_axi_wlast),
      .m_axi_wvalid                (m_axi_wvalid),
      .m_axi_wready                (m_axi_wready),
      .m_axi_bid                   (m_axi_bid),
      .m_axi_bresp                 (m_axi_bresp),
      .m_axi_bvalid                (m_axi_bvalid),
      .m_axi_bready                (m_axi_bready),
      .m_axi_arid                  (m_axi_arid),
      .m_axi_araddr                (m_axi_araddr),
      .m_axi_arlen                 (m_axi_arlen),
      .m_axi_arsize                (m_axi_arsize),
      .m_axi_arburst               (m_axi_arburst),
      .m_axi_arlock                (m_axi_arlock),
      .m_axi_arcache               (m_axi_arcache),
      .m_axi_arprot                (m_axi_arprot),
      .m_axi_arvalid               (m_axi_arvalid),
      .m_axi_arready               (m_axi_arready),
      .m_axi_rid                   (m_axi_rid),
      .m_axi_rdata                 (m_axi_rdata),
      .m_axi_rresp                 (m_axi_rresp),
      .m_axi_rlast                 (m_axi_rlast),
      .m_axi_rvalid                (m_axi_rvalid),
      .m_axi_rready                (m_axi_rready)
  );

  // ===========================================================================
  // Stage E: intra estimation
  // ===========================================================================
  wv_ie u_ie (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .fctl_ie_stop_i      (fctl_stop),
      .fctl_ie_pipe_start_i(fctl_pipe_start),
      .fctl_ie_enc_cfg_i   (fctl_enc_cfg),
      .ie_fctl_done_o      (ie_fctl_done),
      .mem_ie_src_valid_i  (mem_ie_src_valid),
      .mem_ie_src_bank_i   (mem_ie_src_bank),
      .ie_mem_src_done_o   (ie_mem_src_done),
      .ie_mem_src_addr_o   (ie_mem_src_addr),
      .ie_mem_src_en_o     (ie_mem_src_en),
      .mem_ie_src_data_i   (mem_ie_src_data),
      .ie_md_cand_valid_o  (ie_md_cand_valid),
      .ie_md_cand_bank_o   (ie_md_cand_bank),
      .md_ie_cand_done_i   (md_ie_cand_done),
      .md_ie_cand_addr_i   (md_ie_cand_addr),
      .md_ie_cand_en_i     (md_ie_cand_en),
      .ie_md_cand_data_o   (ie_md_cand_data),
      .ie_prob_cost_en_o   (ie_prob_cost_en),
      .ie_prob_cost_addr_o (ie_prob_cost_addr),
      .prob_ie_cost_i      (prob_ie_cost)
  );

  // ===========================================================================
  // Stage E: motion estimation
  // ===========================================================================
  wv_me u_me (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .fctl_me_stop_i        (fctl_stop),
      .fctl_me_pipe_start_i  (fctl_me_pipe_start),
      .fctl_me_enc_cfg_i     (fctl_enc_cfg),
      .me_fctl_done_o        (me_fctl_done),
      .win_mem_rd_cmd_valid_o(win_mem_rd_cmd_valid),
      .mem_win_rd_cmd_ready_i(mem_win_rd_cmd_ready),
      .win_mem_rd_cmd_o      (win_mem_rd_cmd),
      .mem_win_rd_valid_i    (mem_win_rd_valid),
      .win_mem_rd_ready_o    (win_mem_rd_ready),
      .mem_win_rd_data_i     (mem_win_rd_data),
      .mvf_mem_rd_cmd_valid_o(me_mem_mvf_rd_cmd_valid),
      .mem_mvf_rd_cmd_ready_i(mem_me_mvf_rd_cmd_ready),
      .mvf_mem_rd_cmd_o      (me_mem_mvf_rd_cmd),
      .mem_mvf_rd_valid_i    (mem_me_mvf_rd_valid),
      .mvf_mem_rd_ready_o    (me_mem_mvf_rd_ready),
      .mem_mvf_rd_data_i     (mem_me_mvf_rd_data),
      .mem_me_src_valid_i    (mem_me_src_valid),
      .mem_me_src_bank_i     (mem_me_src_bank),
      .me_mem_src_done_o     (me_mem_src_done),
      .me_mem_src_addr_o     (me_mem_src_addr),
      .me_mem_src_en_o       (me_mem_src_en),
      .mem_me_src_data_i     (mem_me_src_data),
      .md_me_win_done_i      (md_me_win_done),
      .me_md_cand_valid_o    (me_md_cand_valid),
      .me_md_cand_bank_o     (me_md_cand_bank),
      .md_me_cand_done_i     (md_me_cand_done),
      .md_me_cand_addr_i     (md_me_cand_addr),
      .md_me_cand_en_i       (md_me_cand_en),
      .me_md_cand_data_o     (me_md_cand_data),
      .md_me_pmv_en_i        (md_me_pmv_en),
      .md_me_pmv_addr_i      (md_me_pmv_addr),
      .me_md_pmv_data_o      (me_md_pmv_data),
      .md_me_win_rd_valid_i  (md_me_win_rd_valid),
      .me_md_win_rd_ready_o  (me_md_win_rd_ready),
      .md_me_win_rd_i        (md_me_win_rd),
      .me_md_win_rd_valid_o  (me_md_win_rd_valid),
      .me_md_win_rd_data_o   (me_md_win_rd_data)
  );

  // ===========================================================================
  // Temporary tie of mode decision's motion estimation ports
  // ===========================================================================
  // Mode decision does not read the candidates, the previous vectors or the
  // windows yet. Each SB it finishes (its source bank release) is owed to
  // wv_me, and the tie releases the SB's candidate bank and windows once wv_me
  // has handed that bank over, so that wv_me never stalls. The tie is replaced
  // by mode decision's own ports.
  localparam int unsigned TIE_OWED_W = 3;

  logic [TIE_OWED_W-1:0] tie_md_sb_owed_q;
  logic                  tie_md_release;

  assign tie_md_release = (tie_md_sb_owed_q != '0) && me_md_cand_valid;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tie_md_sb_owed_q <= '0;
    end else if (fctl_stop) begin
      tie_md_sb_owed_q <= '0;
    end else if ((md_mem_src_done && fctl_me_en) != tie_md_release) begin
      tie_md_sb_owed_q <= tie_md_release ? tie_md_sb_owed_q - 1'b1 : tie_md_sb_owed_q + 1'b1;
    end
  end

  assign md_me_cand_done    = tie_md_release;
  assign md_me_win_done     = tie_md_release;
  assign md_me_cand_addr    = '0;
  assign md_me_cand_en      = 1'b0;
  assign md_me_pmv_en       = 1'b0;
  assign md_me_pmv_addr     = '0;
  assign md_me_win_rd_valid = 1'b0;
  assign md_me_win_rd       = '0;

  // ===========================================================================
  // Stage M: mode decision with transform and reconstruction
  // ===========================================================================
  wv_md #(
      .ROI_EN(ROI_EN)
  ) u_md (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .fctl_md_stop_i      (fctl_stop),
      .fctl_md_pipe_start_i(fctl_pipe_start),
      .fctl_md_enc_cfg_i   (fctl_enc_cfg),
      .md_fctl_done_o      (md_fctl_done),
      .mem_md_src_valid_i  (mem_md_src_valid),
      .mem_md_src_bank_i   (mem_md_src_bank),
      .md_mem_src_done_o   (md_mem_src_done),
      .md_mem_src_addr_o   (md_mem_src_addr),
      .md_mem_src_en_o     (md_mem_src_en),
      .mem_md_src_data_i   (mem_md_src_data),
      .ie_md_cand_valid_i  (ie_md_cand_valid),
      .ie_md_cand_bank_i   (ie_md_cand_bank),
      .md_ie_cand_done_o   (md_ie_cand_done),
      .md_ie_cand_addr_o   (md_ie_cand_addr),
      .md_ie_cand_en_o     (md_ie_cand_en),
      .ie_md_cand_data_i   (ie_md_cand_data),
      .md_prob_cost_en_o   (md_prob_cost_en),
      .md_prob_cost_addr_o (md_prob_cost_addr),
      .prob_md_cost_i      (prob_md_cost),
      .md_tok_bank_valid_o (md_tok_bank_valid),
      .md_tok_bank_o       (md_tok_bank),
      .tok_md_bank_done_i  (tok_md_bank_done),
      .tok_md_item_addr_i  (tok_md_item_addr),
      .tok_md_item_en_i    (tok_md_item_en),
      .md_tok_item_data_o  (md_tok_item_data),
      .tok_md_coef_addr_i  (tok_md_coef_addr),
      .tok_md_coef_en_i    (tok_md_coef_en),
      .md_tok_coef_data_o  (md_tok_coef_data),
      .md_lf_bank_valid_o  (md_lf_bank_valid),
      .md_lf_bank_o        (md_lf_bank),
      .lf_md_bank_done_i   (lf_md_bank_done),
      .lf_md_mi_addr_i     (lf_md_mi_addr),
      .lf_md_mi_en_i       (lf_md_mi_en),
      .md_lf_mi_data_o     (md_lf_mi_data),
      .lf_md_rec_addr_i    (lf_md_rec_addr),
      .lf_md_rec_en_i      (lf_md_rec_en),
      .md_lf_rec_data_o    (md_lf_rec_data),
      .tq_prob_cost_en_o   (tq_prob_cost_en),
      .tq_prob_cost_addr_o (tq_prob_cost_addr),
      .prob_tq_cost_i      (prob_tq_cost),
      .md_prob_seg_count_o (md_prob_seg_count)
  );

  // ===========================================================================
  // Stage P: loop filter and tokenizer
  // ===========================================================================
  wv_lf u_lf (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .fctl_lf_pipe_start_i(fctl_pipe_start),
      .fctl_lf_enc_cfg_i   (fctl_enc_cfg),
      .fctl_lf_stop_i      (fctl_stop),
      .lf_fctl_done_o      (lf_fctl_done),
      .md_lf_bank_valid_i  (md_lf_bank_valid),
      .md_lf_bank_i        (md_lf_bank),
      .lf_md_bank_done_o   (lf_md_bank_done),
      .lf_md_mi_addr_o     (lf_md_mi_addr),
      .lf_md_mi_en_o       (lf_md_mi_en),
      .md_lf_mi_data_i     (md_lf_mi_data),
      .lf_md_rec_addr_o    (lf_md_rec_addr),
      .lf_md_rec_en_o      (lf_md_rec_en),
      .md_lf_rec_data_i    (md_lf_rec_data),
      .lf_mem_rec_valid_o  (lf_mem_rec_valid),
      .mem_lf_rec_ready_i  (mem_lf_rec_ready),
      .lf_mem_rec_o        (lf_mem_rec),
      .mvf_mem_wr_cmd_valid_o(lf_mem_mvf_wr_cmd_valid),
      .mem_mvf_wr_cmd_ready_i(mem_lf_mvf_wr_cmd_ready),
      .mvf_mem_wr_cmd_o      (lf_mem_mvf_wr_cmd),
      .mvf_mem_wr_valid_o    (lf_mem_mvf_wr_valid),
      .mem_mvf_wr_ready_i    (mem_lf_mvf_wr_ready),
      .mvf_mem_wr_data_o     (lf_mem_mvf_wr_data)
  );

  wv_tok u_tok (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .fctl_tok_pipe_start_i (fctl_pipe_start),
      .fctl_tok_enc_cfg_i    (fctl_enc_cfg),
      .fctl_tok_stop_i       (fctl_stop),
      .tok_fctl_done_o       (tok_fctl_done),
      .tok_fctl_overflow_o   (tok_fctl_overflow),
      .md_tok_bank_valid_i   (md_tok_bank_valid),
      .md_tok_bank_i         (md_tok_bank),
      .tok_md_bank_done_o    (tok_md_bank_done),
      .tok_md_item_addr_o    (tok_md_item_addr),
      .tok_md_item_en_o      (tok_md_item_en),
      .md_tok_item_data_i    (md_tok_item_data),
      .tok_md_coef_addr_o    (tok_md_coef_addr),
      .tok_md_coef_en_o      (tok_md_coef_en),
      .md_tok_coef_data_i    (md_tok_coef_data),
      .tok_mem_wr_cmd_valid_o(tok_mem_wr_cmd_valid),
      .mem_tok_wr_cmd_ready_i(mem_tok_wr_cmd_ready),
      .tok_mem_wr_cmd_o      (tok_mem_wr_cmd),
      .tok_mem_wr_valid_o    (tok_mem_wr_valid),
      .mem_tok_wr_ready_i    (mem_tok_wr_ready),
      .tok_mem_wr_data_o     (tok_mem_wr_data),
      .tok_bsw_tile_beats_o  (tok_bsw_tile_beats),
      .prob_tok_cnt_en_i     (prob_tok_cnt_en),
      .prob_tok_cnt_addr_i   (prob_tok_cnt_addr),
      .tok_prob_cnt_data_o   (tok_prob_cnt_data)
  );

  // ===========================================================================
  // Probability engine
  // ===========================================================================
  wv_prob #(
      .ROI_EN(ROI_EN)
  ) u_prob (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .fctl_prob_stop_i      (fctl_stop),
      .fctl_prob_setup_i     (fctl_prob_setup),
      .fctl_prob_enc_cfg_i   (fctl_enc_cfg),
      .prob_fctl_setup_done_o(prob_fctl_setup_done),
      .fctl_prob_end_i       (fctl_prob_end),
      .prob_fctl_end_done_o  (prob_fctl_end_done),
      .fctl_prob_commit_i    (fctl_commit),
      .fctl_prob_commit_cfg_i(fctl_commit_cfg),
      .fctl_prob_discard_i   (fctl_discard),
      .prob_tok_cnt_en_o     (prob_tok_cnt_en),
      .prob_tok_cnt_addr_o   (prob_tok_cnt_addr),
      .tok_prob_cnt_data_i   (tok_prob_cnt_data),
      .bsw_prob_rd_en_i      (bsw_prob_rd_en),
      .bsw_prob_rd_addr_i    (bsw_prob_rd_addr),
      .prob_bsw_rd_data_o    (prob_bsw_rd_data),
      .bsw_prob_upd_en_i     (bsw_prob_upd_en),
      .bsw_prob_upd_addr_i   (bsw_prob_upd_addr),
      .prob_bsw_upd_data_o   (prob_bsw_upd_data),
      .prob_bsw_upd_tx_o     (prob_bsw_upd_tx),
      .md_prob_cost_en_i     (md_prob_cost_en),
      .md_prob_cost_addr_i   (md_prob_cost_addr),
      .prob_md_cost_o        (prob_md_cost),
      .ie_prob_cost_en_i     (ie_prob_cost_en),
      .ie_prob_cost_addr_i   (ie_prob_cost_addr),
      .prob_ie_cost_o        (prob_ie_cost),
      .tq_prob_cost_en_i     (tq_prob_cost_en),
      .tq_prob_cost_addr_i   (tq_prob_cost_addr),
      .prob_tq_cost_o        (prob_tq_cost),
      .md_prob_seg_count_i   (md_prob_seg_count),
      .prob_bsw_seg_tree_o   (prob_bsw_seg_tree)
  );
  // ===========================================================================
  // Bitstream writer
  // ===========================================================================
  wv_bsw u_bsw (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .fctl_bsw_stop_i           (fctl_stop),
      .fctl_bsw_start_i          (fctl_bsw_start),
      .fctl_bsw_wr_cfg_i         (fctl_wr_cfg),
      .bsw_fctl_done_o           (bsw_fctl_done),
      .bsw_fctl_bytes_o          (bsw_fctl_bytes),
      .bsw_fctl_overflow_o       (bsw_fctl_overflow),
      .tok_bsw_tile_beats_i      (tok_bsw_tile_beats),
      .bsw_prob_rd_en_o          (bsw_prob_rd_en),
      .bsw_prob_rd_addr_o        (bsw_prob_rd_addr),
      .prob_bsw_rd_data_i        (prob_bsw_rd_data),
      .bsw_prob_upd_en_o         (bsw_prob_upd_en),
      .bsw_prob_upd_addr_o       (bsw_prob_upd_addr),
      .prob_bsw_upd_data_i       (prob_bsw_upd_data),
      .prob_bsw_upd_tx_i         (prob_bsw_upd_tx),
      .prob_bsw_seg_tree_i       (prob_bsw_seg_tree),
      .bsw_mem_sym_rd_cmd_valid_o(bsw_mem_sym_rd_cmd_valid),
      .mem_bsw_sym_rd_cmd_ready_i(mem_bsw_sym_rd_cmd_ready),
      .bsw_mem_sym_rd_cmd_o      (bsw_mem_sym_rd_cmd),
      .mem_bsw_sym_rd_valid_i    (mem_bsw_sym_rd_valid),
      .bsw_mem_sym_rd_ready_o    (bsw_mem_sym_rd_ready),
      .mem_bsw_sym_rd_data_i     (mem_bsw_sym_rd_data),
      .bsw_mem_stg_rd_cmd_valid_o(bsw_mem_stg_rd_cmd_valid),
      .mem_bsw_stg_rd_cmd_ready_i(mem_bsw_stg_rd_cmd_ready),
      .bsw_mem_stg_rd_cmd_o      (bsw_mem_stg_rd_cmd),
      .mem_bsw_stg_rd_valid_i    (mem_bsw_stg_rd_valid),
      .bsw_mem_stg_rd_ready_o    (bsw_mem_stg_rd_ready),
      .mem_bsw_stg_rd_data_i     (mem_bsw_stg_rd_data),
      .bsw_mem_stg_wr_cmd_valid_o(bsw_mem_stg_wr_cmd_valid),
      .mem_bsw_stg_wr_cmd_ready_i(mem_bsw_stg_wr_cmd_ready),
      .bsw_mem_stg_wr_cmd_o      (bsw_mem_stg_wr_cmd),
      .bsw_mem_stg_wr_valid_o    (bsw_mem_stg_wr_valid),
      .mem_bsw_stg_wr_ready_i    (mem_bsw_stg_wr_ready),
      .bsw_mem_stg_wr_data_o     (bsw_mem_stg_wr_data),
      .mem_bsw_stg_wr_idle_i     (mem_bsw_stg_wr_idle),
      .bsw_mem_bs_wr_cmd_valid_o (bsw_mem_bs_wr_cmd_valid),
      .mem_bsw_bs_wr_cmd_ready_i (mem_bsw_bs_wr_cmd_ready),
      .bsw_mem_bs_wr_cmd_o       (bsw_mem_bs_wr_cmd),
      .bsw_mem_bs_wr_valid_o     (bsw_mem_bs_wr_valid),
      .mem_bsw_bs_wr_ready_i     (mem_bsw_bs_wr_ready),
      .bsw_mem_bs_wr_data_o      (bsw_mem_bs_wr_data),
      .mem_bsw_bs_wr_idle_i      (mem_bsw_bs_wr_idle)
  );

endmodule : wv_venc_top
