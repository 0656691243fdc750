// =============================================================================
// wv_md_obank.sv : M to P banks, items, levels, filter info, recon
// =============================================================================

module wv_md_obank
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clear_i,
    // producer side
    input  logic                                 prod_done_i,
    output logic                                 prod_ready_o,
    input  logic                                 item_wr_i,
    input  logic        [ ITEM_ADDR_W-1:0]       item_addr_i,
    input  logic        [      ITEM_W-1:0]       item_data_i,
    input  logic                                 coef_wr_i,
    input  logic        [COEF_WADDR_W-1:0]       coef_addr_i,
    input  logic        [             1:0]       coef_half_i,
    input  logic        [            31:0][15:0] coef_data_i,
    input  logic                                 rec_valid_i,
    output logic                                 rec_ready_o,
    input  wv_plane_e                            rec_plane_i,
    input  wv_tx_size_e                          rec_tx_i,
    input  logic        [       PIX_W-1:0]       rec_x_i,
    input  logic        [       PIX_W-1:0]       rec_y_i,
    input  logic        [  TXB_BEAT_W-1:0]       rec_beat_i,
    input  logic        [            31:0][ 7:0] rec_data_i,
    output logic                                 rec_idle_o,
    input  logic                                 lfi_wr_i,
    input  logic        [             2:0]       lfi_row_i,
    input  logic        [             2:0]       lfi_col_i,
    input  logic        [             3:0]       lfi_span_w_i,
    input  logic        [             3:0]       lfi_span_h_i,
    input  wv_lf_mi_t                            lfi_data_i,
    // tokenizer
    output logic                                 md_tok_bank_valid_o,
    output logic                                 md_tok_bank_o,
    input  logic                                 tok_md_bank_done_i,
    input  logic        [   ITEM_ADDR_W:0]       tok_md_item_addr_i,
    input  logic                                 tok_md_item_en_i,
    output logic        [      ITEM_W-1:0]       md_tok_item_data_o,
    input  logic        [  COEF_WADDR_W:0]       tok_md_coef_addr_i,
    input  logic                                 tok_md_coef_en_i,
    output logic        [       32*16-1:0]       md_tok_coef_data_o,
    // loop filter
    output logic                                 md_lf_bank_valid_o,
    output logic                                 md_lf_bank_o,
    input  logic                                 lf_md_bank_done_i,
    input  logic        [             6:0]       lf_md_mi_addr_i,
    input  logic                                 lf_md_mi_en_i,
    output wv_lf_mi_t                            md_lf_mi_data_o,
    input  logic        [   SRC_WADDR_W:0]       lf_md_rec_addr_i,
    input  logic                                 lf_md_rec_en_i,
    output logic        [           127:0]       md_lf_rec_data_o
);

  // ===========================================================================
  // Bank ring
  // ===========================================================================
  // Both consumers take every bank in ring order on their own, and a bank is
  // free once both have released it.
  logic       prod_bank_q;
  logic       tok_bank_q;
  logic       lf_bank_q;
  logic [1:0] tok_count_q;
  logic [1:0] lf_count_q;

  assign prod_ready_o        = (tok_count_q != 2'd2) && (lf_count_q != 2'd2);
  assign md_tok_bank_valid_o = (tok_count_q != '0);
  assign md_tok_bank_o       = tok_bank_q;
  assign md_lf_bank_valid_o  = (lf_count_q != '0);
  assign md_lf_bank_o        = lf_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_bank_q <= 1'b0;
      tok_bank_q  <= 1'b0;
      lf_bank_q   <= 1'b0;
      tok_count_q <= '0;
      lf_count_q  <= '0;
    end else if (clear_i) begin
      prod_bank_q <= 1'b0;
      tok_bank_q  <= 1'b0;
      lf_bank_q   <= 1'b0;
      tok_count_q <= '0;
      lf_count_q  <= '0;
    end else begin
      if (prod_done_i) begin
        prod_bank_q <= !prod_bank_q;
      end
      if (tok_md_bank_done_i) begin
        tok_bank_q <= !tok_bank_q;
      end
      if (lf_md_bank_done_i) begin
        lf_bank_q <= !lf_bank_q;
      end
      tok_count_q <= tok_count_q + 2'(prod_done_i) - 2'(tok_md_bank_done_i);
      lf_count_q  <= lf_count_q + 2'(prod_done_i) - 2'(lf_md_bank_done_i);
    end
  end

  // ===========================================================================
  // Items and levels
  // ===========================================================================
  logic [  1:0][ITEM_W-1:0] item_rdata;
  logic [  1:0][     255:0] coef_lo_rdata;
  logic [  1:0][     255:0] coef_hi_rdata;
  logic                     item_bank_q;
  logic                     coef_bank_q;
  logic [255:0]             coef_hi_wdata;

  // A 4x4 block's 16 levels go to the upper half as lanes 0 to 15
  assign coef_hi_wdata = (coef_half_i == 2'b10) ? coef_data_i[15:0] : coef_data_i[31:16];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic item_wr;
    logic item_rd;
    logic coef_wr;
    logic coef_rd;

    assign item_wr = item_wr_i && (prod_bank_q == 1'(bank));
    assign item_rd = tok_md_item_en_i && (tok_md_item_addr_i[ITEM_ADDR_W] == 1'(bank));
    assign coef_wr = coef_wr_i && (prod_bank_q == 1'(bank));
    assign coef_rd = tok_md_coef_en_i && (tok_md_coef_addr_i[COEF_WADDR_W] == 1'(bank));

    wv_ram_sp #(
        .WIDTH(ITEM_W),
        .DEPTH(ITEM_DEPTH)
    ) u_item_ram (
        .clk_i  (clk_i),
        .en_i   (item_wr || item_rd),
        .we_i   (item_wr),
        .addr_i (item_wr ? item_addr_i : tok_md_item_addr_i[ITEM_ADDR_W-1:0]),
        .wdata_i(item_data_i),
        .rdata_o(item_rdata[bank])
    );

    wv_ram_sp #(
        .WIDTH(256),
        .DEPTH(COEF_BANK_WORDS)
    ) u_coef_lo_ram (
        .clk_i  (clk_i),
        .en_i   ((coef_wr && coef_half_i[0]) || coef_rd),
        .we_i   (coef_wr && coef_half_i[0]),
        .addr_i (coef_wr ? coef_addr_i : tok_md_coef_addr_i[COEF_WADDR_W-1:0]),
        .wdata_i(coef_data_i[15:0]),
        .rdata_o(coef_lo_rdata[bank])
    );

    wv_ram_sp #(
        .WIDTH(256),
        .DEPTH(COEF_BANK_WORDS)
    ) u_coef_hi_ram (
        .clk_i  (clk_i),
        .en_i   ((coef_wr && coef_half_i[1]) || coef_rd),
        .we_i   (coef_wr && coef_half_i[1]),
        .addr_i (coef_wr ? coef_addr_i : tok_md_coef_addr_i[COEF_WADDR_W-1:0]),
        .wdata_i(coef_hi_wdata),
        .rdata_o(coef_hi_rdata[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (tok_md_item_en_i) begin
      item_bank_q <= tok_md_item_addr_i[ITEM_ADDR_W];
    end
    if (tok_md_coef_en_i) begin
      coef_bank_q <= tok_md_coef_addr_i[COEF_WADDR_W];
    end
  end

  assign md_tok_item_data_o = item_rdata[item_bank_q];
  assign md_tok_coef_data_o = {coef_hi_rdata[coef_bank_q], coef_lo_rdata[coef_bank_q]};

  // ===========================================================================
  // Loop filter information
  // ===========================================================================
  // A write is registered with its bank and lands a cycle later, which takes
  // the walkers' select off the path into the 64 entries.
  wv_lf_mi_t [1:0][63:0] lfi_q;
  wv_lf_mi_t             lfi_rdata_q;
  logic                  lfi_wr_q;
  logic                  lfi_bank_q;
  logic      [2:0]       lfi_row_q;
  logic      [2:0]       lfi_col_q;
  logic      [3:0]       lfi_span_w_q;
  logic      [3:0]       lfi_span_h_q;
  wv_lf_mi_t             lfi_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfi_wr_q <= 1'b0;
    end else if (clear_i) begin
      lfi_wr_q <= 1'b0;
    end else begin
      lfi_wr_q <= lfi_wr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lfi_wr_i) begin
      lfi_bank_q   <= prod_bank_q;
      lfi_row_q    <= lfi_row_i;
      lfi_col_q    <= lfi_col_i;
      lfi_span_w_q <= lfi_span_w_i;
      lfi_span_h_q <= lfi_span_h_i;
      lfi_data_q   <= lfi_data_i;
    end
    if (lfi_wr_q) begin
      for (int row = 0; row < 8; row++) begin
        for (int col = 0; col < 8; col++) begin
          if (4'(row) >= 4'(lfi_row_q) && 4'(row) < 4'(lfi_row_q) + lfi_span_h_q
              && 4'(col) >= 4'(lfi_col_q) && 4'(col) < 4'(lfi_col_q) + lfi_span_w_q) begin
            lfi_q[lfi_bank_q][row*8+col] <= lfi_data_q;
          end
        end
      end
    end
    if (lf_md_mi_en_i) begin
      lfi_rdata_q <= lfi_q[lf_md_mi_addr_i[6]][lf_md_mi_addr_i[5:0]];
    end
  end

  assign md_lf_mi_data_o = lfi_rdata_q;

  // ===========================================================================
  // Recon writer
  // ===========================================================================
  // Rows of a beat land one sub-access a cycle, in the word layout of a
  // source bank split into 4-byte groups.
  logic                              hold_q;
  wv_plane_e                         hold_plane_q;
  wv_tx_size_e                       hold_tx_q;
  logic        [     PIX_W-1:0]      hold_x_q;
  logic        [     PIX_W-1:0]      hold_y_q;
  logic        [TXB_BEAT_W-1:0]      hold_beat_q;
  logic        [          31:0][7:0] hold_data_q;
  logic        [     SUB_W-1:0]      hold_sub_q;
  logic                              hold_last;
  logic                              rec_take;
  wv_md_sub_t                        access;

  assign access = txb_sub(hold_plane_q, hold_tx_q, hold_x_q, hold_y_q, hold_beat_q, hold_sub_q);
  assign hold_last = hold_q && (hold_sub_q == txb_last_sub(hold_plane_q, hold_tx_q));
  assign rec_ready_o = !hold_q || hold_last;
  assign rec_take = rec_valid_i && rec_ready_o;
  assign rec_idle_o = !hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_sub_q <= '0;
    end else if (clear_i) begin
      hold_q     <= 1'b0;
      hold_sub_q <= '0;
    end else begin
      if (rec_take) begin
        hold_q     <= 1'b1;
        hold_sub_q <= '0;
      end else if (hold_last) begin
        hold_q     <= 1'b0;
        hold_sub_q <= '0;
      end else if (hold_q) begin
        hold_sub_q <= hold_sub_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_take) begin
      hold_plane_q <= rec_plane_i;
      hold_tx_q    <= rec_tx_i;
      hold_x_q     <= rec_x_i;
      hold_y_q     <= rec_y_i;
      hold_beat_q  <= rec_beat_i;
      hold_data_q  <= rec_data_i;
    end
  end

  // Group write enables and data
  logic [3:0]       luma_we;
  logic [7:0]       luma_waddr;
  logic [3:0][31:0] luma_wdata;
  logic [1:0]       chroma_we;
  logic [6:0]       chroma_waddr;
  logic [1:0][31:0] chroma_wdata;
  logic [1:0]       group0;

  always_comb begin
    luma_we      = '0;
    chroma_we    = '0;
    luma_waddr   = {access.row, access.col[5:4]};
    chroma_waddr = {access.row[4:0], access.col[4:3]};
    group0       = (hold_plane_q == PLANE_Y) ? access.col[3:2] : {1'b0, access.col[2]};
    for (int group = 0; group < 4; group++) begin
      luma_wdata[group] = '0;
      if (2'(group) >= group0 && 5'(group - int'(group0)) < (access.bytes >> 2)) begin
        luma_we[group] = hold_q && (hold_plane_q == PLANE_Y);
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          luma_wdata[group][8*byte_index+:8] =
              hold_data_q[5'(access.lane+5'((group-int'(group0))*4+byte_index))];
        end
      end
    end
    for (int group = 0; group < 2; group++) begin
      chroma_wdata[group] = '0;
      if (2'(group) >= group0 && 5'(group - int'(group0)) < (access.bytes >> 2)) begin
        chroma_we[group] = hold_q && (hold_plane_q != PLANE_Y);
        for (int byte_index = 0; byte_index < 4; byte_index++) begin
          chroma_wdata[group][8*byte_index+:8] =
              hold_data_q[5'(access.lane+5'((group-int'(group0))*4+byte_index))];
        end
      end
    end
  end

  // ===========================================================================
  // Recon storage and loop filter read port
  // ===========================================================================
  logic [1:0][3:0][31:0] luma_rdata;
  logic [1:0][1:0][31:0] u_rdata;
  logic [1:0][1:0][31:0] v_rdata;
  logic                  rec_bank_q;
  logic                  rec_chroma_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_rec_bank
    logic       rd;
    logic       rd_luma;
    logic       rd_chroma;
    logic       wr;
    logic [6:0] chroma_raddr;

    assign rd           = lf_md_rec_en_i && (lf_md_rec_addr_i[SRC_WADDR_W] == 1'(bank));
    assign rd_luma      = rd && !lf_md_rec_addr_i[8];
    assign rd_chroma    = rd && lf_md_rec_addr_i[8];
    assign wr           = (prod_bank_q == 1'(bank));
    assign chroma_raddr = lf_md_rec_addr_i[6:0];

    for (genvar group = 0; group < 4; group++) begin : g_luma
      wv_ram_sp #(
          .WIDTH(32),
          .DEPTH(256)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   ((wr && luma_we[group]) || rd_luma),
          .we_i   (wr && luma_we[group]),
          .addr_i ((wr && luma_we[group]) ? luma_waddr : lf_md_rec_addr_i[7:0]),
          .wdata_i(luma_wdata[group]),
          .rdata_o(luma_rdata[bank][group])
      );
    end

    for (genvar group = 0; group < 2; group++) begin : g_chroma
      logic u_we;
      logic v_we;

      assign u_we = wr && chroma_we[group] && (hold_plane_q == PLANE_U);
      assign v_we = wr && chroma_we[group] && (hold_plane_q == PLANE_V);

      wv_ram_sp #(
          .WIDTH(32),
          .DEPTH(128)
      ) u_ram_u (
          .clk_i  (clk_i),
          .en_i   (u_we || rd_chroma),
          .we_i   (u_we),
          .addr_i (u_we ? chroma_waddr : chroma_raddr),
          .wdata_i(chroma_wdata[group]),
          .rdata_o(u_rdata[bank][group])
      );

      wv_ram_sp #(
          .WIDTH(32),
          .DEPTH(128)
      ) u_ram_v (
          .clk_i  (clk_i),
          .en_i   (v_we || rd_chroma),
          .we_i   (v_we),
          .addr_i (v_we ? chroma_waddr : chroma_raddr),
          .wdata_i(chroma_wdata[group]),
          .rdata_o(v_rdata[bank][group])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (lf_md_rec_en_i) begin
      rec_bank_q   <= lf_md_rec_addr_i[SRC_WADDR_W];
      rec_chroma_q <= lf_md_rec_addr_i[8];
    end
  end

  always_comb begin
    if (!rec_chroma_q) begin
      md_lf_rec_data_o = luma_rdata[rec_bank_q];
    end else begin
      for (int pix = 0; pix < 8; pix++) begin
        md_lf_rec_data_o[16*pix+:8]   = u_rdata[rec_bank_q][pix/4][8*(pix%4)+:8];
        md_lf_rec_data_o[16*pix+8+:8] = v_rdata[rec_bank_q][pix/4][8*(pix%4)+:8];
      end
    end
  end

endmodule : wv_md_obank
