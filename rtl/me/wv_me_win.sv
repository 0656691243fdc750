// =============================================================================
// wv_me_win.sv : window RAMs of one reference
// =============================================================================

module wv_me_win
  import wv_pkg::*;
  import wv_me_pkg::*;
#(
    parameter  int unsigned SLOTS       = LAST_SLOTS,
    parameter  int unsigned ROWS        = LAST_ROWS,
    localparam int unsigned DEC_ROWS    = ROWS / 4,
    localparam int unsigned DEC_ROW_W   = SLOT_ROW_W - 2,
    localparam int unsigned CHROMA_DEPTH = SLOTS * ROWS / 2,
    localparam int unsigned CHROMA_AW   = $clog2(CHROMA_DEPTH)
) (
    input  logic                                 clk_i,
    // fill writes
    input  logic                                 fill_win_luma_we_i,
    input  logic     [    SLOT_W-1:0]            fill_win_luma_slot_i,
    input  logic     [SLOT_ROW_W-1:0]            fill_win_luma_row_i,
    input  logic     [  ROW_BITS-1:0]            fill_win_luma_data_i,
    input  logic                                 fill_win_chroma_we_i,
    input  logic     [    SLOT_W-1:0]            fill_win_chroma_slot_i,
    input  logic     [SLOT_ROW_W-1:0]            fill_win_chroma_row_i,
    input  logic     [  ROW_BITS-1:0]            fill_win_chroma_data_i,
    input  logic                                 fill_win_dec_we_i,
    input  logic     [    SLOT_W-1:0]            fill_win_dec_slot_i,
    input  logic     [ DEC_ROW_W-1:0]            fill_win_dec_row_i,
    input  logic     [  DEC_BITS-1:0]            fill_win_dec_data_i,
    // search reads, three strips of one luma row
    input  logic                                 srch_win_luma_en_i,
    input  logic     [           2:0][SLOT_W-1:0] srch_win_luma_slot_i,
    input  logic     [SLOT_ROW_W-1:0]            srch_win_luma_row_i,
    output logic     [           2:0][ROW_BITS-1:0] win_srch_luma_data_o,
    // search reads, four strips of one decimated row
    input  logic                                 srch_win_dec_en_i,
    input  logic     [           3:0][SLOT_W-1:0] srch_win_dec_slot_i,
    input  logic     [ DEC_ROW_W-1:0]            srch_win_dec_row_i,
    output logic     [           3:0][DEC_BITS-1:0] win_srch_dec_data_o
);

  // ===========================================================================
  // Luma slots
  // ===========================================================================
  // The slot that is being filled is never read, so each slot RAM sees either
  // the fill or the search in a cycle.
  logic [SLOTS-1:0][ROW_BITS-1:0] luma_rdata;
  logic [      2:0][  SLOT_W-1:0] luma_sel_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_luma
    logic                  write;
    logic                  read;
    logic [SLOT_ROW_W-1:0] addr;

    assign write = fill_win_luma_we_i && (fill_win_luma_slot_i == SLOT_W'(slot));
    assign read  = srch_win_luma_en_i && ((srch_win_luma_slot_i[0] == SLOT_W'(slot))
                                       || (srch_win_luma_slot_i[1] == SLOT_W'(slot))
                                       || (srch_win_luma_slot_i[2] == SLOT_W'(slot)));
    assign addr  = write ? fill_win_luma_row_i : srch_win_luma_row_i;

    wv_ram_sp #(
        .WIDTH(ROW_BITS),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (write || read),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(fill_win_luma_data_i),
        .rdata_o(luma_rdata[slot])
    );
  end

  always_ff @(posedge clk_i) begin
    if (srch_win_luma_en_i) begin
      luma_sel_q <= srch_win_luma_slot_i;
    end
  end

  for (genvar pos = 0; pos < 3; pos++) begin : g_luma_out
    assign win_srch_luma_data_o[pos] = luma_rdata[luma_sel_q[pos]];
  end

  // ===========================================================================
  // Chroma, kept for motion compensation in mode decision
  // ===========================================================================
  // The read port belongs to mode decision's span reads, which are not built
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_BITS-1:0] chroma_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHROMA_AW-1:0] chroma_addr;

  assign chroma_addr = CHROMA_AW'(fill_win_chroma_slot_i) * CHROMA_AW'(ROWS / 2)
                     + CHROMA_AW'(fill_win_chroma_row_i);

  wv_ram_sp #(
      .WIDTH(ROW_BITS),
      .DEPTH(CHROMA_DEPTH)
  ) u_chroma (
      .clk_i  (clk_i),
      .en_i   (fill_win_chroma_we_i),
      .we_i   (fill_win_chroma_we_i),
      .addr_i (chroma_addr),
      .wdata_i(fill_win_chroma_data_i),
      .rdata_o(chroma_rdata)
  );

  // ===========================================================================
  // Decimated slots
  // ===========================================================================
  logic [SLOTS-1:0][DEC_BITS-1:0] dec_rdata;
  logic [      3:0][  SLOT_W-1:0] dec_sel_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_dec
    logic read;

    assign read = srch_win_dec_en_i && ((srch_win_dec_slot_i[0] == SLOT_W'(slot))
                                     || (srch_win_dec_slot_i[1] == SLOT_W'(slot))
                                     || (srch_win_dec_slot_i[2] == SLOT_W'(slot))
                                     || (srch_win_dec_slot_i[3] == SLOT_W'(slot)));

    wv_ram_1r1w #(
        .WIDTH(DEC_BITS),
        .DEPTH(DEC_ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (fill_win_dec_we_i && (fill_win_dec_slot_i == SLOT_W'(slot))),
        .waddr_i($clog2(DEC_ROWS)'(fill_win_dec_row_i)),
        .wdata_i(fill_win_dec_data_i),
        .re_i   (read),
        .raddr_i($clog2(DEC_ROWS)'(srch_win_dec_row_i)),
        .rdata_o(dec_rdata[slot])
    );
  end

  always_ff @(posedge clk_i) begin
    if (srch_win_dec_en_i) begin
      dec_sel_q <= srch_win_dec_slot_i;
    end
  end

  for (genvar pos = 0; pos < 4; pos++) begin : g_dec_out
    assign win_srch_dec_data_o[pos] = dec_rdata[dec_sel_q[pos]];
  end

endmodule : wv_me_win
