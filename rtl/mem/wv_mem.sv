// =============================================================================
// wv_mem.sv : memory engine top
// =============================================================================

module wv_mem
  import wv_pkg::*;
  import wv_mem_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // frame control
    input  logic                                       fctl_mem_stop_i,
    input  logic                                       fctl_mem_pipe_start_i,
    input  wv_frame_cfg_t                              fctl_mem_enc_cfg_i,
    output logic                                       mem_fctl_done_o,
    output logic                                       mem_fctl_idle_o,
    output logic                                       mem_fctl_enc_wr_idle_o,
    output logic                                       mem_fctl_wr_wr_idle_o,
    output logic                                       mem_fctl_rd_err_o,
    output logic                                       mem_fctl_wr_err_o,
    output logic          [              AXI_ID_W-1:0] mem_fctl_err_id_o,
    // source banks, E consumer
    input  logic          [SRC_BANK_W+SRC_WADDR_W-1:0] ie_mem_src_addr_i,
    input  logic                                       ie_mem_src_en_i,
    output axi_data_t                                  mem_ie_src_data_o,
    output logic                                       mem_ie_src_valid_o,
    output logic          [            SRC_BANK_W-1:0] mem_ie_src_bank_o,
    input  logic                                       ie_mem_src_done_i,
    // source banks, motion estimation
    input  logic                                       fctl_mem_me_en_i,
    input  logic          [SRC_BANK_W+SRC_WADDR_W-1:0] me_mem_src_addr_i,
    input  logic                                       me_mem_src_en_i,
    output axi_data_t                                  mem_me_src_data_o,
    output logic                                       mem_me_src_valid_o,
    output logic          [            SRC_BANK_W-1:0] mem_me_src_bank_o,
    input  logic                                       me_mem_src_done_i,
    // source banks, M consumer
    input  logic          [SRC_BANK_W+SRC_WADDR_W-1:0] md_mem_src_addr_i,
    input  logic                                       md_mem_src_en_i,
    output axi_data_t                                  mem_md_src_data_o,
    output logic                                       mem_md_src_valid_o,
    output logic          [            SRC_BANK_W-1:0] mem_md_src_bank_o,
    input  logic                                       md_mem_src_done_i,
    // recon words from the loop filter
    input  logic                                       lf_mem_rec_valid_i,
    output logic                                       mem_lf_rec_ready_o,
    input  wv_rec_word_t                               lf_mem_rec_i,
    // winlast read
    input  logic                                       winlast_mem_rd_cmd_valid_i,
    output logic                                       mem_winlast_rd_cmd_ready_o,
    input  wv_dma_cmd_t                                winlast_mem_rd_cmd_i,
    output logic                                       mem_winlast_rd_valid_o,
    input  logic                                       winlast_mem_rd_ready_i,
    output wv_dma_rdata_t                              mem_winlast_rd_data_o,
    // wingolden read
    input  logic                                       wingolden_mem_rd_cmd_valid_i,
    output logic                                       mem_wingolden_rd_cmd_ready_o,
    input  wv_dma_cmd_t                                wingolden_mem_rd_cmd_i,
    output logic                                       mem_wingolden_rd_valid_o,
    input  logic                                       wingolden_mem_rd_ready_i,
    output wv_dma_rdata_t                              mem_wingolden_rd_data_o,
    // winaltref read
    input  logic                                       winaltref_mem_rd_cmd_valid_i,
    output logic                                       mem_winaltref_rd_cmd_ready_o,
    input  wv_dma_cmd_t                                winaltref_mem_rd_cmd_i,
    output logic                                       mem_winaltref_rd_valid_o,
    input  logic                                       winaltref_mem_rd_ready_i,
    output wv_dma_rdata_t                              mem_winaltref_rd_data_o,
    // mvf read
    input  logic                                       mvf_mem_rd_cmd_valid_i,
    output logic                                       mem_mvf_rd_cmd_ready_o,
    input  wv_dma_cmd_t                                mvf_mem_rd_cmd_i,
    output logic                                       mem_mvf_rd_valid_o,
    input  logic                                       mvf_mem_rd_ready_i,
    output wv_dma_rdata_t                              mem_mvf_rd_data_o,
    // sym read
    input  logic                                       sym_mem_rd_cmd_valid_i,
    output logic                                       mem_sym_rd_cmd_ready_o,
    input  wv_dma_cmd_t                                sym_mem_rd_cmd_i,
    output logic                                       mem_sym_rd_valid_o,
    input  logic                                       sym_mem_rd_ready_i,
    output wv_dma_rdata_t                              mem_sym_rd_data_o,
    // stg read
    input  logic                                       stg_mem_rd_cmd_valid_i,
    output logic                                       mem_stg_rd_cmd_ready_o,
    input  wv_dma_cmd_t                                stg_mem_rd_cmd_i,
    output logic                                       mem_stg_rd_valid_o,
    input  logic                                       stg_mem_rd_ready_i,
    output wv_dma_rdata_t                              mem_stg_rd_data_o,
    // mvf write
    input  logic                                       mvf_mem_wr_cmd_valid_i,
    output logic                                       mem_mvf_wr_cmd_ready_o,
    input  wv_dma_cmd_t                                mvf_mem_wr_cmd_i,
    input  logic                                       mvf_mem_wr_valid_i,
    output logic                                       mem_mvf_wr_ready_o,
    input  wv_dma_wdata_t                              mvf_mem_wr_data_i,
    output logic                                       mem_mvf_wr_idle_o,
    // sym write
    input  logic                                       sym_mem_wr_cmd_valid_i,
    output logic                                       mem_sym_wr_cmd_ready_o,
    input  wv_dma_cmd_t                                sym_mem_wr_cmd_i,
    input  logic                                       sym_mem_wr_valid_i,
    output logic                                       mem_sym_wr_ready_o,
    input  wv_dma_wdata_t                              sym_mem_wr_data_i,
    output logic                                       mem_sym_wr_idle_o,
    // stg write
    input  logic                                       stg_mem_wr_cmd_valid_i,
    output logic                                       mem_stg_wr_cmd_ready_o,
    input  wv_dma_cmd_t                                stg_mem_wr_cmd_i,
    input  logic                                       stg_mem_wr_valid_i,
    output logic                                       mem_stg_wr_ready_o,
    input  wv_dma_wdata_t                              stg_mem_wr_data_i,
    output logic                                       mem_stg_wr_idle_o,
    // bs write
    input  logic                                       bs_mem_wr_cmd_valid_i,
    output logic                                       mem_bs_wr_cmd_ready_o,
    input  wv_dma_cmd_t                                bs_mem_wr_cmd_i,
    input  logic                                       bs_mem_wr_valid_i,
    output logic                                       mem_bs_wr_ready_o,
    input  wv_dma_wdata_t                              bs_mem_wr_data_i,
    output logic                                       mem_bs_wr_idle_o,
    // AXI4 master
    output logic          [              AXI_ID_W-1:0] m_axi_awid,
    output axi_addr_t                                  m_axi_awaddr,
    output logic          [             AXI_LEN_W-1:0] m_axi_awlen,
    output logic          [                       2:0] m_axi_awsize,
    output logic          [                       1:0] m_axi_awburst,
    output logic                                       m_axi_awlock,
    output logic          [                       3:0] m_axi_awcache,
    output logic          [                       2:0] m_axi_awprot,
    output logic                                       m_axi_awvalid,
    input  logic                                       m_axi_awready,
    output axi_data_t                                  m_axi_wdata,
    output axi_strb_t                                  m_axi_wstrb,
    output logic                                       m_axi_wlast,
    output logic                                       m_axi_wvalid,
    input  logic                                       m_axi_wready,
    input  logic          [              AXI_ID_W-1:0] m_axi_bid,
    input  logic          [                       1:0] m_axi_bresp,
    input  logic                                       m_axi_bvalid,
    output logic                                       m_axi_bready,
    output logic          [              AXI_ID_W-1:0] m_axi_arid,
    output axi_addr_t                                  m_axi_araddr,
    output logic          [             AXI_LEN_W-1:0] m_axi_arlen,
    output logic          [                       2:0] m_axi_arsize,
    output logic          [                       1:0] m_axi_arburst,
    output logic                                       m_axi_arlock,
    output logic          [                       3:0] m_axi_arcache,
    output logic          [                       2:0] m_axi_arprot,
    output logic                                       m_axi_arvalid,
    input  logic                                       m_axi_arready,
    input  logic          [              AXI_ID_W-1:0] m_axi_rid,
    input  axi_data_t                                  m_axi_rdata,
    input  logic          [                       1:0] m_axi_rresp,
    input  logic                                       m_axi_rlast,
    input  logic                                       m_axi_rvalid,
    output logic                                       m_axi_rready
);

  // ===========================================================================
  // Client arrays, indexed by AXI ID
  // ===========================================================================
  logic          [RD_CLIENTS-1:0] rd_cmd_valid;
  logic          [RD_CLIENTS-1:0] rd_cmd_ready;
  wv_dma_cmd_t   [RD_CLIENTS-1:0] rd_cmd;
  logic          [RD_CLIENTS-1:0] rd_data_valid;
  logic          [RD_CLIENTS-1:0] rd_data_ready;
  wv_dma_rdata_t [RD_CLIENTS-1:0] rd_data;
  logic          [RD_CLIENTS-1:0] rd_idle;
  logic          [RD_CLIENTS-1:0] rd_burst_valid;
  wv_mem_burst_t [RD_CLIENTS-1:0] rd_burst;
  logic          [RD_CLIENTS-1:0] rd_burst_take;
  logic          [RD_CLIENTS-1:0] rd_beat_valid;
  axi_data_t                      rd_beat_data;
  logic                           rd_beat_last;

  logic          [WR_CLIENTS-1:0] wr_cmd_valid;
  logic          [WR_CLIENTS-1:0] wr_cmd_ready;
  wv_dma_cmd_t   [WR_CLIENTS-1:0] wr_cmd;
  logic          [WR_CLIENTS-1:0] wr_data_valid;
  logic          [WR_CLIENTS-1:0] wr_data_ready;
  wv_dma_wdata_t [WR_CLIENTS-1:0] wr_data;
  logic          [WR_CLIENTS-1:0] wr_idle;
  logic          [WR_CLIENTS-1:0] wr_burst_valid;
  wv_mem_burst_t [WR_CLIENTS-1:0] wr_burst;
  logic          [WR_CLIENTS-1:0] wr_burst_take;
  logic          [WR_CLIENTS-1:0] wr_beat_valid;
  wv_mem_wbeat_t [WR_CLIENTS-1:0] wr_beat;
  logic          [WR_CLIENTS-1:0] wr_beat_take;
  logic          [WR_CLIENTS-1:0] wr_resp;

  // High from a stop until the last response has arrived, and in the first
  // cycle after reset. Every client part stays cleared while it is high.
  logic                           stopping;
  logic                           wbuf_clear;
  logic                           axi_idle;
  logic                           src_idle;
  logic                           rec_idle;

  assign rd_cmd_valid[int'(RID_WIN_LAST)]    = winlast_mem_rd_cmd_valid_i;
  assign rd_cmd[int'(RID_WIN_LAST)]          = winlast_mem_rd_cmd_i;
  assign rd_data_ready[int'(RID_WIN_LAST)]   = winlast_mem_rd_ready_i;
  assign mem_winlast_rd_cmd_ready_o          = rd_cmd_ready[int'(RID_WIN_LAST)];
  assign mem_winlast_rd_valid_o              = rd_data_valid[int'(RID_WIN_LAST)];
  assign mem_winlast_rd_data_o               = rd_data[int'(RID_WIN_LAST)];

  assign rd_cmd_valid[int'(RID_WIN_GOLDEN)]  = wingolden_mem_rd_cmd_valid_i;
  assign rd_cmd[int'(RID_WIN_GOLDEN)]        = wingolden_mem_rd_cmd_i;
  assign rd_data_ready[int'(RID_WIN_GOLDEN)] = wingolden_mem_rd_ready_i;
  assign mem_wingolden_rd_cmd_ready_o        = rd_cmd_ready[int'(RID_WIN_GOLDEN)];
  assign mem_wingolden_rd_valid_o            = rd_data_valid[int'(RID_WIN_GOLDEN)];
  assign mem_wingolden_rd_data_o             = rd_data[int'(RID_WIN_GOLDEN)];

  assign rd_cmd_valid[int'(RID_WIN_ALTREF)]  = winaltref_mem_rd_cmd_valid_i;
  assign rd_cmd[int'(RID_WIN_ALTREF)]        = winaltref_mem_rd_cmd_i;
  assign rd_data_ready[int'(RID_WIN_ALTREF)] = winaltref_mem_rd_ready_i;
  assign mem_winaltref_rd_cmd_ready_o        = rd_cmd_ready[int'(RID_WIN_ALTREF)];
  assign mem_winaltref_rd_valid_o            = rd_data_valid[int'(RID_WIN_ALTREF)];
  assign mem_winaltref_rd_data_o             = rd_data[int'(RID_WIN_ALTREF)];

  assign rd_cmd_valid[int'(RID_MVF)]         = mvf_mem_rd_cmd_valid_i;
  assign rd_cmd[int'(RID_MVF)]               = mvf_mem_rd_cmd_i;
  assign rd_data_ready[int'(RID_MVF)]        = mvf_mem_rd_ready_i;
  assign mem_mvf_rd_cmd_ready_o              = rd_cmd_ready[int'(RID_MVF)];
  assign mem_mvf_rd_valid_o                  = rd_data_valid[int'(RID_MVF)];
  assign mem_mvf_rd_data_o                   = rd_data[int'(RID_MVF)];

  assign rd_cmd_valid[int'(RID_SYM)]         = sym_mem_rd_cmd_valid_i;
  assign rd_cmd[int'(RID_SYM)]               = sym_mem_rd_cmd_i;
  assign rd_data_ready[int'(RID_SYM)]        = sym_mem_rd_ready_i;
  assign mem_sym_rd_cmd_ready_o              = rd_cmd_ready[int'(RID_SYM)];
  assign mem_sym_rd_valid_o                  = rd_data_valid[int'(RID_SYM)];
  assign mem_sym_rd_data_o                   = rd_data[int'(RID_SYM)];

  assign rd_cmd_valid[int'(RID_STG)]         = stg_mem_rd_cmd_valid_i;
  assign rd_cmd[int'(RID_STG)]               = stg_mem_rd_cmd_i;
  assign rd_data_ready[int'(RID_STG)]        = stg_mem_rd_ready_i;
  assign mem_stg_rd_cmd_ready_o              = rd_cmd_ready[int'(RID_STG)];
  assign mem_stg_rd_valid_o                  = rd_data_valid[int'(RID_STG)];
  assign mem_stg_rd_data_o                   = rd_data[int'(RID_STG)];

  assign wr_cmd_valid[int'(WID_MVF)]         = mvf_mem_wr_cmd_valid_i;
  assign wr_cmd[int'(WID_MVF)]               = mvf_mem_wr_cmd_i;
  assign wr_data_valid[int'(WID_MVF)]        = mvf_mem_wr_valid_i;
  assign wr_data[int'(WID_MVF)]              = mvf_mem_wr_data_i;
  assign mem_mvf_wr_cmd_ready_o              = wr_cmd_ready[int'(WID_MVF)];
  assign mem_mvf_wr_ready_o                  = wr_data_ready[int'(WID_MVF)];
  assign mem_mvf_wr_idle_o                   = wr_idle[int'(WID_MVF)];

  assign wr_cmd_valid[int'(WID_SYM)]         = sym_mem_wr_cmd_valid_i;
  assign wr_cmd[int'(WID_SYM)]               = sym_mem_wr_cmd_i;
  assign wr_data_valid[int'(WID_SYM)]        = sym_mem_wr_valid_i;
  assign wr_data[int'(WID_SYM)]              = sym_mem_wr_data_i;
  assign mem_sym_wr_cmd_ready_o              = wr_cmd_ready[int'(WID_SYM)];
  assign mem_sym_wr_ready_o                  = wr_data_ready[int'(WID_SYM)];
  assign mem_sym_wr_idle_o                   = wr_idle[int'(WID_SYM)];

  assign wr_cmd_valid[int'(WID_STG)]         = stg_mem_wr_cmd_valid_i;
  assign wr_cmd[int'(WID_STG)]               = stg_mem_wr_cmd_i;
  assign wr_data_valid[int'(WID_STG)]        = stg_mem_wr_valid_i;
  assign wr_data[int'(WID_STG)]              = stg_mem_wr_data_i;
  assign mem_stg_wr_cmd_ready_o              = wr_cmd_ready[int'(WID_STG)];
  assign mem_stg_wr_ready_o                  = wr_data_ready[int'(WID_STG)];
  assign mem_stg_wr_idle_o                   = wr_idle[int'(WID_STG)];

  assign wr_cmd_valid[int'(WID_BS)]          = bs_mem_wr_cmd_valid_i;
  assign wr_cmd[int'(WID_BS)]                = bs_mem_wr_cmd_i;
  assign wr_data_valid[int'(WID_BS)]         = bs_mem_wr_valid_i;
  assign wr_data[int'(WID_BS)]               = bs_mem_wr_data_i;
  assign mem_bs_wr_cmd_ready_o               = wr_cmd_ready[int'(WID_BS)];
  assign mem_bs_wr_ready_o                   = wr_data_ready[int'(WID_BS)];
  assign mem_bs_wr_idle_o                    = wr_idle[int'(WID_BS)];


  // ===========================================================================
  // Read channels
  // ===========================================================================
  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_rd
    wv_mem_rd_chan u_chan (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (stopping),
        .cmd_valid_i  (rd_cmd_valid[client]),
        .cmd_ready_o  (rd_cmd_ready[client]),
        .cmd_i        (rd_cmd[client]),
        .data_valid_o (rd_data_valid[client]),
        .data_ready_i (rd_data_ready[client]),
        .data_o       (rd_data[client]),
        .idle_o       (rd_idle[client]),
        .burst_valid_o(rd_burst_valid[client]),
        .burst_o      (rd_burst[client]),
        .burst_take_i (rd_burst_take[client]),
        .beat_valid_i (rd_beat_valid[client]),
        .beat_data_i  (rd_beat_data),
        .beat_last_i  (rd_beat_last)
    );
  end

  // ===========================================================================
  // Write channels
  // ===========================================================================
  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_wr
    wv_mem_wr_chan u_chan (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .stop_i        (stopping),
        .buffer_clear_i(wbuf_clear),
        .cmd_valid_i   (wr_cmd_valid[client]),
        .cmd_ready_o   (wr_cmd_ready[client]),
        .cmd_i         (wr_cmd[client]),
        .data_valid_i  (wr_data_valid[client]),
        .data_ready_o  (wr_data_ready[client]),
        .data_i        (wr_data[client]),
        .idle_o        (wr_idle[client]),
        .burst_valid_o (wr_burst_valid[client]),
        .burst_o       (wr_burst[client]),
        .burst_take_i  (wr_burst_take[client]),
        .beat_valid_o  (wr_beat_valid[client]),
        .beat_o        (wr_beat[client]),
        .beat_take_i   (wr_beat_take[client]),
        .resp_i        (wr_resp[client])
    );
  end

  // ===========================================================================
  // AXI master
  // ===========================================================================
  wv_mem_axi u_axi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stop_i          (fctl_mem_stop_i),
      .stopping_o      (stopping),
      .wbuf_clear_o    (wbuf_clear),
      .idle_o          (axi_idle),
      .rd_burst_valid_i(rd_burst_valid),
      .rd_burst_i      (rd_burst),
      .rd_burst_take_o (rd_burst_take),
      .rd_beat_valid_o (rd_beat_valid),
      .rd_beat_data_o  (rd_beat_data),
      .rd_beat_last_o  (rd_beat_last),
      .wr_burst_valid_i(wr_burst_valid),
      .wr_burst_i      (wr_burst),
      .wr_burst_take_o (wr_burst_take),
      .wr_beat_valid_i (wr_beat_valid),
      .wr_beat_i       (wr_beat),
      .wr_beat_take_o  (wr_beat_take),
      .wr_resp_o       (wr_resp),
      .rd_err_o        (mem_fctl_rd_err_o),
      .wr_err_o        (mem_fctl_wr_err_o),
      .err_id_o        (mem_fctl_err_id_o),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  // ===========================================================================
  // Source fetch and banks
  // ===========================================================================
  logic                        bank_ready;
  logic                        bank_we;
  logic      [SRC_WADDR_W-1:0] bank_addr;
  axi_data_t                   bank_data;
  logic                        bank_done;

  wv_mem_src_fetch u_src_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stop_i      (stopping),
      .start_i     (fctl_mem_pipe_start_i),
      .cfg_i       (fctl_mem_enc_cfg_i),
      .cmd_valid_o (rd_cmd_valid[int'(RID_SRC)]),
      .cmd_ready_i (rd_cmd_ready[int'(RID_SRC)]),
      .cmd_o       (rd_cmd[int'(RID_SRC)]),
      .data_valid_i(rd_data_valid[int'(RID_SRC)]),
      .data_ready_o(rd_data_ready[int'(RID_SRC)]),
      .data_i      (rd_data[int'(RID_SRC)]),
      .bank_ready_i(bank_ready),
      .bank_we_o   (bank_we),
      .bank_addr_o (bank_addr),
      .bank_data_o (bank_data),
      .bank_done_o (bank_done),
      .done_o      (mem_fctl_done_o),
      .idle_o      (src_idle)
  );

  wv_mem_srcbuf u_srcbuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (stopping),
      .prod_ready_o      (bank_ready),
      .prod_we_i         (bank_we),
      .prod_addr_i       (bank_addr),
      .prod_data_i       (bank_data),
      .prod_done_i       (bank_done),
      .ie_mem_src_addr_i (ie_mem_src_addr_i),
      .ie_mem_src_en_i   (ie_mem_src_en_i),
      .mem_ie_src_data_o (mem_ie_src_data_o),
      .mem_ie_src_valid_o(mem_ie_src_valid_o),
      .mem_ie_src_bank_o (mem_ie_src_bank_o),
      .ie_mem_src_done_i (ie_mem_src_done_i),
      .me_en_i           (fctl_mem_me_en_i),
      .me_mem_src_addr_i (me_mem_src_addr_i),
      .me_mem_src_en_i   (me_mem_src_en_i),
      .mem_me_src_data_o (mem_me_src_data_o),
      .mem_me_src_valid_o(mem_me_src_valid_o),
      .mem_me_src_bank_o (mem_me_src_bank_o),
      .me_mem_src_done_i (me_mem_src_done_i),
      .md_mem_src_addr_i (md_mem_src_addr_i),
      .md_mem_src_en_i   (md_mem_src_en_i),
      .mem_md_src_data_o (mem_md_src_data_o),
      .mem_md_src_valid_o(mem_md_src_valid_o),
      .mem_md_src_bank_o (mem_md_src_bank_o),
      .md_mem_src_done_i (md_mem_src_done_i)
  );

  // ===========================================================================
  // Recon write
  // ===========================================================================
  wv_mem_rec_pack u_rec_pack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stop_i            (stopping),
      .start_i           (fctl_mem_pipe_start_i),
      .cfg_i             (fctl_mem_enc_cfg_i),
      .lf_mem_rec_valid_i(lf_mem_rec_valid_i),
      .mem_lf_rec_ready_o(mem_lf_rec_ready_o),
      .lf_mem_rec_i      (lf_mem_rec_i),
      .cmd_valid_o       (wr_cmd_valid[int'(WID_RECON)]),
      .cmd_ready_i       (wr_cmd_ready[int'(WID_RECON)]),
      .cmd_o             (wr_cmd[int'(WID_RECON)]),
      .data_valid_o      (wr_data_valid[int'(WID_RECON)]),
      .data_ready_i      (wr_data_ready[int'(WID_RECON)]),
      .data_o            (wr_data[int'(WID_RECON)]),
      .idle_o            (rec_idle)
  );

  // ===========================================================================
  // Idle flags
  // ===========================================================================
  assign mem_fctl_idle_o = axi_idle && (&rd_idle) && (&wr_idle) && src_idle && rec_idle;
  assign mem_fctl_enc_wr_idle_o = rec_idle && wr_idle[int'(WID_RECON)] && wr_idle[int'(WID_MVF)] &&
      wr_idle[int'(WID_SYM)];
  assign mem_fctl_wr_wr_idle_o = wr_idle[int'(WID_STG)] && wr_idle[int'(WID_BS)];

endmodule : wv_mem
