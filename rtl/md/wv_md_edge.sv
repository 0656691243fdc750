// =============================================================================
// wv_md_edge.sv : reconstructed edges of one plane for prediction
// =============================================================================

// The working copy follows the candidate being tried and the committed copy
// holds the decoded state. Cells keep the bottom-right pixel of every 4x4
// unit, which is the above-left pixel of the unit diagonally below it.
module wv_md_edge
  import wv_pkg::*;
  import wv_md_pkg::*;
#(
    parameter int unsigned SIZE = 64
) (
    input  logic                              clk_i,
    // SB boundaries
    input  logic                              sb_start_i,
    input  logic        [      SIZE-1:0][7:0] sb_above_i,
    // copies
    input  logic                              restore_i,
    input  logic                              commit_i,
    input  wv_md_copy_t                       copy_i,
    // gather for the transform block being requested
    input  logic        [     PIX_W-1:0]      gather_x_i,
    input  logic        [     PIX_W-1:0]      gather_y_i,
    input  logic        [    LANE_W-1:0]      gather_lane_i,
    output logic        [          63:0][7:0] above_o,
    output logic        [          31:0][7:0] left_o,
    output logic        [           7:0]      above_left_o,
    // recon beats of the oldest transform block in flight
    input  logic        [     PIX_W-1:0]      txb_x_i,
    input  logic        [     PIX_W-1:0]      txb_y_i,
    input  wv_tx_size_e                       txb_tx_i,
    input  logic                              rec_valid_i,
    input  logic        [    LANE_W-1:0]      rec_lane_i,
    input  logic        [TXB_BEAT_W-1:0]      rec_beat_i,
    input  logic        [          31:0][7:0] rec_data_i,
    // committed bottom row for the line buffer
    output logic        [      SIZE-1:0][7:0] bottom_o
);

  localparam int unsigned CELLS = SIZE / 4;
  localparam int unsigned CELL_W = $clog2(CELLS);
  localparam int unsigned INDEX_W = $clog2(SIZE);

  // ===========================================================================
  // Storage
  // ===========================================================================
  logic [ SIZE-1:0][      7:0]      sb_above_q;
  logic [ SIZE-1:0][      7:0]      sb_left_q;
  logic [      7:0]                 sb_corner_q;
  logic [ SIZE-1:0][      7:0]      wrk_above_q;
  logic [ SIZE-1:0][      7:0]      wrk_left_q;
  logic [CELLS-1:0][CELLS-1:0][7:0] wrk_cell_q;
  logic [ SIZE-1:0][      7:0]      com_above_q;
  logic [ SIZE-1:0][      7:0]      com_left_q;
  logic [CELLS-1:0][CELLS-1:0][7:0] com_cell_q;

  assign bottom_o = com_above_q;

  // Start and best copies of node levels 1 to 3, for the search. Level 0
  // starts from the committed copy.
  logic [LEVELS-1:1][ SIZE-1:0][      7:0]      load_above;
  logic [LEVELS-1:1][ SIZE-1:0][      7:0]      load_left;
  logic [LEVELS-1:1][CELLS-1:0][CELLS-1:0][7:0] load_cell;
  logic                                         copy_upper;

  assign copy_upper = (copy_i.level != '0);

  for (genvar level = 1; level < LEVELS; level++) begin : g_copy
    wv_md_edge_copy #(
        .SIZE (SIZE),
        .LEVEL(level)
    ) u_copy (
        .clk_i       (clk_i),
        .copy_i      (copy_i),
        .wrk_above_i (wrk_above_q),
        .wrk_left_i  (wrk_left_q),
        .wrk_cell_i  (wrk_cell_q),
        .load_above_o(load_above[level]),
        .load_left_o (load_left[level]),
        .load_cell_o (load_cell[level])
    );
  end

  // ===========================================================================
  // Option lanes of an 8x8 node
  // ===========================================================================
  logic [LANES-1:0][ SIZE-1:0][      7:0]      view_above;
  logic [LANES-1:0][ SIZE-1:0][      7:0]      view_left;
  logic [LANES-1:0][CELLS-1:0][CELLS-1:0][7:0] view_cell;

  assign view_above[0] = wrk_above_q;
  assign view_left[0]  = wrk_left_q;
  assign view_cell[0]  = wrk_cell_q;

  // Lane 3 also runs VERT of 16x16 and 32x32 nodes, so its copy spans half
  // the SB.
  function automatic int unsigned lane_span(input int unsigned lane);
    return (lane == LANES - 1) ? SIZE / 2 : SIZE / 8;
  endfunction

  for (genvar lane = 1; lane < LANES; lane++) begin : g_lane
    wv_md_edge_lane #(
        .SIZE(SIZE),
        .SPAN(lane_span(lane))
    ) u_lane (
        .clk_i       (clk_i),
        .save_i      (copy_i.lane_save),
        .node_level_i(copy_i.level),
        .node_r_i    (copy_i.row),
        .node_c_i    (copy_i.col),
        .wrk_above_i (wrk_above_q),
        .wrk_left_i  (wrk_left_q),
        .wrk_cell_i  (wrk_cell_q),
        .rec_valid_i (rec_valid_i && rec_lane_i == LANE_W'(lane)),
        .txb_x_i     (txb_x_i),
        .txb_y_i     (txb_y_i),
        .txb_tx_i    (txb_tx_i),
        .rec_beat_i  (rec_beat_i),
        .rec_data_i  (rec_data_i),
        .view_above_o(view_above[lane]),
        .view_left_o (view_left[lane]),
        .view_cell_o (view_cell[lane])
    );
  end

  // ===========================================================================
  // Working copy
  // ===========================================================================
  logic [ SIZE-1:0][      7:0]      next_above;
  logic [ SIZE-1:0][      7:0]      next_left;
  logic [CELLS-1:0][CELLS-1:0][7:0] next_cell;

  wv_md_edge_write #(
      .SIZE(SIZE)
  ) u_write (
      .above_i   (wrk_above_q),
      .left_i    (wrk_left_q),
      .cell_i    (wrk_cell_q),
      .txb_x_i   (txb_x_i),
      .txb_y_i   (txb_y_i),
      .txb_tx_i  (txb_tx_i),
      .rec_beat_i(rec_beat_i),
      .rec_data_i(rec_data_i),
      .above_o   (next_above),
      .left_o    (next_left),
      .cell_o    (next_cell)
  );

  always_ff @(posedge clk_i) begin
    if (sb_start_i || restore_i || (copy_i.start_load && !copy_upper)) begin
      wrk_above_q <= sb_start_i ? sb_above_i : com_above_q;
      wrk_left_q  <= com_left_q;
      wrk_cell_q  <= com_cell_q;
    end else if (copy_i.start_load || (copy_i.best_load && copy_upper)) begin
      wrk_above_q <= load_above[copy_i.level];
      wrk_left_q  <= load_left[copy_i.level];
      wrk_cell_q  <= load_cell[copy_i.level];
    end else if (copy_i.lane_load) begin
      wrk_above_q <= view_above[copy_i.lane];
      wrk_left_q  <= view_left[copy_i.lane];
      wrk_cell_q  <= view_cell[copy_i.lane];
    end else if (rec_valid_i && rec_lane_i == '0) begin
      wrk_above_q <= next_above;
      wrk_left_q  <= next_left;
      wrk_cell_q  <= next_cell;
    end
  end

  // ===========================================================================
  // Committed copy and SB neighbours
  // ===========================================================================
  // The left column of the next SB is this SB's committed right edge, and
  // the corner is the last pixel of the previous SB's above row, taken before
  // the reload.
  always_ff @(posedge clk_i) begin
    if (sb_start_i) begin
      sb_above_q  <= sb_above_i;
      sb_corner_q <= sb_above_q[SIZE-1];
      sb_left_q   <= com_left_q;
      com_above_q <= sb_above_i;
    end else if (commit_i) begin
      com_above_q <= wrk_above_q;
      com_left_q  <= wrk_left_q;
      com_cell_q  <= wrk_cell_q;
    end
  end

  // ===========================================================================
  // Gather
  // ===========================================================================
  logic [ SIZE-1:0][      7:0]      gather_above;
  logic [ SIZE-1:0][      7:0]      gather_left;
  logic [CELLS-1:0][CELLS-1:0][7:0] gather_cell;

  assign gather_above = view_above[gather_lane_i];
  assign gather_left  = view_left[gather_lane_i];
  assign gather_cell  = view_cell[gather_lane_i];

  always_comb begin
    for (int pos = 0; pos < 64; pos++) begin
      above_o[pos] = (7'(gather_x_i) + 7'(pos) < 7'(SIZE)) ? gather_above[INDEX_W'(7'(gather_x_i) + 7'(pos))] : 8'd0;
    end
    for (int pos = 0; pos < 32; pos++) begin
      left_o[pos] = (7'(gather_y_i) + 7'(pos) < 7'(SIZE)) ? gather_left[INDEX_W'(7'(gather_y_i) + 7'(pos))] : 8'd0;
    end
    if (gather_y_i == '0) begin
      above_left_o = (gather_x_i == '0) ? sb_corner_q : sb_above_q[INDEX_W'(gather_x_i-1'b1)];
    end else if (gather_x_i == '0) begin
      above_left_o = sb_left_q[INDEX_W'(gather_y_i-1'b1)];
    end else begin
      above_left_o = gather_cell[CELL_W'((gather_y_i-1'b1)>>2)][CELL_W'((gather_x_i-1'b1)>>2)];
    end
  end

endmodule : wv_md_edge
