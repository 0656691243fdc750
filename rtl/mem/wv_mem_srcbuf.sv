// =============================================================================
// wv_mem_srcbuf.sv : three source banks and their handshake
// =============================================================================

module wv_mem_srcbuf
  import wv_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    // fetch side
    output logic                                   prod_ready_o,
    input  logic                                   prod_we_i,
    input  logic      [           SRC_WADDR_W-1:0] prod_addr_i,
    input  axi_data_t                              prod_data_i,
    input  logic                                   prod_done_i,
    // E consumer
    input  logic      [SRC_BANK_W+SRC_WADDR_W-1:0] ie_mem_src_addr_i,
    input  logic                                   ie_mem_src_en_i,
    output axi_data_t                              mem_ie_src_data_o,
    output logic                                   mem_ie_src_valid_o,
    output logic      [            SRC_BANK_W-1:0] mem_ie_src_bank_o,
    input  logic                                   ie_mem_src_done_i,
    // motion estimation, second E consumer
    input  logic                                   me_en_i,
    input  logic      [SRC_BANK_W+SRC_WADDR_W-1:0] me_mem_src_addr_i,
    input  logic                                   me_mem_src_en_i,
    output axi_data_t                              mem_me_src_data_o,
    output logic                                   mem_me_src_valid_o,
    output logic      [            SRC_BANK_W-1:0] mem_me_src_bank_o,
    input  logic                                   me_mem_src_done_i,
    // M consumer
    input  logic      [SRC_BANK_W+SRC_WADDR_W-1:0] md_mem_src_addr_i,
    input  logic                                   md_mem_src_en_i,
    output axi_data_t                              mem_md_src_data_o,
    output logic                                   mem_md_src_valid_o,
    output logic      [            SRC_BANK_W-1:0] mem_md_src_bank_o,
    input  logic                                   md_mem_src_done_i
);

  // ===========================================================================
  // Bank handshake
  // ===========================================================================
  // Each bank goes to intra estimation, then to motion estimation, then to
  // M, so no two read ports share a bank. On frames without motion
  // estimation its turn is passed on in the cycle the bank reaches it.
  localparam int unsigned CONSUMERS = 3;

  logic [ SRC_BANK_W-1:0]                 prod_bank;
  logic [  CONSUMERS-1:0]                 cons_done;
  logic [  CONSUMERS-1:0]                 cons_valid;
  logic [  CONSUMERS-1:0][SRC_BANK_W-1:0] cons_bank;

  assign cons_done = {md_mem_src_done_i, me_mem_src_done_i || (!me_en_i && cons_valid[1]),
                      ie_mem_src_done_i};

  wv_bank_ctrl #(
      .BANKS    (SRC_BANKS),
      .CONSUMERS(CONSUMERS)
  ) u_bank_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .prod_done_i (prod_done_i),
      .prod_ready_o(prod_ready_o),
      .prod_bank_o (prod_bank),
      .cons_done_i (cons_done),
      .cons_valid_o(cons_valid),
      .cons_bank_o (cons_bank)
  );

  assign mem_ie_src_valid_o = cons_valid[0];
  assign mem_ie_src_bank_o  = cons_bank[0];
  assign mem_me_src_valid_o = cons_valid[1] && me_en_i;
  assign mem_me_src_bank_o  = cons_bank[1];
  assign mem_md_src_valid_o = cons_valid[2];
  assign mem_md_src_bank_o  = cons_bank[2];

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic      [SRC_BANK_W-1:0] ie_sel_q;
  logic      [SRC_BANK_W-1:0] me_sel_q;
  logic      [SRC_BANK_W-1:0] md_sel_q;
  axi_data_t [ SRC_BANKS-1:0] bank_rdata;

  for (genvar bank = 0; bank < SRC_BANKS; bank++) begin : g_bank
    logic                   write;
    logic                   ie_read;
    logic                   me_read;
    logic                   md_read;
    logic [SRC_WADDR_W-1:0] addr;

    assign write = prod_we_i && (prod_bank == SRC_BANK_W'(bank));
    assign ie_read = ie_mem_src_en_i && (ie_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W] == SRC_BANK_W'(bank));
    assign me_read = me_mem_src_en_i && (me_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W] == SRC_BANK_W'(bank));
    assign md_read = md_mem_src_en_i && (md_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W] == SRC_BANK_W'(bank));

    always_comb begin
      if (write) begin
        addr = prod_addr_i;
      end else if (ie_read) begin
        addr = ie_mem_src_addr_i[SRC_WADDR_W-1:0];
      end else if (me_read) begin
        addr = me_mem_src_addr_i[SRC_WADDR_W-1:0];
      end else begin
        addr = md_mem_src_addr_i[SRC_WADDR_W-1:0];
      end
    end

    wv_ram_sp #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(SRC_BANK_WORDS)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (write || ie_read || me_read || md_read),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(prod_data_i),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ie_sel_q <= '0;
      me_sel_q <= '0;
      md_sel_q <= '0;
    end else begin
      if (ie_mem_src_en_i) begin
        ie_sel_q <= ie_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W];
      end
      if (me_mem_src_en_i) begin
        me_sel_q <= me_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W];
      end
      if (md_mem_src_en_i) begin
        md_sel_q <= md_mem_src_addr_i[SRC_WADDR_W+:SRC_BANK_W];
      end
    end
  end

  always_comb begin
    mem_ie_src_data_o = '0;
    mem_me_src_data_o = '0;
    mem_md_src_data_o = '0;
    for (int bank = 0; bank < SRC_BANKS; bank++) begin
      if (ie_sel_q == SRC_BANK_W'(bank)) begin
        mem_ie_src_data_o = bank_rdata[bank];
      end
      if (me_sel_q == SRC_BANK_W'(bank)) begin
        mem_me_src_data_o = bank_rdata[bank];
      end
      if (md_sel_q == SRC_BANK_W'(bank)) begin
        mem_md_src_data_o = bank_rdata[bank];
      end
    end
  end

endmodule : wv_mem_srcbuf
