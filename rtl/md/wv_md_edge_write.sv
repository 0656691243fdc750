// =============================================================================
// wv_md_edge_write.sv : one recon beat written into plane edges
// =============================================================================

module wv_md_edge_write
  import wv_pkg::*;
  import wv_md_pkg::*;
#(
    parameter int unsigned SIZE = 64
) (
    input  logic        [      SIZE-1:0][       7:0]      above_i,
    input  logic        [      SIZE-1:0][       7:0]      left_i,
    input  logic        [    SIZE/4-1:0][SIZE/4-1:0][7:0] cell_i,
    input  logic        [     PIX_W-1:0]                  txb_x_i,
    input  logic        [     PIX_W-1:0]                  txb_y_i,
    input  wv_tx_size_e                                   txb_tx_i,
    input  logic        [TXB_BEAT_W-1:0]                  rec_beat_i,
    input  logic        [          31:0][       7:0]      rec_data_i,
    output logic        [      SIZE-1:0][       7:0]      above_o,
    output logic        [      SIZE-1:0][       7:0]      left_o,
    output logic        [    SIZE/4-1:0][SIZE/4-1:0][7:0] cell_o
);

  localparam int unsigned CELLS = SIZE / 4;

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
  // Right column, bottom row and the corner cells they cross
  // ===========================================================================
  always_comb begin
    above_o = above_i;
    left_o  = left_i;
    cell_o  = cell_i;
    for (int row = 0; row < SIZE; row++) begin
      if (7'(row) >= beat_row0 && 7'(row) < beat_row0 + 7'(rows_per_beat)) begin
        left_o[row] = rec_data_i[5'((7'(row)-beat_row0)*size+size-7'd1)];
      end
    end
    if (beat_bottom) begin
      for (int col = 0; col < SIZE; col++) begin
        if (7'(col) >= 7'(txb_x_i) && 7'(col) < 7'(txb_x_i) + size) begin
          above_o[col] = rec_data_i[5'(7'(rows_per_beat-3'd1)*size+7'(col)-7'(txb_x_i))];
        end
      end
    end
    for (int cr = 0; cr < CELLS; cr++) begin
      for (int cc = 0; cc < CELLS; cc++) begin
        if (7'(cc * 4 + 3) == 7'(txb_x_i) + size - 7'd1
            && 7'(cr * 4 + 3) >= beat_row0
            && 7'(cr * 4 + 3) < beat_row0 + 7'(rows_per_beat)) begin
          cell_o[cr][cc] = rec_data_i[5'((7'(cr*4+3)-beat_row0)*size+size-7'd1)];
        end else if (beat_bottom
                     && 7'(cr * 4 + 3) == 7'(txb_y_i) + size - 7'd1
                     && 7'(cc * 4) >= 7'(txb_x_i)
                     && 7'(cc * 4) < 7'(txb_x_i) + size) begin
          cell_o[cr][cc] = rec_data_i[5'(7'(rows_per_beat-3'd1)*size+7'(cc*4+3)-7'(txb_x_i))];
        end
      end
    end
  end

endmodule : wv_md_edge_write
