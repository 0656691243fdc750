// =============================================================================
// wv_reg.sv : AXI4-Lite slave and register file
// =============================================================================

module wv_reg
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
#(
    parameter bit TLAYER_EN = 1'b1,
    parameter bit ROI_EN    = 1'b1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // AXI4-Lite slave
    input  logic           [LITE_ADDR_W-1:0] s_axil_awaddr,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [            2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             s_axil_awvalid,
    output logic                             s_axil_awready,
    input  logic           [LITE_DATA_W-1:0] s_axil_wdata,
    input  logic           [            3:0] s_axil_wstrb,
    input  logic                             s_axil_wvalid,
    output logic                             s_axil_wready,
    output logic           [            1:0] s_axil_bresp,
    output logic                             s_axil_bvalid,
    input  logic                             s_axil_bready,
    // Byte offset bits and protection attributes are ignored on reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [LITE_ADDR_W-1:0] s_axil_araddr,
    input  logic           [            2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             s_axil_arvalid,
    output logic                             s_axil_arready,
    output logic           [LITE_DATA_W-1:0] s_axil_rdata,
    output logic           [            1:0] s_axil_rresp,
    output logic                             s_axil_rvalid,
    input  logic                             s_axil_rready,
    // Register contents
    output wv_desc_t                         reg_cmdq_desc_o,
    output wv_globals_t                      reg_fctl_globals_o,
    output logic                             reg_cmdq_push_o,
    output logic                             reg_cmdq_flush_o,
    output logic                             reg_fctl_abort_o,
    output logic                             reg_fctl_kf_req_o,
    output logic                             reg_fctl_err_clear_o,
    output logic                             reg_stat_pop_o,
    input  logic                             cmdq_reg_busy_i,
    input  wv_status_t                       status_i,
    input  logic                             stat_reg_valid_i,
    input  wv_status_rec_t                   stat_reg_rec_i,
    input  logic           [      IRQ_W-1:0] irq_set_i,
    output logic                             irq_o
);

  localparam int unsigned WORD_ADDR_W = LITE_ADDR_W - 2;
  localparam int unsigned DESC_INDEX_W = $clog2(DESC_WORDS);
  localparam int unsigned GLOBAL_WORDS = 12;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  logic ready_q;
  logic bvalid_q;
  logic rvalid_q;
  logic [LITE_DATA_W-1:0] rdata_q;
  logic write;
  logic read;

  // Readiness comes from a flop that leaves reset one cycle after release, so
  // no channel is ready while reset is asserted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Writes wait while the queue copies a pushed descriptor out of staging
  assign write = ready_q && s_axil_awvalid && s_axil_wvalid && !bvalid_q && !cmdq_reg_busy_i;
  assign read = ready_q && s_axil_arvalid && !rvalid_q;
  assign s_axil_awready = write;
  assign s_axil_wready = write;
  assign s_axil_arready = read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
    end else if (write) begin
      bvalid_q <= 1'b1;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
    end else if (read) begin
      rvalid_q <= 1'b1;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = AXI_RESP_OKAY;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp  = AXI_RESP_OKAY;
  assign s_axil_rdata  = rdata_q;

  // ===========================================================================
  // Write decode
  // ===========================================================================
  logic [ WORD_ADDR_W-1:0] waddr;
  logic [            31:0] wmask;
  logic                    desc_write;
  logic [DESC_INDEX_W-1:0] desc_index;

  assign waddr = s_axil_awaddr[LITE_ADDR_W-1:2];
  assign wmask = {
    {8{s_axil_wstrb[3]}}, {8{s_axil_wstrb[2]}}, {8{s_axil_wstrb[1]}}, {8{s_axil_wstrb[0]}}
  };
  assign desc_write = write && (s_axil_awaddr >= REG_DESC_BASE)
      && (s_axil_awaddr < (REG_DESC_BASE + LITE_ADDR_W'(4 * DESC_WORDS)));
  assign desc_index = DESC_INDEX_W'(waddr - REG_DESC_BASE[LITE_ADDR_W-1:2]);

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Words that a reduced build drops
  function automatic logic word_kept(int unsigned index);
    if (!TLAYER_EN && (index >= DW_LAYER_CTRL) && (index < DW_ROI_CTRL)) begin
      return 1'b0;
    end
    if (!ROI_EN && (index >= DW_ROI_CTRL) && (index < DW_ROI0 + 2 * ROI_MAX)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Descriptor staging
  // ===========================================================================
  wv_desc_t desc_q;

  for (genvar i = 0; i < DESC_WORDS; i++) begin : g_desc
    if (word_kept(i)) begin : g_kept
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          desc_q[i] <= '0;
        end else if (desc_write && (desc_index == DESC_INDEX_W'(i))) begin
          desc_q[i] <= merge(desc_q[i], s_axil_wdata, wmask);
        end
      end
    end else begin : g_dropped
      assign desc_q[i] = '0;
    end
  end

  assign reg_cmdq_desc_o = desc_q;

  // ===========================================================================
  // Global registers
  // ===========================================================================
  logic [GLOBAL_WORDS-1:0][31:0] global_q;
  logic [            31:0]       global_mask;
  logic                          global_write;
  logic [             3:0]       global_index;
  logic [            15:0][31:0] global_words;

  // High address words keep bits 7:0 only
  always_comb begin
    unique case (global_index)
      4'd1, 4'd4, 4'd7, 4'd10: global_mask = 32'h0000_00FF;
      default:                 global_mask = 32'hFFFF_FFFF;
    endcase
  end

  assign global_words = (16 * 32)'(global_q);
  assign global_write = write && (s_axil_awaddr >= REG_RECON_BASE_LO)
      && (s_axil_awaddr <= REG_STG_SIZE);
  assign global_index = 4'(waddr - REG_RECON_BASE_LO[LITE_ADDR_W-1:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_q <= '0;
    end else if (global_write) begin
      global_q[global_index] <=
          merge(global_words[global_index], s_axil_wdata, wmask & global_mask);
    end
  end

  assign reg_fctl_globals_o.recon_base     = {global_q[1][7:0], global_q[0]};
  assign reg_fctl_globals_o.recon_buf_size = global_q[2];
  assign reg_fctl_globals_o.mvf_base       = {global_q[4][7:0], global_q[3]};
  assign reg_fctl_globals_o.mvf_buf_size   = global_q[5];
  assign reg_fctl_globals_o.sym_base       = {global_q[7][7:0], global_q[6]};
  assign reg_fctl_globals_o.sym_half_size  = global_q[8];
  assign reg_fctl_globals_o.stg_base       = {global_q[10][7:0], global_q[9]};
  assign reg_fctl_globals_o.stg_size       = global_q[11];

  // ===========================================================================
  // Commands
  // ===========================================================================
  logic       cmd_write;
  logic [5:0] cmd_q;

  assign cmd_write = write && (s_axil_awaddr == REG_CMD) && s_axil_wstrb[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_write ? s_axil_wdata[5:0] : '0;
    end
  end

  assign reg_cmdq_push_o      = cmd_q[CMD_PUSH];
  assign reg_cmdq_flush_o     = cmd_q[CMD_FLUSH];
  assign reg_fctl_abort_o     = cmd_q[CMD_ABORT];
  assign reg_fctl_kf_req_o    = cmd_q[CMD_KF_REQ];
  assign reg_fctl_err_clear_o = cmd_q[CMD_ERR_CLEAR];
  assign reg_stat_pop_o       = cmd_q[CMD_STAT_POP];

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_clear;
  logic             irq_q;

  assign irq_clear = (write && (s_axil_awaddr == REG_IRQ_STATUS) && s_axil_wstrb[0])
      ? s_axil_wdata[IRQ_W-1:0] : '0;

  // A cause that is set in the cycle it is cleared stays set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (write && (s_axil_awaddr == REG_IRQ_ENABLE) && s_axil_wstrb[0]) begin
      irq_enable_q <= s_axil_wdata[IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Read mux
  // ===========================================================================
  logic [LITE_DATA_W-1:0]       rdata;
  logic [LITE_ADDR_W-1:0]       raddr;
  logic [            7:0][31:0] stat_words;
  logic [           63:0][31:0] desc_words;

  assign raddr      = {s_axil_araddr[LITE_ADDR_W-1:2], 2'b00};
  assign stat_words = stat_reg_valid_i ? (8 * 32)'(stat_reg_rec_i) : '0;
  assign desc_words = (64 * 32)'(desc_q);

  // Groups are decoded from the high address bits and their words selected by
  // the low bits in parallel, then OR-ed, to keep the port-to-flop path short
  logic sel_desc;
  logic sel_global;
  logic sel_stat;
  logic [LITE_DATA_W-1:0] single_word;

  assign sel_desc = (raddr[LITE_ADDR_W-1:8] == REG_DESC_BASE[LITE_ADDR_W-1:8])
      && (raddr[7:2] < 6'(DESC_WORDS));
  assign sel_global = (raddr[LITE_ADDR_W-1:6] == REG_RECON_BASE_LO[LITE_ADDR_W-1:6])
      && (raddr[5:2] <= REG_STG_SIZE[5:2]);
  assign sel_stat = (raddr[LITE_ADDR_W-1:5] == REG_STAT_WORD0[LITE_ADDR_W-1:5])
      && (raddr[4:2] <= REG_STAT_WORD4[4:2]);

  always_comb begin
    unique case (raddr)
      REG_ID:         single_word = WV_ID_VALUE;
      REG_VERSION:    single_word = WV_VERSION_VALUE;
      REG_STATUS:     single_word = 32'(status_i);
      REG_IRQ_STATUS: single_word = 32'(irq_status_q);
      REG_IRQ_ENABLE: single_word = 32'(irq_enable_q);
      default:        single_word = '0;
    endcase
  end

  assign rdata = ({LITE_DATA_W{sel_desc}} & desc_words[raddr[7:2]])
      | ({LITE_DATA_W{sel_global}} & global_words[raddr[5:2]])
      | ({LITE_DATA_W{sel_stat}} & stat_words[raddr[4:2]])
      | single_word;

  // The data register loads while no response is pending, so its enable does
  // not wait for ARVALID, which arrives late from the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (ready_q && !rvalid_q) begin
      rdata_q <= rdata;
    end
  end

endmodule : wv_reg
