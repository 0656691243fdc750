// =============================================================================
// wv_md_seg_chk.sv : ROI segment assertions of mode decision
// =============================================================================

module wv_md_seg_chk
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    stop_i,
    input logic                                    pipe_start_i,
    input wv_frame_cfg_t                           cfg_i,
    input logic                                    seg_ready_i,
    input logic                                    sb_start_i,
    input logic          [SB_COL_W-1:0]            sb_col_i,
    input logic          [SB_ROW_W-1:0]            sb_row_i,
    input logic          [MI_COL_W-1:0]            mi_cols_i,
    input logic          [MI_ROW_W-1:0]            mi_rows_i,
    input logic          [        63:0][SEG_W-1:0] unit_seg_i,
    input logic                                    txb_valid_i,
    input logic                                    txb_ready_i,
    input wv_md_txb_t                              txb_i,
    input logic                                    item_wr_i,
    input logic          [  ITEM_W-1:0]            item_data_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || stop_i);

  // Reference view of the frame, taken as the unit takes it
  logic                              seg_enable_q;
  logic [SEGMENTS-1:0][QINDEX_W-1:0] qindex_q;

  always_ff @(posedge clk_i) begin
    if (pipe_start_i) begin
      seg_enable_q <= cfg_i.seg_enable;
      qindex_q     <= cfg_i.seg_qindex;
      if (!cfg_i.seg_enable) begin
        qindex_q[0] <= cfg_i.base_qindex;
      end
    end
  end

  function automatic logic [5:0] morton(input logic [2:0] r, input logic [2:0] c);
    return {r[2], c[2], r[1], c[1], r[0], c[0]};
  endfunction

  // Segment of the unit holding a transform block's origin
  logic [      2:0] txb_row;
  logic [      2:0] txb_col;
  logic [SEG_W-1:0] txb_seg;

  assign txb_row = (txb_i.plane == PLANE_Y) ? txb_i.y[5:3] : txb_i.y[4:2];
  assign txb_col = (txb_i.plane == PLANE_Y) ? txb_i.x[5:3] : txb_i.x[4:2];
  assign txb_seg = unit_seg_i[morton(txb_row, txb_col)];

  // Every block's units inside the frame lie in its own segment
  wv_item_block_t       block;
  logic           [3:0] block_w;
  logic           [3:0] block_h;
  logic                 block_mixed;

  assign block = wv_item_block_t'(item_data_i);

  always_comb begin
    unique case (block.bsize)
      BLOCK_64X64: {block_w, block_h} = {4'd8, 4'd8};
      BLOCK_64X32: {block_w, block_h} = {4'd8, 4'd4};
      BLOCK_32X64: {block_w, block_h} = {4'd4, 4'd8};
      BLOCK_32X32: {block_w, block_h} = {4'd4, 4'd4};
      BLOCK_32X16: {block_w, block_h} = {4'd4, 4'd2};
      BLOCK_16X32: {block_w, block_h} = {4'd2, 4'd4};
      BLOCK_16X16: {block_w, block_h} = {4'd2, 4'd2};
      BLOCK_16X8:  {block_w, block_h} = {4'd2, 4'd1};
      BLOCK_8X16:  {block_w, block_h} = {4'd1, 4'd2};
      default:     {block_w, block_h} = {4'd1, 4'd1};
    endcase
    block_mixed = 1'b0;
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        if ((r >= int'(block.mi_row)) && (r < int'(block.mi_row) + int'(block_h))
            && (c >= int'(block.mi_col)) && (c < int'(block.mi_col) + int'(block_w))
            && ((int'(sb_row_i) * 8 + r) < int'(mi_rows_i))
            && ((int'(sb_col_i) * 8 + c) < int'(mi_cols_i))
            && (unit_seg_i[morton(
                3'(r), 3'(c)
            )] != block.seg_id)) begin
          block_mixed = 1'b1;
        end
      end
    end
  end

  // The SB's map and lambda table are complete before its walk
  assert property (sb_start_i |-> seg_ready_i);

  // Transform requests carry the qindex of their own segment
  assert property (txb_valid_i && txb_ready_i
                   |-> txb_i.qindex == (seg_enable_q ? qindex_q[txb_seg] : qindex_q[0]));

  // Block items carry their segment and never span two
  assert property (item_wr_i && block.kind == ITEM_BLOCK |-> block.seg_id == unit_seg_i[morton(
      block.mi_row, block.mi_col
  )]);
  assert property (item_wr_i && block.kind == ITEM_BLOCK |-> !block_mixed);
  assert property (item_wr_i && block.kind == ITEM_BLOCK && !seg_enable_q |-> block.seg_id == '0);

endmodule : wv_md_seg_chk

bind wv_md wv_md_seg_chk u_wv_md_seg_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .stop_i      (fctl_md_stop_i),
    .pipe_start_i(fctl_md_pipe_start_i),
    .cfg_i       (fctl_md_enc_cfg_i),
    .seg_ready_i (seg_ready),
    .sb_start_i  (sb_start),
    .sb_col_i    (sb_col),
    .sb_row_i    (sb_row),
    .mi_cols_i   (mi_cols),
    .mi_rows_i   (mi_rows),
    .unit_seg_i  (u_seg.unit_seg),
    .txb_valid_i (txb_valid),
    .txb_ready_i (txb_ready),
    .txb_i       (txb),
    .item_wr_i   (item_wr),
    .item_data_i (item_data)
);
