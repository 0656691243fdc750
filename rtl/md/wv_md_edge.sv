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
    output logic        [          63:0][7:0] above_o,
    output logic        [          31:0][7:0] left_o,
    output logic        [           7:0]      above_left_o,
    // recon beats of the oldest transform block in flight
    input  logic        [     PIX_W-1:0]      txb_x_i,
    input  logic        [     PIX_W-1:0]      txb_y_i,
    input  wv_tx_size_e                       txb_tx_i,
    input  logic                              rec_valid_i,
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
  // Beat geometry
  // ===========================================================================
  logic [6:0] size;
  logic [2:0] rows_per_beat;
  logic [6:0] beat_row0;
  logic       beat_bottom;

  assign size = 7'd4 << txb_tx_i;

  always_comb begin
    unique case (txb_tx_i)
      TX_4X4, TX_8X8: rows_per_beat = 3'd4;
      TX_16X16:       rows_per_beat = 3'd2;
      default:        rows_per_beat = 3'd1;
    endcase
  end

  assign beat_row0   = 7'(txb_y_i) + 7'(rec_beat_i) * 7'(rows_per_beat);
  assign beat_bottom = (rec_beat_i == txb_last_beat(txb_tx_i));

  // ===========================================================================
  // Working copy
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (sb_start_i || restore_i || (copy_i.start_load && !copy_upper)) begin
      wrk_above_q <= sb_start_i ? sb_above_i : com_above_q;
      wrk_left_q  <= com_left_q;
      wrk_cell_q  <= com_cell_q;
    end else if (copy_i.start_load || (copy_i.best_load && copy_upper)) begin
      wrk_above_q <= load_above[copy_i.level];
      wrk_left_q  <= load_left[copy_i.level];
      wrk_cell_q  <= load_cell[copy_i.level];
    end else if (rec_valid_i) begin
      for (int row = 0; row < SIZE; row++) begin
        if (7'(row) >= beat_row0 && 7'(row) < beat_row0 + 7'(rows_per_beat)) begin
          wrk_left_q[row] <= rec_data_i[5'((7'(row)-beat_row0)*size+size-7'd1)];
        end
      end
      if (beat_bottom) begin
        for (int col = 0; col < SIZE; col++) begin
          if (7'(col) >= 7'(txb_x_i) && 7'(col) < 7'(txb_x_i) + size) begin
            wrk_above_q[col] <= rec_data_i[5'(7'(rows_per_beat-3'd1)*size+7'(col)-7'(txb_x_i))];
          end
        end
      end
      for (int cr = 0; cr < CELLS; cr++) begin
        for (int cc = 0; cc < CELLS; cc++) begin
          if (7'(cc * 4 + 3) == 7'(txb_x_i) + size - 7'd1
              && 7'(cr * 4 + 3) >= beat_row0
              && 7'(cr * 4 + 3) < beat_row0 + 7'(rows_per_beat)) begin
            wrk_cell_q[cr][cc] <= rec_data_i[5'((7'(cr*4+3)-beat_row0)*size+size-7'd1)];
          end else if (beat_bottom
                       && 7'(cr * 4 + 3) == 7'(txb_y_i) + size - 7'd1
                       && 7'(cc * 4) >= 7'(txb_x_i)
                       && 7'(cc * 4) < 7'(txb_x_i) + size) begin
            wrk_cell_q[cr][cc] <= rec_data_i[5'(7'(rows_per_beat - 3'd1) * size + 7'(cc * 4 + 3) - 7'(txb_x_i))];
          end
        end
      end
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
  always_comb begin
    for (int pos = 0; pos < 64; pos++) begin
      above_o[pos] = (7'(gather_x_i) + 7'(pos) < 7'(SIZE)) ? wrk_above_q[INDEX_W'(7'(gather_x_i) + 7'(pos))] : 8'd0;
    end
    for (int pos = 0; pos < 32; pos++) begin
      left_o[pos] = (7'(gather_y_i) + 7'(pos) < 7'(SIZE)) ? wrk_left_q[INDEX_W'(7'(gather_y_i) + 7'(pos))] : 8'd0;
    end
    if (gather_y_i == '0) begin
      above_left_o = (gather_x_i == '0) ? sb_corner_q : sb_above_q[INDEX_W'(gather_x_i-1'b1)];
    end else if (gather_x_i == '0) begin
      above_left_o = sb_left_q[INDEX_W'(gather_y_i-1'b1)];
    end else begin
      above_left_o = wrk_cell_q[CELL_W'((gather_y_i-1'b1)>>2)][CELL_W'((gather_x_i-1'b1)>>2)];
    end
  end

endmodule : wv_md_edge
