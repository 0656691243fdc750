// =============================================================================
// wv_md_edge_lane.sv : 8x8 node edges of one option lane
// =============================================================================

// A lane sees the working edges outside the node and its own copy of the
// node's square inside, so its options never disturb the working state.
module wv_md_edge_lane
  import wv_pkg::*;
  import wv_md_pkg::*;
#(
    parameter int unsigned SIZE = 64
) (
    input  logic                                          clk_i,
    input  logic                                          save_i,
    input  logic        [           2:0]                  node_r_i,
    input  logic        [           2:0]                  node_c_i,
    // working edges
    input  logic        [      SIZE-1:0]          [7:0] wrk_above_i,
    input  logic        [      SIZE-1:0]          [7:0] wrk_left_i,
    input  logic        [    SIZE/4-1:0][SIZE/4-1:0][7:0] wrk_cell_i,
    // recon beats of this lane
    input  logic                                          rec_valid_i,
    input  logic        [     PIX_W-1:0]                  txb_x_i,
    input  logic        [     PIX_W-1:0]                  txb_y_i,
    input  wv_tx_size_e                                   txb_tx_i,
    input  logic        [TXB_BEAT_W-1:0]                  rec_beat_i,
    input  logic        [          31:0]          [7:0] rec_data_i,
    // edges as the lane sees them
    output logic        [      SIZE-1:0]          [7:0] view_above_o,
    output logic        [      SIZE-1:0]          [7:0] view_left_o,
    output logic        [    SIZE/4-1:0][SIZE/4-1:0][7:0] view_cell_o
);

  localparam int unsigned CELLS = SIZE / 4;
  localparam int unsigned NODE = SIZE / 8;
  localparam int unsigned NODE_CELLS = NODE / 4;
  localparam int unsigned INDEX_W = $clog2(SIZE);
  localparam int unsigned CELL_W = $clog2(CELLS);

  logic [      NODE-1:0][           7:0]      above_q;
  logic [      NODE-1:0][           7:0]      left_q;
  logic [NODE_CELLS-1:0][NODE_CELLS-1:0][7:0] cell_q;
  logic [   INDEX_W-1:0]                      x0;
  logic [   INDEX_W-1:0]                      y0;
  logic [    CELL_W-1:0]                      cell_x0;
  logic [    CELL_W-1:0]                      cell_y0;

  assign x0      = INDEX_W'(32'(node_c_i) * NODE);
  assign y0      = INDEX_W'(32'(node_r_i) * NODE);
  assign cell_x0 = CELL_W'(x0 >> 2);
  assign cell_y0 = CELL_W'(y0 >> 2);

  // ===========================================================================
  // View
  // ===========================================================================
  always_comb begin
    view_above_o = wrk_above_i;
    view_left_o  = wrk_left_i;
    view_cell_o  = wrk_cell_i;
    for (int pos = 0; pos < NODE; pos++) begin
      view_above_o[x0+INDEX_W'(pos)] = above_q[pos];
      view_left_o[y0+INDEX_W'(pos)]  = left_q[pos];
    end
    for (int row = 0; row < NODE_CELLS; row++) begin
      for (int col = 0; col < NODE_CELLS; col++) begin
        view_cell_o[cell_y0+CELL_W'(row)][cell_x0+CELL_W'(col)] = cell_q[row][col];
      end
    end
  end

  // ===========================================================================
  // Square
  // ===========================================================================
  logic [  SIZE-1:0][       7:0]      next_above;
  logic [  SIZE-1:0][       7:0]      next_left;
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

  always_ff @(posedge clk_i) begin
    if (save_i || rec_valid_i) begin
      for (int pos = 0; pos < NODE; pos++) begin
        above_q[pos] <= save_i ? wrk_above_i[x0+INDEX_W'(pos)] : next_above[x0+INDEX_W'(pos)];
        left_q[pos]  <= save_i ? wrk_left_i[y0+INDEX_W'(pos)] : next_left[y0+INDEX_W'(pos)];
      end
      for (int row = 0; row < NODE_CELLS; row++) begin
        for (int col = 0; col < NODE_CELLS; col++) begin
          cell_q[row][col] <= save_i ? wrk_cell_i[cell_y0+CELL_W'(row)][cell_x0+CELL_W'(col)]
                                     : next_cell[cell_y0+CELL_W'(row)][cell_x0+CELL_W'(col)];
        end
      end
    end
  end

endmodule : wv_md_edge_lane
