// =============================================================================
// wv_mem_axi.sv : AXI4 master, arbitration and response routing
// =============================================================================

module wv_mem_axi
  import wv_pkg::*;
  import wv_mem_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           stop_i,
    output logic                           stopping_o,
    output logic                           wbuf_clear_o,
    output logic                           idle_o,
    // read channels
    input  logic          [RD_CLIENTS-1:0] rd_burst_valid_i,
    input  wv_mem_burst_t [RD_CLIENTS-1:0] rd_burst_i,
    output logic          [RD_CLIENTS-1:0] rd_burst_take_o,
    output logic          [RD_CLIENTS-1:0] rd_beat_valid_o,
    output axi_data_t                      rd_beat_data_o,
    output logic                           rd_beat_last_o,
    // write channels
    input  logic          [WR_CLIENTS-1:0] wr_burst_valid_i,
    input  wv_mem_burst_t [WR_CLIENTS-1:0] wr_burst_i,
    output logic          [WR_CLIENTS-1:0] wr_burst_take_o,
    input  logic          [WR_CLIENTS-1:0] wr_beat_valid_i,
    input  wv_mem_wbeat_t [WR_CLIENTS-1:0] wr_beat_i,
    output logic          [WR_CLIENTS-1:0] wr_beat_take_o,
    output logic          [WR_CLIENTS-1:0] wr_resp_o,
    // errors
    output logic                           rd_err_o,
    output logic                           wr_err_o,
    output logic          [  AXI_ID_W-1:0] err_id_o,
    // AXI4 master
    output logic          [  AXI_ID_W-1:0] m_axi_awid,
    output axi_addr_t                      m_axi_awaddr,
    output logic          [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic          [           2:0] m_axi_awsize,
    output logic          [           1:0] m_axi_awburst,
    output logic                           m_axi_awlock,
    output logic          [           3:0] m_axi_awcache,
    output logic          [           2:0] m_axi_awprot,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output axi_data_t                      m_axi_wdata,
    output axi_strb_t                      m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    input  logic          [  AXI_ID_W-1:0] m_axi_bid,
    input  logic          [           1:0] m_axi_bresp,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    output logic          [  AXI_ID_W-1:0] m_axi_arid,
    output axi_addr_t                      m_axi_araddr,
    output logic          [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic          [           2:0] m_axi_arsize,
    output logic          [           1:0] m_axi_arburst,
    output logic                           m_axi_arlock,
    output logic          [           3:0] m_axi_arcache,
    output logic          [           2:0] m_axi_arprot,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    input  logic          [  AXI_ID_W-1:0] m_axi_rid,
    input  axi_data_t                      m_axi_rdata,
    input  logic          [           1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready
);

  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_BEAT_BYTES));
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;  // bufferable, modifiable

  logic                stopping_q;
  logic                halt;
  logic                drained;
  logic [RD_OUT_W-1:0] rd_out_q;
  logic [WR_OUT_W-1:0] wr_out_q;
  logic                live_q;

  // ===========================================================================
  // Stop and drain
  // ===========================================================================
  // After a stop nothing new is granted. Bursts already granted complete,
  // their read data are dropped, and the W engine finishes the bursts whose
  // AW it has issued. The first cycle after reset counts as stopping, so no
  // client port is ready while the engine is in reset.
  assign halt = stop_i || stopping_q || !live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopping_q <= 1'b0;
    end else if (stop_i) begin
      stopping_q <= 1'b1;
    end else if (drained) begin
      stopping_q <= 1'b0;
    end
  end

  assign stopping_o = halt;

  // R and B ready stay low in reset and high afterwards
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign m_axi_rready = live_q;
  assign m_axi_bready = live_q;

  // ===========================================================================
  // AR channel
  // ===========================================================================
  logic                           ar_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the final-burst flag stays in the channel
  wv_mem_burst_t                  ar_burst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  AXI_ID_W-1:0] ar_id_q;
  logic                           ar_load;
  logic                           ar_grant;
  logic                           ar_any;
  logic          [  RD_IDX_W-1:0] ar_idx;
  logic          [RD_CLIENTS-1:0] ar_onehot;
  logic          [RD_CLIENTS-1:0] ar_req;
  logic                           rd_room;
  logic                           rd_done;

  assign ar_load  = !ar_valid_q || m_axi_arready;
  assign rd_room  = (rd_out_q < RD_OUT_W'(AXI_MAX_RD_OUT));
  assign ar_req   = rd_burst_valid_i & {RD_CLIENTS{ar_load && rd_room && !halt}};
  assign ar_grant = ar_any;

  wv_mem_rr_arb #(
      .N(RD_CLIENTS)
  ) u_ar_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ar_req),
      .take_i (ar_grant),
      .valid_o(ar_any),
      .gnt_o  (ar_onehot),
      .idx_o  (ar_idx)
  );

  assign rd_burst_take_o = ar_onehot;

  // Selects are AND-OR over the one-hot grant, so no index runs past the array
  wv_mem_burst_t ar_pick;

  always_comb begin
    ar_pick = '0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      ar_pick |= ar_onehot[client] ? rd_burst_i[client] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_burst_q <= '0;
      ar_id_q    <= '0;
    end else if (ar_load) begin
      ar_valid_q <= ar_grant;
      if (ar_grant) begin
        ar_burst_q <= ar_pick;
        ar_id_q    <= AXI_ID_W'(ar_idx);
      end
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid    = ar_id_q;
  assign m_axi_araddr  = ar_burst_q.addr;
  assign m_axi_arlen   = AXI_LEN_W'(ar_burst_q.beats - 1'b1);
  assign m_axi_arsize  = BEAT_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CACHE_NORMAL;
  assign m_axi_arprot  = 3'b000;

  // ===========================================================================
  // R channel
  // ===========================================================================
  logic                     r_valid_q;
  logic      [AXI_ID_W-1:0] r_id_q;
  axi_data_t                r_data_q;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
  logic      [         1:0] r_resp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= '0;
      r_last_q  <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
      if (m_axi_rvalid && m_axi_rready) begin
        r_id_q   <= m_axi_rid;
        r_resp_q <= m_axi_rresp;
        r_last_q <= m_axi_rlast;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_data_q <= m_axi_rdata;
    end
  end

  always_comb begin
    rd_beat_valid_o = '0;
    if (r_valid_q && !halt && (r_id_q < AXI_ID_W'(RD_CLIENTS))) begin
      rd_beat_valid_o[RD_IDX_W'(r_id_q)] = 1'b1;
    end
  end

  assign rd_beat_data_o = r_data_q;
  assign rd_beat_last_o = r_last_q;
  assign rd_done        = r_valid_q && r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
    end else if ((ar_grant && ar_load) != rd_done) begin
      rd_out_q <= rd_done ? rd_out_q - 1'b1 : rd_out_q + 1'b1;
    end
  end

  // ===========================================================================
  // AW channel
  // ===========================================================================
  logic                           aw_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the final-burst flag is not needed for writes
  wv_mem_burst_t                  aw_burst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  AXI_ID_W-1:0] aw_id_q;
  logic                           aw_load;
  logic                           aw_grant;
  logic                           aw_any;
  logic          [  WR_IDX_W-1:0] aw_idx;
  logic          [WR_CLIENTS-1:0] aw_onehot;
  logic          [WR_CLIENTS-1:0] aw_req;
  logic                           wr_room;
  logic                           wr_done;
  logic                           order_ready;

  assign aw_load  = !aw_valid_q || m_axi_awready;
  assign wr_room  = (wr_out_q < WR_OUT_W'(AXI_MAX_WR_OUT));
  assign aw_req   = wr_burst_valid_i & {WR_CLIENTS{aw_load && wr_room && order_ready && !halt}};
  assign aw_grant = aw_any;

  wv_mem_rr_arb #(
      .N(WR_CLIENTS)
  ) u_aw_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (aw_req),
      .take_i (aw_grant),
      .valid_o(aw_any),
      .gnt_o  (aw_onehot),
      .idx_o  (aw_idx)
  );

  assign wr_burst_take_o = aw_onehot;

  wv_mem_burst_t aw_pick;

  always_comb begin
    aw_pick = '0;
    for (int client = 0; client < WR_CLIENTS; client++) begin
      aw_pick |= aw_onehot[client] ? wr_burst_i[client] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_burst_q <= '0;
      aw_id_q    <= '0;
    end else if (aw_load) begin
      aw_valid_q <= aw_grant;
      if (aw_grant) begin
        aw_burst_q <= aw_pick;
        aw_id_q    <= AXI_ID_W'(aw_idx);
      end
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid    = aw_id_q;
  assign m_axi_awaddr  = aw_burst_q.addr;
  assign m_axi_awlen   = AXI_LEN_W'(aw_burst_q.beats - 1'b1);
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_NORMAL;
  assign m_axi_awprot  = 3'b000;

  // ===========================================================================
  // W channel
  // ===========================================================================
  // W bursts follow AW grant order. While AWREADY is low, W can send the whole
  // burst of the waiting AW ahead of it, and nothing of a later burst.
  wv_mem_worder_t                     order_head;
  wv_mem_worder_t                     order_push;
  logic                               order_valid;
  logic                               order_pop;
  logic           [BURST_BEATS_W-1:0] w_count_q;
  logic                               w_valid_q;
  logic                               w_last_q;
  wv_mem_wbeat_t                      w_beat_q;
  logic                               w_load;
  logic                               w_take;
  logic                               w_final;

  assign order_push = '{client: aw_idx, beats: aw_pick.beats};

  wv_fifo #(
      .WIDTH($bits(wv_mem_worder_t)),
      .DEPTH(AXI_MAX_WR_OUT)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(aw_grant),
      .push_ready_o(order_ready),
      .push_data_i (order_push),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_head),
      /* verilator lint_off PINCONNECTEMPTY */  // level not needed here
      .level_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic          head_valid;
  wv_mem_wbeat_t head_beat;

  always_comb begin
    head_valid = 1'b0;
    head_beat  = '0;
    for (int client = 0; client < WR_CLIENTS; client++) begin
      if (order_head.client == WR_IDX_W'(client)) begin
        head_valid = wr_beat_valid_i[client];
        head_beat  = wr_beat_i[client];
      end
    end
  end

  assign w_load    = !w_valid_q || m_axi_wready;
  assign w_take    = w_load && order_valid && head_valid;
  assign w_final   = (w_count_q == order_head.beats - 1'b1);
  assign order_pop = w_take && w_final;

  always_comb begin
    wr_beat_take_o = '0;
    for (int client = 0; client < WR_CLIENTS; client++) begin
      wr_beat_take_o[client] = w_take && (order_head.client == WR_IDX_W'(client));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_count_q <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= w_take;
        w_last_q  <= w_final;
      end
      if (w_take) begin
        w_count_q <= w_final ? '0 : w_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      w_beat_q <= head_beat;
    end
  end

  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata  = w_beat_q.data;
  assign m_axi_wstrb  = w_beat_q.strb;
  assign m_axi_wlast  = w_last_q;

  // ===========================================================================
  // B channel
  // ===========================================================================
  logic                b_valid_q;
  logic [AXI_ID_W-1:0] b_id_q;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
  logic [         1:0] b_resp_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= '0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
      if (m_axi_bvalid && m_axi_bready) begin
        b_id_q   <= m_axi_bid;
        b_resp_q <= m_axi_bresp;
      end
    end
  end

  always_comb begin
    wr_resp_o = '0;
    if (b_valid_q && (b_id_q < AXI_ID_W'(WR_CLIENTS))) begin
      wr_resp_o[WR_IDX_W'(b_id_q)] = 1'b1;
    end
  end

  assign wr_done = b_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_out_q <= '0;
    end else if ((aw_grant && aw_load) != wr_done) begin
      wr_out_q <= wr_done ? wr_out_q - 1'b1 : wr_out_q + 1'b1;
    end
  end

  // ===========================================================================
  // Errors
  // ===========================================================================
  // When R and B fail in one cycle both pulses rise and the read ID is given.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_o <= 1'b0;
      wr_err_o <= 1'b0;
      err_id_o <= '0;
    end else begin
      rd_err_o <= r_valid_q && r_resp_q[1];
      wr_err_o <= b_valid_q && b_resp_q[1];
      if (r_valid_q && r_resp_q[1]) begin
        err_id_o <= r_id_q;
      end else if (b_valid_q && b_resp_q[1]) begin
        err_id_o <= b_id_q;
      end
    end
  end

  // ===========================================================================
  // Idle
  // ===========================================================================
  assign drained = (rd_out_q == '0) && (wr_out_q == '0) && !ar_valid_q && !aw_valid_q &&
      !order_valid && !w_valid_q && !r_valid_q && !b_valid_q;
  assign wbuf_clear_o = halt && !order_valid && !w_valid_q;
  assign idle_o = drained && !halt;

endmodule : wv_mem_axi
