// =============================================================================
// wv_md_item.sv : item words and their writes
// =============================================================================

module wv_md_item
  import wv_pkg::*;
  import wv_md_pkg::*;
  import wv_md_inter_pkg::*;
(
    // node
    input  logic          [            2:0]      node_r_i,
    input  logic          [            2:0]      node_c_i,
    input  logic          [            1:0]      level_i,
    input  wv_partition_e                        partition_i,
    input  logic                                 has_rows_i,
    input  logic                                 has_cols_i,
    input  logic                                 above_bit_i,
    input  logic                                 left_bit_i,
    // block
    input  wv_bsize_e                            bsize_i,
    input  logic                                 skip_i,
    input  logic          [            1:0]      skip_ctx_i,
    input  wv_tx_size_e                          tx_size_i,
    input  logic          [            3:0]      uv_mode_i,
    input  logic          [            3:0][3:0] sub_mode_i,
    input  logic          [            3:0][3:0] above_modes_i,
    input  logic          [            3:0][3:0] left_modes_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the block fields only
    input  wv_md_inter_rsp_t                     inter_i = INTER_NONE,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 is_inter_i = 1'b0,
    // transform block result
    input  logic          [            3:0]      txb_row4_i,
    input  logic          [            3:0]      txb_col4_i,
    input  wv_plane_e                            txb_plane_i,
    input  wv_tx_size_e                          txb_tx_size_i,
    input  wv_tx_type_e                          txb_tx_type_i,
    input  logic          [            1:0]      txb_nz_ctx_i,
    input  logic          [      EOB_W-1:0]      txb_eob_i,
    // writes
    input  logic                                 part_wr_i,
    input  logic                                 block_wr_i,
    input  logic                                 txb_wr_i,
    input  logic                                 end_wr_i,
    input  logic          [ITEM_ADDR_W-1:0]      item_ptr_i,
    input  logic          [ITEM_ADDR_W-1:0]      block_item_i,
    output logic                                 item_wr_o,
    output logic          [ITEM_ADDR_W-1:0]      item_addr_o,
    output logic          [     ITEM_W-1:0]      item_data_o
);

  wv_item_part_t  part_item;
  wv_item_block_t block_item;
  wv_item_txb_t   txb_item;
  wv_item_txb_t   end_item;

  always_comb begin
    part_item           = '0;
    part_item.kind      = ITEM_PARTITION;
    part_item.mi_row    = node_r_i;
    part_item.mi_col    = node_c_i;
    part_item.bsl       = level_i;
    part_item.partition = partition_i;
    part_item.ctx       = {level_i, left_bit_i, above_bit_i};
    unique case ({
      has_rows_i, has_cols_i
    })
      2'b11:   part_item.code = PART_CODE_FULL;
      2'b01:   part_item.code = PART_CODE_HORZ;
      2'b10:   part_item.code = PART_CODE_VERT;
      default: part_item.code = PART_CODE_NONE;
    endcase
  end

  always_comb begin
    block_item            = '0;
    block_item.kind       = ITEM_BLOCK;
    block_item.mi_row     = node_r_i;
    block_item.mi_col     = node_c_i;
    block_item.bsize      = bsize_i;
    block_item.skip       = skip_i;
    block_item.skip_ctx   = skip_ctx_i;
    block_item.tx_size    = tx_size_i;
    block_item.uv_mode    = wv_pred_mode_e'(uv_mode_i);
    block_item.ref_frame  = REF_INTRA;
    block_item.seg_id     = '0;
    block_item.mvd        = '0;
    block_item.sub_mode   = sub_mode_i;
    block_item.above_mode = above_modes_i;
    block_item.left_mode  = left_modes_i;
    block_item.above_inter = inter_i.above_inter;
    block_item.left_inter  = inter_i.left_inter;
    if (is_inter_i) begin
      block_item.ref_frame  = inter_i.ref_frame;
      block_item.inter_mode = inter_i.inter_mode;
      block_item.mode_ctx   = inter_i.mode_ctx;
      block_item.ref_p1_ctx = inter_i.ref_p1_ctx;
      block_item.ref_p2_ctx = inter_i.ref_p2_ctx;
      block_item.mvd        = inter_i.mvd;
      block_item.uv_mode    = DC_PRED;
      block_item.sub_mode   = '0;
      block_item.above_mode = '0;
      block_item.left_mode  = '0;
    end
  end

  always_comb begin
    txb_item         = '0;
    txb_item.kind    = ITEM_TXB;
    txb_item.row4    = txb_row4_i;
    txb_item.col4    = txb_col4_i;
    txb_item.plane   = txb_plane_i;
    txb_item.tx_size = txb_tx_size_i;
    txb_item.tx_type = txb_tx_type_i;
    txb_item.nz_ctx  = txb_nz_ctx_i;
    txb_item.eob     = txb_eob_i;
    end_item         = '0;
    end_item.kind    = ITEM_SB_END;
  end

  // The block item takes the place kept for it ahead of its transform blocks
  assign item_wr_o   = part_wr_i || block_wr_i || txb_wr_i || end_wr_i;
  assign item_addr_o = block_wr_i ? block_item_i : item_ptr_i;

  always_comb begin
    unique case (1'b1)
      part_wr_i:  item_data_o = ITEM_W'(part_item);
      block_wr_i: item_data_o = ITEM_W'(block_item);
      txb_wr_i:   item_data_o = ITEM_W'(txb_item);
      end_wr_i:   item_data_o = ITEM_W'(end_item);
      default:    item_data_o = '0;
    endcase
  end

endmodule : wv_md_item
