// =============================================================================
// wv_md_edge_copy.sv : start and best edges of one node level
// =============================================================================

// An option of a node changes the working edges only over the node's own
// columns, rows and 4x4 cells, so each copy holds just that square.
module wv_md_edge_copy
  import wv_pkg::*;
  import wv_md_pkg::*;
#(
    parameter int unsigned SIZE  = 64,
    parameter int unsigned LEVEL = 1
) (
    input  logic                                      clk_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the edges decide when a load applies
    input  wv_md_copy_t                               copy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [  SIZE-1:0][       7:0]      wrk_above_i,
    input  logic        [  SIZE-1:0][       7:0]      wrk_left_i,
    input  logic        [SIZE/4-1:0][SIZE/4-1:0][7:0] wrk_cell_i,
    output logic        [  SIZE-1:0][       7:0]      load_above_o,
    output logic        [  SIZE-1:0][       7:0]      load_left_o,
    output logic        [SIZE/4-1:0][SIZE/4-1:0][7:0] load_cell_o
);

  localparam int unsigned CELLS = SIZE / 4;
  localparam int unsigned NODE = SIZE >> LEVEL;
  localparam int unsigned NODE_CELLS = NODE / 4;
  localparam int unsigned INDEX_W = $clog2(SIZE);
  localparam int unsigned CELL_W = $clog2(CELLS);

  logic [      NODE-1:0][           7:0]      start_above_q;
  logic [      NODE-1:0][           7:0]      start_left_q;
  logic [NODE_CELLS-1:0][NODE_CELLS-1:0][7:0] start_cell_q;
  logic [      NODE-1:0][           7:0]      best_above_q;
  logic [      NODE-1:0][           7:0]      best_left_q;
  logic [NODE_CELLS-1:0][NODE_CELLS-1:0][7:0] best_cell_q;
  logic [   INDEX_W-1:0]                      x0;
  logic [   INDEX_W-1:0]                      y0;
  logic [    CELL_W-1:0]                      cell_x0;
  logic [    CELL_W-1:0]                      cell_y0;
  logic                                       here;

  // Node origin in the plane: 8 pixels an mi in luma, 4 in chroma
  assign x0      = INDEX_W'(32'(copy_i.col) * (SIZE / 8));
  assign y0      = INDEX_W'(32'(copy_i.row) * (SIZE / 8));
  assign cell_x0 = CELL_W'(x0 >> 2);
  assign cell_y0 = CELL_W'(y0 >> 2);
  assign here    = (copy_i.level == 2'(LEVEL));

  // ===========================================================================
  // Copies
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    for (int pos = 0; pos < NODE; pos++) begin
      if (here && copy_i.start_save) begin
        start_above_q[pos] <= wrk_above_i[x0+INDEX_W'(pos)];
        start_left_q[pos]  <= wrk_left_i[y0+INDEX_W'(pos)];
      end
      if (here && copy_i.best_save) begin
        best_above_q[pos] <= wrk_above_i[x0+INDEX_W'(pos)];
        best_left_q[pos]  <= wrk_left_i[y0+INDEX_W'(pos)];
      end
    end
    for (int row = 0; row < NODE_CELLS; row++) begin
      for (int col = 0; col < NODE_CELLS; col++) begin
        if (here && copy_i.start_save) begin
          start_cell_q[row][col] <= wrk_cell_i[cell_y0+CELL_W'(row)][cell_x0+CELL_W'(col)];
        end
        if (here && copy_i.best_save) begin
          best_cell_q[row][col] <= wrk_cell_i[cell_y0+CELL_W'(row)][cell_x0+CELL_W'(col)];
        end
      end
    end
  end

  // ===========================================================================
  // Working edges with the node's square taken from a copy
  // ===========================================================================
  always_comb begin
    load_above_o = wrk_above_i;
    load_left_o  = wrk_left_i;
    load_cell_o  = wrk_cell_i;
    for (int pos = 0; pos < NODE; pos++) begin
      load_above_o[x0+INDEX_W'(pos)] = copy_i.start_load ? start_above_q[pos] : best_above_q[pos];
      load_left_o[y0+INDEX_W'(pos)]  = copy_i.start_load ? start_left_q[pos] : best_left_q[pos];
    end
    for (int row = 0; row < NODE_CELLS; row++) begin
      for (int col = 0; col < NODE_CELLS; col++) begin
        load_cell_o[cell_y0+CELL_W'(row)][cell_x0+CELL_W'(col)] =
            copy_i.start_load ? start_cell_q[row][col] : best_cell_q[row][col];
      end
    end
  end

endmodule : wv_md_edge_copy
