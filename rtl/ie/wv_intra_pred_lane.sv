// =============================================================================
// wv_intra_pred_lane.sv : source index of one predicted pixel
// =============================================================================

module wv_intra_pred_lane
  import wv_pkg::*;
  import wv_intra_pred_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  wv_pred_kind_e                  kind_i,
    input  wv_tx_size_e                    tx_size_i,
    input  logic          [    BEAT_W-1:0] beat_i,
    output wv_pred_src_e                   src_o,
    output logic          [EDGE_IDX_W-1:0] idx_o,
    output logic          [           4:0] row_o
);

  localparam logic [4:0] LANE_BITS = 5'(LANE);

  logic         [           4:0] row;
  logic         [           4:0] col;
  logic         [           6:0] size;
  logic         [EDGE_IDX_W-1:0] idx;
  wv_pred_src_e                  src;
  logic         [           5:0] diag;
  logic         [           6:0] zigzag;

  // ===========================================================================
  // Pixel position inside the block
  // ===========================================================================
  always_comb begin
    unique case (tx_size_i)
      TX_4X4: begin
        row = {3'd0, LANE_BITS[3:2]};
        col = {3'd0, LANE_BITS[1:0]};
      end
      TX_8X8: begin
        row = {2'd0, beat_i[0], LANE_BITS[4:3]};
        col = {2'd0, LANE_BITS[2:0]};
      end
      TX_16X16: begin
        row = {beat_i[3:0], LANE_BITS[4]};
        col = {1'b0, LANE_BITS[3:0]};
      end
      default: begin
        row = beat_i;
        col = LANE_BITS;
      end
    endcase
  end

  assign size   = 7'd4 << tx_size_i;
  assign diag   = 6'(row) + 6'(col);
  assign zigzag = {1'b0, row, 1'b0} + 7'(col);

  // ===========================================================================
  // Edge index per kind
  // ===========================================================================
  always_comb begin
    src = SRC_EDGE;
    idx = '0;
    unique case (kind_i)
      KIND_V: begin
        idx = 7'(EDGE_ABOVE0) + 7'(col);
      end
      KIND_H: begin
        idx = 7'(EDGE_LEFT0) - 7'(row);
      end
      KIND_D45: begin
        if (7'(diag) + 7'd2 < {size[5:0], 1'b0}) begin
          src = SRC_AVG3;
          idx = 7'(EDGE_ABOVE0 + 1) + 7'(diag);
        end else begin
          idx = 7'(EDGE_CORNER) + 7'({size, 1'b0});
        end
      end
      KIND_D63: begin
        src = row[0] ? SRC_AVG3 : SRC_AVG2;
        idx = 7'(EDGE_ABOVE0) + 7'(row[0]) + 7'(row[4:1]) + 7'(col);
      end
      KIND_D207: begin
        if (zigzag + 7'd2 >= {size[5:0], 1'b0}) begin
          idx = 7'(EDGE_CORNER) - 7'(size);
        end else begin
          src = zigzag[0] ? SRC_AVG3 : SRC_AVG2;
          idx = 7'(EDGE_LEFT0 - 1) - 7'(zigzag[6:1]);
        end
      end
      KIND_D135: begin
        src = SRC_AVG3;
        idx = 7'(EDGE_CORNER) + 7'(col) - 7'(row);
      end
      KIND_D117: begin
        if (col >= 5'(row[4:1])) begin
          src = row[0] ? SRC_AVG3 : SRC_AVG2;
          idx = 7'(EDGE_CORNER) + 7'(col) - 7'(row[4:1]);
        end else begin
          src = SRC_AVG3;
          idx = 7'(EDGE_ABOVE0) + {1'd0, col, 1'b0} - 7'(row);
        end
      end
      KIND_D153: begin
        if (5'(col[4:1]) >= row) begin
          src = (col == {row[3:0], 1'b0}) ? SRC_AVG2 : SRC_AVG3;
          idx = 7'(EDGE_LEFT0) + 7'(col) - {1'd0, row, 1'b0};
        end else begin
          src = col[0] ? SRC_AVG3 : SRC_AVG2;
          idx = 7'(EDGE_LEFT0) + 7'(col[0]) + 7'(col[4:1]) - 7'(row);
        end
      end
      KIND_TM: begin
        src = SRC_TM;
      end
      default: begin
        src = SRC_DC;
      end
    endcase
    if (tx_size_i == TX_4X4 && LANE >= 16) begin
      src = SRC_ZERO;
    end
  end

  assign src_o = src;
  assign idx_o = idx;
  assign row_o = row;

endmodule : wv_intra_pred_lane
