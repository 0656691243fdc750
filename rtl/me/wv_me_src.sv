// =============================================================================
// wv_me_src.sv : local SB luma, full and decimated
// =============================================================================

module wv_me_src
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    // copy from the source bank
    input  logic                                    copy_start_i,
    input  logic      [        SRC_BANK_W-1:0]      copy_bank_i,
    output logic                                    copy_done_o,
    output logic      [SRC_BANK_W+SRC_WADDR_W-1:0]  me_mem_src_addr_o,
    output logic                                    me_mem_src_en_o,
    input  axi_data_t                               mem_me_src_data_i,
    // rows t and t - 1, full or decimated, one cycle after the enable
    input  logic                                    srch_src_en_i,
    input  logic                                    srch_src_coarse_i,
    /* verilator lint_off UNUSEDSIGNAL */  // row 64 meets row B alone, which is row 63
    input  logic      [        PASS_ROW_W-1:0]      srch_src_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [         STRIP_PIX-1:0][7:0] src_srch_a_o,
    output logic      [         STRIP_PIX-1:0][7:0] src_srch_b_o
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned HALF_ROWS = 32;
  localparam int unsigned HSUM_W = 10;
  localparam int unsigned ACC_W = 14;

  // ===========================================================================
  // Bank reads
  // ===========================================================================
  logic       reading_q;
  logic [7:0] word_q;
  logic       data_valid_q;
  logic [7:0] data_word_q;

  assign me_mem_src_en_o   = reading_q;
  assign me_mem_src_addr_o = {copy_bank_i, 1'b0, word_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q    <= 1'b0;
      word_q       <= '0;
      data_valid_q <= 1'b0;
      data_word_q  <= '0;
    end else if (clear_i) begin
      reading_q    <= 1'b0;
      word_q       <= '0;
      data_valid_q <= 1'b0;
    end else begin
      if (copy_start_i) begin
        reading_q <= 1'b1;
        word_q    <= '0;
      end else if (reading_q) begin
        word_q <= word_q + 1'b1;
        if (word_q == 8'(WORDS - 1)) begin
          reading_q <= 1'b0;
        end
      end
      data_valid_q <= reading_q;
      data_word_q  <= word_q;
    end
  end

  // ===========================================================================
  // Row assembly and the two row-parity RAMs
  // ===========================================================================
  logic [2:0][AXI_DATA_W-1:0] row_part_q;
  logic [STRIP_PIX-1:0][7:0]  row_full;
  logic                       row_write;
  logic [5:0]                 row_index;

  assign row_full  = {mem_me_src_data_i, row_part_q[2], row_part_q[1], row_part_q[0]};
  assign row_write = data_valid_q && (data_word_q[1:0] == 2'd3);
  assign row_index = data_word_q[7:2];

  always_ff @(posedge clk_i) begin
    if (data_valid_q && (data_word_q[1:0] != 2'd3)) begin
      row_part_q[data_word_q[1:0]] <= mem_me_src_data_i;
    end
  end

  logic [5:0]                row_a;
  logic [5:0]                row_b;
  logic [ROW_BITS-1:0]       even_rdata;
  logic [ROW_BITS-1:0]       odd_rdata;
  logic                      odd_a_q;
  logic                      fine_read;

  assign row_a     = srch_src_row_i[5:0];
  assign row_b     = srch_src_row_i[5:0] - 1'b1;
  assign fine_read = srch_src_en_i && !srch_src_coarse_i;

  // Row t and row t - 1 always differ in parity, so each RAM serves one of them
  wv_ram_1r1w #(
      .WIDTH(ROW_BITS),
      .DEPTH(HALF_ROWS)
  ) u_even (
      .clk_i  (clk_i),
      .we_i   (row_write && !row_index[0]),
      .waddr_i(row_index[5:1]),
      .wdata_i(row_full),
      .re_i   (fine_read),
      .raddr_i(row_a[0] ? row_b[5:1] : row_a[5:1]),
      .rdata_o(even_rdata)
  );

  wv_ram_1r1w #(
      .WIDTH(ROW_BITS),
      .DEPTH(HALF_ROWS)
  ) u_odd (
      .clk_i  (clk_i),
      .we_i   (row_write && row_index[0]),
      .waddr_i(row_index[5:1]),
      .wdata_i(row_full),
      .re_i   (fine_read),
      .raddr_i(row_a[0] ? row_a[5:1] : row_b[5:1]),
      .rdata_o(odd_rdata)
  );

  // ===========================================================================
  // Decimated copy
  // ===========================================================================
  logic [DEC_PIX-1:0][ACC_W-1:0] dec_acc_q;
  logic [DEC_PIX-1:0][ACC_W-1:0] dec_acc_next;
  logic [DEC_PIX-1:0][DEC_PIX-1:0][7:0] dec_q;
  logic                          dec_write_q;
  logic [3:0]                    dec_row_q;

  always_comb begin
    for (int col = 0; col < DEC_PIX; col++) begin
      logic [HSUM_W-1:0] hsum;
      hsum = HSUM_W'(row_full[4*col]) + HSUM_W'(row_full[4*col+1]) + HSUM_W'(row_full[4*col+2])
           + HSUM_W'(row_full[4*col+3]);
      dec_acc_next[col] = ((row_index[1:0] == 2'd0) ? '0 : dec_acc_q[col]) + ACC_W'(hsum);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_write) begin
      dec_acc_q <= dec_acc_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_write_q <= 1'b0;
      dec_row_q   <= '0;
    end else if (clear_i) begin
      dec_write_q <= 1'b0;
    end else begin
      dec_write_q <= row_write && (row_index[1:0] == 2'd3);
      if (row_write) begin
        dec_row_q <= row_index[5:2];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_write_q) begin
      for (int col = 0; col < DEC_PIX; col++) begin
        dec_q[dec_row_q][col] <= 8'((dec_acc_q[col] + ACC_W'(8)) >> 4);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_done_o <= 1'b0;
    end else if (clear_i) begin
      copy_done_o <= 1'b0;
    end else begin
      copy_done_o <= dec_write_q && (dec_row_q == 4'd15);
    end
  end

  // ===========================================================================
  // Row outputs
  // ===========================================================================
  logic [DEC_PIX-1:0][7:0] dec_a_q;
  logic [DEC_PIX-1:0][7:0] dec_b_q;
  logic                    coarse_q;

  always_ff @(posedge clk_i) begin
    if (srch_src_en_i) begin
      odd_a_q  <= row_a[0];
      coarse_q <= srch_src_coarse_i;
      dec_a_q  <= dec_q[row_a[3:0]];
      dec_b_q  <= dec_q[row_b[3:0]];
    end
  end

  always_comb begin
    if (coarse_q) begin
      src_srch_a_o = '0;
      src_srch_a_o[DEC_PIX-1:0] = dec_a_q;
      src_srch_b_o = '0;
      src_srch_b_o[DEC_PIX-1:0] = dec_b_q;
    end else begin
      src_srch_a_o = odd_a_q ? odd_rdata : even_rdata;
      src_srch_b_o = odd_a_q ? even_rdata : odd_rdata;
    end
  end

endmodule : wv_me_src
