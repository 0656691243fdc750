// =============================================================================
// wv_me_ref.sv : window, fill and ring of one reference
// =============================================================================

module wv_me_ref
  import wv_pkg::*;
  import wv_me_pkg::*;
#(
    parameter  int unsigned SLOTS     = LAST_SLOTS,
    parameter  int unsigned ROWS      = LAST_ROWS,
    parameter  int unsigned MARGIN    = LAST_MARGIN,
    parameter  int unsigned REACH     = LAST_REACH,
    localparam int unsigned DEC_ROW_W = SLOT_ROW_W - 2
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    // frame
    input  logic                                    start_i,
    input  logic                                    enable_i,
    input  axi_addr_t                               base_i,
    input  axi_addr_t                               chroma_offset_i,
    input  logic       [         DIM_W-1:0]         ref_width_i,
    input  logic       [         DIM_W-1:0]         ref_height_i,
    input  logic       [      SB_COL_W:0]           strips_i,
    input  logic       [      SB_ROW_W:0]           sb_rows_i,
    input  logic       [               1:0]         phase_i,
    // ring
    input  logic                                    md_me_win_done_i,
    output logic       [   STRIP_IDX_W-1:0]         filled_o,
    output logic       [   STRIP_IDX_W-1:0]         released_o,
    output wv_me_tag_t [         SLOTS-1:0]         tag_o,
    // memory engine client
    output logic                                    win_mem_rd_cmd_valid_o,
    input  logic                                    mem_win_rd_cmd_ready_i,
    output wv_dma_cmd_t                             win_mem_rd_cmd_o,
    input  logic                                    mem_win_rd_valid_i,
    output logic                                    win_mem_rd_ready_o,
    input  wv_dma_rdata_t                           mem_win_rd_data_i,
    // search reads
    input  logic                                    srch_win_luma_en_i,
    input  logic       [               2:0][SLOT_W-1:0] srch_win_luma_slot_i,
    input  logic       [    SLOT_ROW_W-1:0]         srch_win_luma_row_i,
    output logic       [               2:0][ROW_BITS-1:0] win_srch_luma_data_o,
    input  logic                                    srch_win_dec_en_i,
    input  logic       [               3:0][SLOT_W-1:0] srch_win_dec_slot_i,
    input  logic       [     DEC_ROW_W-1:0]         srch_win_dec_row_i,
    output logic       [               3:0][DEC_BITS-1:0] win_srch_dec_data_o
);

  // ===========================================================================
  // Released strips
  // ===========================================================================
  // Mode decision leaves SBs in raster order. Leaving SB k of a row frees
  // every strip that no later SB of the row uses, and the last SB of a row
  // frees the rest of that row.
  logic [   SB_COL_W-1:0] done_col_q;
  logic [STRIP_IDX_W-1:0] row_base_q;
  logic [STRIP_IDX_W-1:0] released_q;
  logic                   done_row_end;

  assign done_row_end = ({1'b0, done_col_q} + 1'b1) == strips_i;
  assign released_o   = released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_col_q <= '0;
      row_base_q <= '0;
      released_q <= '0;
    end else if (clear_i || start_i) begin
      done_col_q <= '0;
      row_base_q <= '0;
      released_q <= '0;
    end else if (md_me_win_done_i) begin
      if (done_row_end) begin
        done_col_q <= '0;
        row_base_q <= row_base_q + STRIP_IDX_W'(strips_i);
        released_q <= row_base_q + STRIP_IDX_W'(strips_i);
      end else begin
        done_col_q <= done_col_q + 1'b1;
        if (({1'b0, done_col_q} + 1'b1) >= (SB_COL_W + 1)'(REACH)) begin
          released_q <= row_base_q + STRIP_IDX_W'(done_col_q) + 1'b1 - STRIP_IDX_W'(REACH);
        end
      end
    end
  end

  // ===========================================================================
  // Fill and RAMs
  // ===========================================================================
  logic                  luma_we;
  logic [    SLOT_W-1:0] luma_slot;
  logic [SLOT_ROW_W-1:0] luma_row;
  logic [  ROW_BITS-1:0] luma_data;
  logic                  chroma_we;
  logic [    SLOT_W-1:0] chroma_slot;
  logic [SLOT_ROW_W-1:0] chroma_row;
  logic [  ROW_BITS-1:0] chroma_data;
  logic                  dec_we;
  logic [    SLOT_W-1:0] dec_slot;
  logic [ DEC_ROW_W-1:0] dec_row;
  logic [  DEC_BITS-1:0] dec_data;

  wv_me_fill #(
      .SLOTS (SLOTS),
      .ROWS  (ROWS),
      .MARGIN(MARGIN)
  ) u_fill (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (clear_i),
      .start_i               (start_i),
      .enable_i              (enable_i),
      .base_i                (base_i),
      .chroma_offset_i       (chroma_offset_i),
      .ref_width_i           (ref_width_i),
      .ref_height_i          (ref_height_i),
      .strips_i              (strips_i),
      .sb_rows_i             (sb_rows_i),
      .released_i            (released_q),
      .filled_o              (filled_o),
      .tag_o                 (tag_o),
      .fill_mem_cmd_valid_o  (win_mem_rd_cmd_valid_o),
      .mem_fill_cmd_ready_i  (mem_win_rd_cmd_ready_i),
      .fill_mem_cmd_o        (win_mem_rd_cmd_o),
      .mem_fill_rd_valid_i   (mem_win_rd_valid_i),
      .fill_mem_rd_ready_o   (win_mem_rd_ready_o),
      .mem_fill_rd_data_i    (mem_win_rd_data_i),
      .phase_i               (phase_i),
      .fill_win_luma_we_o    (luma_we),
      .fill_win_luma_slot_o  (luma_slot),
      .fill_win_luma_row_o   (luma_row),
      .fill_win_luma_data_o  (luma_data),
      .fill_win_chroma_we_o  (chroma_we),
      .fill_win_chroma_slot_o(chroma_slot),
      .fill_win_chroma_row_o (chroma_row),
      .fill_win_chroma_data_o(chroma_data),
      .fill_win_dec_we_o     (dec_we),
      .fill_win_dec_slot_o   (dec_slot),
      .fill_win_dec_row_o    (dec_row),
      .fill_win_dec_data_o   (dec_data)
  );

  wv_me_win #(
      .SLOTS(SLOTS),
      .ROWS (ROWS)
  ) u_win (
      .clk_i                 (clk_i),
      .fill_win_luma_we_i    (luma_we),
      .fill_win_luma_slot_i  (luma_slot),
      .fill_win_luma_row_i   (luma_row),
      .fill_win_luma_data_i  (luma_data),
      .fill_win_chroma_we_i  (chroma_we),
      .fill_win_chroma_slot_i(chroma_slot),
      .fill_win_chroma_row_i (chroma_row),
      .fill_win_chroma_data_i(chroma_data),
      .fill_win_dec_we_i     (dec_we),
      .fill_win_dec_slot_i   (dec_slot),
      .fill_win_dec_row_i    (dec_row),
      .fill_win_dec_data_i   (dec_data),
      .srch_win_luma_en_i    (srch_win_luma_en_i),
      .srch_win_luma_slot_i  (srch_win_luma_slot_i),
      .srch_win_luma_row_i   (srch_win_luma_row_i),
      .win_srch_luma_data_o  (win_srch_luma_data_o),
      .srch_win_dec_en_i     (srch_win_dec_en_i),
      .srch_win_dec_slot_i   (srch_win_dec_slot_i),
      .srch_win_dec_row_i    (srch_win_dec_row_i),
      .win_srch_dec_data_o   (win_srch_dec_data_o)
  );

endmodule : wv_me_ref
