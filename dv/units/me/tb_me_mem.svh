// =============================================================================
// tb_me_mem.svh : memory engine and AXI memory for the motion testbenches
// =============================================================================

  logic      [ AXI_ID_W-1:0] axi_awid;
  axi_addr_t                 axi_awaddr;
  logic      [AXI_LEN_W-1:0] axi_awlen;
  logic      [          2:0] axi_awsize;
  logic      [          1:0] axi_awburst;
  logic                      axi_awlock;
  logic      [          3:0] axi_awcache;
  logic      [          2:0] axi_awprot;
  logic                      axi_awvalid;
  logic                      axi_awready;
  axi_data_t                 axi_wdata;
  axi_strb_t                 axi_wstrb;
  logic                      axi_wlast;
  logic                      axi_wvalid;
  logic                      axi_wready;
  logic      [ AXI_ID_W-1:0] axi_bid;
  logic      [          1:0] axi_bresp;
  logic                      axi_bvalid;
  logic                      axi_bready;
  logic      [ AXI_ID_W-1:0] axi_arid;
  axi_addr_t                 axi_araddr;
  logic      [AXI_LEN_W-1:0] axi_arlen;
  logic      [          2:0] axi_arsize;
  logic      [          1:0] axi_arburst;
  logic                      axi_arlock;
  logic      [          3:0] axi_arcache;
  logic      [          2:0] axi_arprot;
  logic                      axi_arvalid;
  logic                      axi_arready;
  logic      [ AXI_ID_W-1:0] axi_rid;
  axi_data_t                 axi_rdata;
  logic      [          1:0] axi_rresp;
  logic                      axi_rlast;
  logic                      axi_rvalid;
  logic                      axi_rready;

  logic                      rd_cmd_valid   [RD_CLIENTS];
  logic                      rd_cmd_ready   [RD_CLIENTS];
  wv_dma_cmd_t               rd_cmd         [RD_CLIENTS];
  logic                      rd_valid       [RD_CLIENTS];
  logic                      rd_ready       [RD_CLIENTS];
  wv_dma_rdata_t             rd_data        [RD_CLIENTS];

  logic                      mem_stop;
  logic                      mem_start;
  wv_frame_cfg_t             cfg;
  logic                      src_done;
  logic                      mem_idle;
  logic [SRC_BANK_W+SRC_WADDR_W-1:0] e_src_addr;
  logic                      e_src_en;
  axi_data_t                 e_src_data;
  logic                      e_src_valid;
  logic [SRC_BANK_W-1:0]     e_src_bank;
  logic                      e_src_done;
  logic                      i_src_valid;
  logic                      i_src_done;
  logic [SRC_BANK_W+SRC_WADDR_W-1:0] m_src_addr;
  logic                      m_src_en;
  axi_data_t                 m_src_data;
  logic                      m_src_valid;
  logic [SRC_BANK_W-1:0]     m_src_bank;
  logic                      m_src_done;
  wv_rec_word_t              rec_word;
  wv_dma_cmd_t               no_cmd;
  wv_dma_wdata_t             no_wdata;

  assign rec_word = '0;
  assign no_cmd   = '0;
  assign no_wdata = '0;

  wv_mem u_mem (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .fctl_mem_stop_i             (mem_stop),
      .fctl_mem_pipe_start_i       (mem_start),
      .fctl_mem_enc_cfg_i          (cfg),
      .mem_fctl_done_o             (src_done),
      .mem_fctl_idle_o             (mem_idle),
      .mem_fctl_enc_wr_idle_o      (),
      .mem_fctl_wr_wr_idle_o       (),
      .mem_fctl_rd_err_o           (),
      .mem_fctl_wr_err_o           (),
      .mem_fctl_err_id_o           (),
      .ie_mem_src_addr_i           ('0),
      .ie_mem_src_en_i             (1'b0),
      .mem_ie_src_data_o           (),
      .mem_ie_src_valid_o          (i_src_valid),
      .mem_ie_src_bank_o           (),
      .ie_mem_src_done_i           (i_src_done),
      .fctl_mem_me_en_i            (1'b1),
      .me_mem_src_addr_i           (e_src_addr),
      .me_mem_src_en_i             (e_src_en),
      .mem_me_src_data_o           (e_src_data),
      .mem_me_src_valid_o          (e_src_valid),
      .mem_me_src_bank_o           (e_src_bank),
      .me_mem_src_done_i           (e_src_done),
      .md_mem_src_addr_i           (m_src_addr),
      .md_mem_src_en_i             (m_src_en),
      .mem_md_src_data_o           (m_src_data),
      .mem_md_src_valid_o          (m_src_valid),
      .mem_md_src_bank_o           (m_src_bank),
      .md_mem_src_done_i           (m_src_done),
      .lf_mem_rec_valid_i          (1'b0),
      .mem_lf_rec_ready_o          (),
      .lf_mem_rec_i                (rec_word),
      .winlast_mem_rd_cmd_valid_i  (rd_cmd_valid[RID_WIN_LAST]),
      .mem_winlast_rd_cmd_ready_o  (rd_cmd_ready[RID_WIN_LAST]),
      .winlast_mem_rd_cmd_i        (rd_cmd[RID_WIN_LAST]),
      .mem_winlast_rd_valid_o      (rd_valid[RID_WIN_LAST]),
      .winlast_mem_rd_ready_i      (rd_ready[RID_WIN_LAST]),
      .mem_winlast_rd_data_o       (rd_data[RID_WIN_LAST]),
      .wingolden_mem_rd_cmd_valid_i(rd_cmd_valid[RID_WIN_GOLDEN]),
      .mem_wingolden_rd_cmd_ready_o(rd_cmd_ready[RID_WIN_GOLDEN]),
      .wingolden_mem_rd_cmd_i      (rd_cmd[RID_WIN_GOLDEN]),
      .mem_wingolden_rd_valid_o    (rd_valid[RID_WIN_GOLDEN]),
      .wingolden_mem_rd_ready_i    (rd_ready[RID_WIN_GOLDEN]),
      .mem_wingolden_rd_data_o     (rd_data[RID_WIN_GOLDEN]),
      .winaltref_mem_rd_cmd_valid_i(rd_cmd_valid[RID_WIN_ALTREF]),
      .mem_winaltref_rd_cmd_ready_o(rd_cmd_ready[RID_WIN_ALTREF]),
      .winaltref_mem_rd_cmd_i      (rd_cmd[RID_WIN_ALTREF]),
      .mem_winaltref_rd_valid_o    (rd_valid[RID_WIN_ALTREF]),
      .winaltref_mem_rd_ready_i    (rd_ready[RID_WIN_ALTREF]),
      .mem_winaltref_rd_data_o     (rd_data[RID_WIN_ALTREF]),
      .mvf_mem_rd_cmd_valid_i      (rd_cmd_valid[RID_MVF]),
      .mem_mvf_rd_cmd_ready_o      (rd_cmd_ready[RID_MVF]),
      .mvf_mem_rd_cmd_i            (rd_cmd[RID_MVF]),
      .mem_mvf_rd_valid_o          (rd_valid[RID_MVF]),
      .mvf_mem_rd_ready_i          (rd_ready[RID_MVF]),
      .mem_mvf_rd_data_o           (rd_data[RID_MVF]),
      .sym_mem_rd_cmd_valid_i      (1'b0),
      .mem_sym_rd_cmd_ready_o      (),
      .sym_mem_rd_cmd_i            (no_cmd),
      .mem_sym_rd_valid_o          (),
      .sym_mem_rd_ready_i          (1'b1),
      .mem_sym_rd_data_o           (),
      .stg_mem_rd_cmd_valid_i      (1'b0),
      .mem_stg_rd_cmd_ready_o      (),
      .stg_mem_rd_cmd_i            (no_cmd),
      .mem_stg_rd_valid_o          (),
      .stg_mem_rd_ready_i          (1'b1),
      .mem_stg_rd_data_o           (),
      .mvf_mem_wr_cmd_valid_i      (1'b0),
      .mem_mvf_wr_cmd_ready_o      (),
      .mvf_mem_wr_cmd_i            (no_cmd),
      .mvf_mem_wr_valid_i          (1'b0),
      .mem_mvf_wr_ready_o          (),
      .mvf_mem_wr_data_i           (no_wdata),
      .mem_mvf_wr_idle_o           (),
      .sym_mem_wr_cmd_valid_i      (1'b0),
      .mem_sym_wr_cmd_ready_o      (),
      .sym_mem_wr_cmd_i            (no_cmd),
      .sym_mem_wr_valid_i          (1'b0),
      .mem_sym_wr_ready_o          (),
      .sym_mem_wr_data_i           (no_wdata),
      .mem_sym_wr_idle_o           (),
      .stg_mem_wr_cmd_valid_i      (1'b0),
      .mem_stg_wr_cmd_ready_o      (),
      .stg_mem_wr_cmd_i            (no_cmd),
      .stg_mem_wr_valid_i          (1'b0),
      .mem_stg_wr_ready_o          (),
      .stg_mem_wr_data_i           (no_wdata),
      .mem_stg_wr_idle_o           (),
      .bs_mem_wr_cmd_valid_i       (1'b0),
      .mem_bs_wr_cmd_ready_o       (),
      .bs_mem_wr_cmd_i             (no_cmd),
      .bs_mem_wr_valid_i           (1'b0),
      .mem_bs_wr_ready_o           (),
      .bs_mem_wr_data_i            (no_wdata),
      .mem_bs_wr_idle_o            (),
      .m_axi_awid                  (axi_awid),
      .m_axi_awaddr                (axi_awaddr),
      .m_axi_awlen                 (axi_awlen),
      .m_axi_awsize                (axi_awsize),
      .m_axi_awburst               (axi_awburst),
      .m_axi_awlock                (axi_awlock),
      .m_axi_awcache               (axi_awcache),
      .m_axi_awprot                (axi_awprot),
      .m_axi_awvalid               (axi_awvalid),
      .m_axi_awready               (axi_awready),
      .m_axi_wdata                 (axi_wdata),
      .m_axi_wstrb                 (axi_wstrb),
      .m_axi_wlast                 (axi_wlast),
      .m_axi_wvalid                (axi_wvalid),
      .m_axi_wready                (axi_wready),
      .m_axi_bid                   (axi_bid),
      .m_axi_bresp                 (axi_bresp),
      .m_axi_bvalid                (axi_bvalid),
      .m_axi_bready                (axi_bready),
      .m_axi_arid                  (axi_arid),
      .m_axi_araddr                (axi_araddr),
      .m_axi_arlen                 (axi_arlen),
      .m_axi_arsize                (axi_arsize),
      .m_axi_arburst               (axi_arburst),
      .m_axi_arlock                (axi_arlock),
      .m_axi_arcache               (axi_arcache),
      .m_axi_arprot                (axi_arprot),
      .m_axi_arvalid               (axi_arvalid),
      .m_axi_arready               (axi_arready),
      .m_axi_rid                   (axi_rid),
      .m_axi_rdata                 (axi_rdata),
      .m_axi_rresp                 (axi_rresp),
      .m_axi_rlast                 (axi_rlast),
      .m_axi_rvalid                (axi_rvalid),
      .m_axi_rready                (axi_rready)
  );

  wv_axi_mem_model u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (axi_awid),
      .s_axi_awaddr (axi_awaddr),
      .s_axi_awlen  (axi_awlen),
      .s_axi_awsize (axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_awlock (axi_awlock),
      .s_axi_awcache(axi_awcache),
      .s_axi_awprot (axi_awprot),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_wdata  (axi_wdata),
      .s_axi_wstrb  (axi_wstrb),
      .s_axi_wlast  (axi_wlast),
      .s_axi_wvalid (axi_wvalid),
      .s_axi_wready (axi_wready),
      .s_axi_bid    (axi_bid),
      .s_axi_bresp  (axi_bresp),
      .s_axi_bvalid (axi_bvalid),
      .s_axi_bready (axi_bready),
      .s_axi_arid   (axi_arid),
      .s_axi_araddr (axi_araddr),
      .s_axi_arlen  (axi_arlen),
      .s_axi_arsize (axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_arlock (axi_arlock),
      .s_axi_arcache(axi_arcache),
      .s_axi_arprot (axi_arprot),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_rid    (axi_rid),
      .s_axi_rdata  (axi_rdata),
      .s_axi_rresp  (axi_rresp),
      .s_axi_rlast  (axi_rlast),
      .s_axi_rvalid (axi_rvalid),
      .s_axi_rready (axi_rready)
  );

  // Intra estimation, the first consumer of each source bank, passes it on
  always @(posedge clk) begin
    i_src_done <= i_src_valid && !i_src_done && !mem_stop;
  end
