// =============================================================================
// wv_md_seg.sv : ROI segment map, split rule and per-segment lambda
// =============================================================================

module wv_md_seg
  import wv_pkg::*;
  import wv_quant_pkg::*;
  import wv_md_pkg::*;
#(
    parameter bit ROI_EN = 1'b1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          pipe_start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // quantizer and rectangles only
    input  wv_frame_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [SB_COL_W-1:0]                  sb_col_i,
    input  logic          [SB_ROW_W-1:0]                  sb_row_i,
    input  logic          [MI_COL_W-1:0]                  mi_cols_i,
    input  logic          [MI_ROW_W-1:0]                  mi_rows_i,
    output logic                                          ready_o,
    // options of the walker's node
    input  logic          [         2:0]                  node_level_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a node's first 8x8 names it
    input  logic          [         5:0]                  node_z_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          none_ok_o,
    output logic                                          horz_ok_o,
    output logic                                          vert_ok_o,
    // lambda of the walker's node and block
    input  logic          [         2:0]                  node_r_i,
    input  logic          [         2:0]                  node_c_i,
    input  logic          [         2:0]                  block_r_i,
    input  logic          [         2:0]                  block_c_i,
    output logic          [RDMULT_W-1:0]                  node_rdmult_o,
    output logic          [QINDEX_W-1:0]                  block_qindex_o,
    output logic          [RDMULT_W-1:0]                  block_rdmult_o,
    output logic          [         4:0]                  block_satd_lambda_o,
    // items
    input  logic                                          item_wr_i,
    input  logic          [  ITEM_W-1:0]                  item_data_i,
    output logic          [  ITEM_W-1:0]                  item_data_o,
    output logic          [SEGMENTS-1:0][SEG_COUNT_W-1:0] seg_count_o
);

  localparam int unsigned SB_MI = 8;
  localparam int unsigned TABLE_N = ROI_EN ? SEGMENTS : 1;
  localparam int unsigned TABLE_W = ROI_EN ? SEG_W : 1;

  // ===========================================================================
  // Lambda of each segment
  // ===========================================================================
  // One segment a cycle through one lookup and multiplier at pipe start.
  logic [  TABLE_N-1:0][QINDEX_W-1:0] qindex_q;
  logic [  TABLE_N-1:0][RDMULT_W-1:0] rdmult_q;
  logic [  TABLE_N-1:0][         4:0] satd_lambda_q;
  logic [    TABLE_W:0]               lambda_issue_q;
  logic                               lambda_run_q;
  logic [          1:0]               lambda_valid_q;
  logic [          1:0][ TABLE_W-1:0] lambda_index_q;
  logic [  QSTEP_W-1:0]               dcq_q;
  logic [2*QSTEP_W-1:0]               dcq_square_q;
  logic [          4:0]               satd_stage_q;
  logic [          4:0]               satd_next;
  logic                               lambda_ready;

  always_ff @(posedge clk_i) begin
    if (pipe_start_i) begin
      for (int s = 0; s < TABLE_N; s++) begin
        qindex_q[s] <= cfg_i.seg_qindex[s];
      end
      if (!ROI_EN || !cfg_i.seg_enable) begin
        qindex_q[0] <= cfg_i.base_qindex;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lambda_run_q   <= 1'b0;
      lambda_issue_q <= '0;
      lambda_valid_q <= '0;
      lambda_index_q <= '0;
    end else begin
      if (pipe_start_i) begin
        lambda_run_q   <= 1'b1;
        lambda_issue_q <= '0;
      end else if (lambda_run_q) begin
        lambda_issue_q <= lambda_issue_q + 1'b1;
        if (lambda_issue_q == (TABLE_W + 1)'(TABLE_N - 1)) begin
          lambda_run_q <= 1'b0;
        end
      end
      lambda_valid_q    <= {lambda_valid_q[0], lambda_run_q && !pipe_start_i};
      lambda_index_q[0] <= lambda_issue_q[TABLE_W-1:0];
      lambda_index_q[1] <= lambda_index_q[0];
    end
  end

  assign satd_next = 5'(((QSTEP_W + 4)'(dcq_q) * (QSTEP_W + 4)'(11)) >> 10) + 5'd2;

  always_ff @(posedge clk_i) begin
    if (lambda_run_q) begin
      dcq_q <= dc_q(qindex_q[lambda_issue_q[TABLE_W-1:0]]);
    end
    if (lambda_valid_q[0]) begin
      dcq_square_q <= dcq_q * dcq_q;
      satd_stage_q <= satd_next;
    end
    if (lambda_valid_q[1]) begin
      rdmult_q[lambda_index_q[1]] <=
          RDMULT_W'(((2 * QSTEP_W + 6)'(dcq_square_q) * (2 * QSTEP_W + 6)'(59)) >> 4);
      satd_lambda_q[lambda_index_q[1]] <= satd_stage_q;
    end
  end

  assign lambda_ready = !lambda_run_q && (lambda_valid_q == '0) && !pipe_start_i;

  // ===========================================================================
  // Segment map of the SB
  // ===========================================================================
  logic [SB_MI*SB_MI-1:0][SEG_W-1:0] unit_seg;  // Morton order
  logic                              map_ready;

  if (ROI_EN) begin : g_map
    // Merged view of a region: any unit in_frame the frame, all in one segment
    typedef struct packed {
      logic             in_frame;
      logic             uniform;
      logic [SEG_W-1:0] seg;
    } region_t;

    function automatic region_t merge(input region_t a, input region_t b);
      region_t m;
      if (!a.in_frame) begin
        m = b;
      end else if (!b.in_frame) begin
        m = a;
      end else begin
        m.in_frame = 1'b1;
        m.uniform  = a.uniform && b.uniform && (a.seg == b.seg);
        m.seg      = a.seg;
      end
      return m;
    endfunction

    // Morton index of a unit from its row and column
    function automatic logic [5:0] morton(input logic [2:0] r, input logic [2:0] c);
      return {r[2], c[2], r[1], c[1], r[0], c[0]};
    endfunction

    localparam int unsigned SETTLE = 5;

    wv_roi_rect_t [          ROI_MAX-1:0]            rect_q;
    logic         [          ROI_MAX-1:0]            rect_on_q;
    logic         [          ROI_MAX-1:0][SB_MI-1:0] row_hit_q;
    logic         [          ROI_MAX-1:0][SB_MI-1:0] col_hit_q;
    logic         [            SB_MI-1:0]            row_inside_q;
    logic         [            SB_MI-1:0]            col_inside_q;
    region_t      [      SB_MI*SB_MI-1:0]            unit_q;
    region_t      [                 15:0]            l2_q;
    region_t      [                  3:0]            l1_q;
    logic         [                 15:0][      2:0] l2_ok_q;
    logic         [                  3:0][      2:0] l1_ok_q;
    logic         [                  2:0]            l0_ok_q;
    logic         [SB_ROW_W+SB_COL_W-1:0]            position_q;
    logic         [                  2:0]            settle_q;

    // Rectangles of the frame
    always_ff @(posedge clk_i) begin
      if (pipe_start_i) begin
        for (int r = 0; r < ROI_MAX; r++) begin
          rect_q[r]    <= wv_roi_rect_t'(cfg_i.roi_rect[r]);
          rect_on_q[r] <= cfg_i.seg_enable && (3'(r) < cfg_i.roi_count);
        end
      end
    end

    // Rows and columns of the SB in_frame each rectangle
    always_ff @(posedge clk_i) begin
      for (int i = 0; i < SB_MI; i++) begin
        logic [9:0] row;
        logic [9:0] col;
        row = 10'({sb_row_i, 3'(i)});
        col = 10'({sb_col_i, 3'(i)});
        for (int r = 0; r < ROI_MAX; r++) begin
          row_hit_q[r][i] <= rect_on_q[r] && (row >= rect_q[r].y0) && (row < rect_q[r].y1);
          col_hit_q[r][i] <= rect_on_q[r] && (col >= rect_q[r].x0) && (col < rect_q[r].x1);
        end
        row_inside_q[i] <= (MI_ROW_W + 1)'(row) < (MI_ROW_W + 1)'(mi_rows_i);
        col_inside_q[i] <= (MI_COL_W + 1)'(col) < (MI_COL_W + 1)'(mi_cols_i);
      end
    end

    // Segment of each 8x8 unit, the highest rectangle winning
    always_ff @(posedge clk_i) begin
      for (int i = 0; i < SB_MI; i++) begin
        for (int j = 0; j < SB_MI; j++) begin
          region_t unit;
          unit.in_frame = row_inside_q[i] && col_inside_q[j];
          unit.uniform  = 1'b1;
          unit.seg      = '0;
          for (int r = 0; r < ROI_MAX; r++) begin
            if (row_hit_q[r][i] && col_hit_q[r][j]) begin
              unit.seg = SEG_W'(r + 1);
            end
          end
          unit_q[morton(3'(i), 3'(j))] <= unit;
        end
      end
    end

    // Options of each node: whole, top and bottom, left and right halves
    function automatic logic [2:0] node_ok(input region_t [3:0] child);
      logic none_ok;
      logic horz_ok;
      logic vert_ok;
      none_ok = merge(merge(child[0], child[1]), merge(child[2], child[3])).uniform;
      horz_ok = merge(child[0], child[1]).uniform && merge(child[2], child[3]).uniform;
      vert_ok = merge(child[0], child[2]).uniform && merge(child[1], child[3]).uniform;
      return {none_ok, horz_ok, vert_ok};
    endfunction

    function automatic region_t node_region(input region_t [3:0] child);
      region_t whole;
      whole = merge(merge(child[0], child[1]), merge(child[2], child[3]));
      if (!whole.in_frame) begin
        whole.uniform = 1'b1;
      end
      return whole;
    endfunction

    always_ff @(posedge clk_i) begin
      for (int k = 0; k < 16; k++) begin
        l2_q[k]    <= node_region(unit_q[4*k+:4]);
        l2_ok_q[k] <= node_ok(unit_q[4*k+:4]);
      end
      for (int k = 0; k < 4; k++) begin
        l1_q[k]    <= node_region(l2_q[4*k+:4]);
        l1_ok_q[k] <= node_ok(l2_q[4*k+:4]);
      end
      l0_ok_q <= node_ok(l1_q);
    end

    // The map is ready a fixed number of cycles after the SB or the frame
    // changes, so the sequencer holds the SB's start until then.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        position_q <= '0;
        settle_q   <= '0;
      end else begin
        position_q <= {sb_row_i, sb_col_i};
        if (pipe_start_i || (position_q != {sb_row_i, sb_col_i})) begin
          settle_q <= '0;
        end else if (settle_q != 3'(SETTLE)) begin
          settle_q <= settle_q + 1'b1;
        end
      end
    end

    assign map_ready = (settle_q == 3'(SETTLE)) && (position_q == {sb_row_i, sb_col_i});

    for (genvar u = 0; u < SB_MI * SB_MI; u++) begin : g_unit
      assign unit_seg[u] = unit_q[u].seg;
    end

    always_comb begin
      unique case (node_level_i)
        3'd0:    {none_ok_o, horz_ok_o, vert_ok_o} = l0_ok_q;
        3'd1:    {none_ok_o, horz_ok_o, vert_ok_o} = l1_ok_q[node_z_i[5:4]];
        3'd2:    {none_ok_o, horz_ok_o, vert_ok_o} = l2_ok_q[node_z_i[5:2]];
        default: {none_ok_o, horz_ok_o, vert_ok_o} = 3'b111;
      endcase
    end
  end else begin : g_no_map
    logic unused;
    assign unused    = ^{sb_col_i, sb_row_i, mi_cols_i, mi_rows_i, node_level_i, item_wr_i};
    assign unit_seg  = '0;
    assign map_ready = 1'b1;
    assign none_ok_o = 1'b1;
    assign horz_ok_o = 1'b1;
    assign vert_ok_o = 1'b1;
  end

  assign ready_o = lambda_ready && map_ready;

  // ===========================================================================
  // Lambda of the node and the block
  // ===========================================================================
  logic [ TABLE_W-1:0] node_seg;
  logic [ TABLE_W-1:0] block_seg;
  logic [RDMULT_W-1:0] node_rdmult_q;
  logic [QINDEX_W-1:0] block_qindex_q;
  logic [RDMULT_W-1:0] block_rdmult_q;
  logic [         4:0] block_satd_lambda_q;

  assign node_seg = TABLE_W'(unit_seg[{
    node_r_i[2], node_c_i[2], node_r_i[1], node_c_i[1], node_r_i[0], node_c_i[0]
  }]);
  assign block_seg = TABLE_W'(unit_seg[{
    block_r_i[2], block_c_i[2], block_r_i[1], block_c_i[1], block_r_i[0], block_c_i[0]
  }]);

  // A block's values trail its shape by a cycle, and the block engine uses
  // them only after its candidate reads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_rdmult_q       <= '0;
      block_qindex_q      <= '0;
      block_rdmult_q      <= '0;
      block_satd_lambda_q <= '0;
    end else begin
      node_rdmult_q       <= rdmult_q[node_seg];
      block_qindex_q      <= qindex_q[block_seg];
      block_rdmult_q      <= rdmult_q[block_seg];
      block_satd_lambda_q <= satd_lambda_q[block_seg];
    end
  end

  assign node_rdmult_o       = node_rdmult_q;
  assign block_qindex_o      = block_qindex_q;
  assign block_rdmult_o      = block_rdmult_q;
  assign block_satd_lambda_o = block_satd_lambda_q;

  // ===========================================================================
  // Segment of each block item and the counts of the frame
  // ===========================================================================
  wv_item_block_t block_item;
  logic [SEG_W-1:0] item_seg;

  assign block_item = wv_item_block_t'(item_data_i);
  assign item_seg = unit_seg[{
    block_item.mi_row[2],
    block_item.mi_col[2],
    block_item.mi_row[1],
    block_item.mi_col[1],
    block_item.mi_row[0],
    block_item.mi_col[0]
  }];

  always_comb begin
    wv_item_block_t patched;
    patched        = block_item;
    patched.seg_id = item_seg;
    item_data_o    = item_data_i;
    if (ROI_EN && block_item.kind == ITEM_BLOCK) begin
      item_data_o = ITEM_W'(patched);
    end
  end

  if (ROI_EN) begin : g_count
    logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (pipe_start_i) begin
        count_q <= '0;
      end else if (item_wr_i && block_item.kind == ITEM_BLOCK) begin
        count_q[item_seg] <= count_q[item_seg] + 1'b1;
      end
    end

    assign seg_count_o = count_q;
  end else begin : g_no_count
    assign seg_count_o = '0;
  end

endmodule : wv_md_seg
