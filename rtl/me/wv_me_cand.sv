// =============================================================================
// wv_me_cand.sv : two-bank motion candidate table
// =============================================================================

module wv_me_cand
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    // writer
    output logic                             bank_free_o,
    input  logic                             write_i,
    input  logic        [               1:0] write_ref_i,
    input  logic        [      ME_IDX_W-1:0] write_idx_i,
    input  wv_me_cand_t                      write_data_i,
    input  logic                             ref_done_i,
    input  logic        [               1:0] ref_done_ref_i,
    input  logic                             bank_done_i,
    // mode decision
    output logic                             me_md_cand_valid_o,
    output logic                             me_md_cand_bank_o,
    input  logic                             md_me_cand_done_i,
    input  logic        [ME_CAND_ADDR_W-1:0] md_me_cand_addr_i,
    input  logic                             md_me_cand_en_i,
    output wv_me_cand_t                      me_md_cand_data_o,
    // previous-frame MV field store
    input  logic                             pmv_limit_we_i,
    input  logic                             pmv_use_i,
    input  logic        [               3:0] pmv_rows_i,
    input  logic        [               3:0] pmv_cols_i,
    input  logic                             pmv_we_i,
    input  logic        [    PMV_BEAT_W-1:0] pmv_waddr_i,
    input  axi_data_t                        pmv_wdata_i,
    input  logic                             md_me_pmv_en_i,
    input  logic        [    PMV_ADDR_W-1:0] md_me_pmv_addr_i,
    output logic        [   PMV_ENTRY_W-1:0] me_md_pmv_data_o
);

  localparam int unsigned ENTRY_W = $bits(wv_me_cand_t);
  localparam int unsigned DEPTH = 1 << ME_CAND_ADDR_W;

  logic                   prod_bank;
  logic                   cons_bank;
  logic        [1:0][2:0] searched_q;
  logic                   read_bank_q;
  logic        [1:0]      read_ref_q;
  wv_me_cand_t            rdata;

  wv_bank_ctrl #(
      .BANKS    (2),
      .CONSUMERS(1)
  ) u_banks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .prod_done_i (bank_done_i),
      .prod_ready_o(bank_free_o),
      .prod_bank_o (prod_bank),
      .cons_done_i (md_me_cand_done_i),
      .cons_valid_o(me_md_cand_valid_o),
      .cons_bank_o (cons_bank)
  );

  assign me_md_cand_bank_o = cons_bank;

  // A bank starts with no reference searched, and a reference's entries count
  // once all 169 of them are written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searched_q <= '0;
    end else if (clear_i) begin
      searched_q <= '0;
    end else begin
      if (md_me_cand_done_i) begin
        searched_q[cons_bank] <= '0;
      end
      if (ref_done_i) begin
        searched_q[prod_bank][ref_done_ref_i] <= 1'b1;
      end
    end
  end

  wv_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (write_i),
      .waddr_i({prod_bank, write_ref_i, write_idx_i}),
      .wdata_i(write_data_i),
      .re_i   (md_me_cand_en_i),
      .raddr_i(md_me_cand_addr_i),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i) begin
    if (md_me_cand_en_i) begin
      read_bank_q <= md_me_cand_addr_i[ME_CAND_ADDR_W-1];
      read_ref_q  <= md_me_cand_addr_i[ME_IDX_W+:2];
    end
  end

  assign me_md_cand_data_o = (read_ref_q != 2'd3 && searched_q[read_bank_q][read_ref_q]) ? rdata : '0;

  // ===========================================================================
  // Previous-frame MV field store
  // ===========================================================================
  // A word holds one beat, two entries of an mi row. Entries of units outside
  // the frame, and every entry of a frame without the previous field, read as
  // zero, which is an intra entry.
  logic [1:0]                  pmv_use_q;
  logic [1:0][3:0]             pmv_rows_q;
  logic [1:0][3:0]             pmv_cols_q;
  logic                        pmv_half_q;
  logic                        pmv_zero_q;
  logic [AXI_DATA_W-1:0]       pmv_rdata;
  logic                        pmv_bank;
  logic [2:0]                  pmv_row;
  logic [2:0]                  pmv_col;

  assign pmv_bank = md_me_pmv_addr_i[6];
  assign pmv_row  = md_me_pmv_addr_i[5:3];
  assign pmv_col  = md_me_pmv_addr_i[2:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmv_use_q  <= '0;
      pmv_rows_q <= '0;
      pmv_cols_q <= '0;
    end else if (pmv_limit_we_i) begin
      pmv_use_q[prod_bank]  <= pmv_use_i;
      pmv_rows_q[prod_bank] <= pmv_rows_i;
      pmv_cols_q[prod_bank] <= pmv_cols_i;
    end
  end

  wv_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(2 * PMV_BEATS)
  ) u_pmv (
      .clk_i  (clk_i),
      .we_i   (pmv_we_i),
      .waddr_i({prod_bank, pmv_waddr_i}),
      .wdata_i(pmv_wdata_i),
      .re_i   (md_me_pmv_en_i),
      .raddr_i({pmv_bank, pmv_row, pmv_col[2:1]}),
      .rdata_o(pmv_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (md_me_pmv_en_i) begin
      pmv_half_q <= pmv_col[0];
      pmv_zero_q <= !pmv_use_q[pmv_bank] || ({1'b0, pmv_row} >= pmv_rows_q[pmv_bank])
          || ({1'b0, pmv_col} >= pmv_cols_q[pmv_bank]);
    end
  end

  assign me_md_pmv_data_o = pmv_zero_q ? '0 : pmv_rdata[PMV_ENTRY_W*pmv_half_q+:PMV_ENTRY_W];

endmodule : wv_me_cand
