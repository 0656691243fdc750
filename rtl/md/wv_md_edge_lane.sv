// =============================================================================
// wv_md_edge_lane.sv : node edges of one option lane
// =============================================================================

// A lane sees the working edges outside its node and its own copy of the
// node's square inside, so its option never disturbs the working state.
// The square is placed as the copy is taken and holds until the next one.
module wv_md_edge_lane
  import wv_pkg::*;
  import wv_md_pkg::*;
#(
    parameter int unsigned SIZE = 64,
    parameter int unsigned SPAN = 8    // largest node side in pixels of the plane
) (
    input  logic                                          clk_i,
    input  logic                                          save_i,
    input  logic        [           1:0]                  node_level_i,
    input  logic        [           2:0]                  node_r_i,
    input  logic        [           2:0]                  node_c_i,
    // working edges
    input  logic        [      SIZE-1:0][       7:0]      wrk_above_i,
    input  logic        [      SIZE-1:0][       7:0]      wrk_left_i,
    input  logic        [    SIZE/4-1:0][SIZE/4-1:0][7:0] wrk_cell_i,
    // recon beats of this lane
    input  logic                                          rec_valid_i,
    input  logic        [     PIX_W-1:0]                  txb_x_i,
    input  logic        [     PIX_W-1:0]                  txb_y_i,
    input  wv_tx_size_e                                   txb_tx_i,
    input  logic        [TXB_BEAT_W-1:0]                  rec_beat_i,
    input  logic        [          31:0][       7:0]      rec_data_i,
    // edges as the lane sees them
    output logic        [      SIZE-1:0][       7:0]      view_above_o,
    output logic        [      SIZE-1:0][       7:0]      view_left_o,
    output logic        [    SIZE/4-1:0][SIZE/4-1:0][7:0] view_cell_o
);

  localparam int unsigned CELLS = SIZE / 4;
  localparam int unsigned SPAN_CELLS = SPAN / 4;
  localparam int unsigned INDEX_W = $clog2(SIZE);
  localparam int unsigned CELL_W = $clog2(CELLS);

  logic [      SPAN-1:0][           7:0]      above_q;
  logic [      SPAN-1:0][           7:0]      left_q;
  logic [SPAN_CELLS-1:0][SPAN_CELLS-1:0][7:0] cell_q;
  logic [   INDEX_W-1:0]                      x0_q;
  logic [   INDEX_W-1:0]                      y0_q;
  logic [     INDEX_W:0]                      side_q;
  logic [   INDEX_W-1:0]                      x0;
  logic [   INDEX_W-1:0]                      y0;
  logic [     INDEX_W:0]                      side;
  logic [    CELL_W-1:0]                      cell_x0;
  logic [    CELL_W-1:0]                      cell_y0;

  // Node origin and side in the plane: 8 pixels an mi in luma, 4 in chroma
  assign x0      = INDEX_W'(32'(node_c_i) * (SIZE / 8));
  assign y0      = INDEX_W'(32'(node_r_i) * (SIZE / 8));
  assign side    = (INDEX_W + 1)'(SIZE) >> node_level_i;
  assign cell_x0 = CELL_W'(x0_q >> 2);
  assign cell_y0 = CELL_W'(y0_q >> 2);

  always_ff @(posedge clk_i) begin
    if (save_i) begin
      x0_q   <= x0;
      y0_q   <= y0;
      side_q <= side;
    end
  end

  // ===========================================================================
  // View
  // ===========================================================================
  always_comb begin
    view_above_o = wrk_above_i;
    view_left_o  = wrk_left_i;
    view_cell_o  = wrk_cell_i;
    for (int pos = 0; pos < SPAN; pos++) begin
      if ((INDEX_W + 1)'(pos) < side_q) begin
        view_above_o[x0_q+INDEX_W'(pos)] = above_q[pos];
        view_left_o[y0_q+INDEX_W'(pos)]  = left_q[pos];
      end
    end
    for (int row = 0; row < SPAN_CELLS; row++) begin
      for (int col = 0; col < SPAN_CELLS; col++) begin
        if ((INDEX_W + 1)'(row * 4) < side_q && (INDEX_W + 1)'(col * 4) < side_q) begin
          view_cell_o[cell_y0+CELL_W'(row)][cell_x0+CELL_W'(col)] = cell_q[row][col];
        end
      end
    end
  end

  // ===========================================================================
  // Square
  // ===========================================================================
  logic [ SIZE-1:0][      7:0]      next_above;
  logic [ SIZE-1:0][      7:0]      next_left;
  logic [CELLS-1:0][CELLS-1:0][7:0] next_cell;

  wv_md_edge_write #(
      .SIZE(SIZE)
  ) u_write (
      .above_i   (view_above_o),
      .left_i    (view_left_o),
      .cell_i    (view_cell_o),
      .txb_x_i   (txb_x_i),
      .txb_y_i   (txb_y_i),
      .txb_tx_i  (txb_tx_i),
      .rec_beat_i(rec_beat_i),
      .rec_data_i(rec_data_i),
      .above_o   (next_above),
      .left_o    (next_left),
      .cell_o    (next_cell)
  );

  // A copy takes the whole span from the new origin, which holds the node's
  // square whatever its level.
  always_ff @(posedge clk_i) begin
    if (save_i) begin
      for (int pos = 0; pos < SPAN; pos++) begin
        above_q[pos] <= wrk_above_i[x0+INDEX_W'(pos)];
        left_q[pos]  <= wrk_left_i[y0+INDEX_W'(pos)];
      end
      for (int row = 0; row < SPAN_CELLS; row++) begin
        for (int col = 0; col < SPAN_CELLS; col++) begin
          cell_q[row][col] <= wrk_cell_i[CELL_W'(y0>>2)+CELL_W'(row)][CELL_W'(x0>>2)+CELL_W'(col)];
        end
      end
    end else if (rec_valid_i) begin
      for (int pos = 0; pos < SPAN; pos++) begin
        above_q[pos] <= next_above[x0_q+INDEX_W'(pos)];
        left_q[pos]  <= next_left[y0_q+INDEX_W'(pos)];
      end
      for (int row = 0; row < SPAN_CELLS; row++) begin
        for (int col = 0; col < SPAN_CELLS; col++) begin
          cell_q[row][col] <= next_cell[cell_y0+CELL_W'(row)][cell_x0+CELL_W'(col)];
        end
      end
    end
  end

endmodule : wv_md_edge_lane
