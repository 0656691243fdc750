// =============================================================================
// wv_md_walk.sv : node position and frame edges of a tree walk
// =============================================================================

module wv_md_walk
  import wv_pkg::*;
(
    input  logic [SB_COL_W-1:0] sb_col_i,
    input  logic [SB_ROW_W-1:0] sb_row_i,
    input  logic [MI_COL_W-1:0] mi_cols_i,
    input  logic [MI_ROW_W-1:0] mi_rows_i,
    input  logic [         5:0] z_i,            // Morton index of the node's first 8x8
    input  logic [         2:0] level_i,        // 0 for 64x64 to 3 for 8x8
    output logic [         2:0] node_r_o,
    output logic [         2:0] node_c_o,
    output logic                node_inside_o,
    output logic                has_rows_o,
    output logic                has_cols_o,
    output logic [         6:0] next_z_o,
    output logic [         2:0] next_level_o
);

  logic [       3:0] node_span;  // mi width of the node
  logic [       6:0] node_area;  // 8x8 count of the node
  logic [       2:0] node_hbs;
  logic [MI_ROW_W:0] node_mi_row;
  logic [MI_COL_W:0] node_mi_col;

  assign node_r_o = {z_i[5], z_i[3], z_i[1]};
  assign node_c_o = {z_i[4], z_i[2], z_i[0]};
  assign node_span = 4'd8 >> level_i;
  assign node_area = 7'd64 >> {level_i, 1'b0};
  assign node_hbs = 3'(node_span >> 1);
  assign node_mi_row = (MI_ROW_W + 1)'({sb_row_i, 3'b000}) + (MI_ROW_W + 1)'(node_r_o);
  assign node_mi_col = (MI_COL_W + 1)'({sb_col_i, 3'b000}) + (MI_COL_W + 1)'(node_c_o);
  assign node_inside_o = (node_mi_row < (MI_ROW_W + 1)'(mi_rows_i))
                         && (node_mi_col < (MI_COL_W + 1)'(mi_cols_i));
  assign has_rows_o = (node_mi_row + (MI_ROW_W + 1)'(node_hbs)) < (MI_ROW_W + 1)'(mi_rows_i);
  assign has_cols_o = (node_mi_col + (MI_COL_W + 1)'(node_hbs)) < (MI_COL_W + 1)'(mi_cols_i);

  // After a node, the next one starts at next_z on the coarsest level that
  // z is aligned to, never coarser than the finished one.
  assign next_z_o = 7'(z_i) + node_area;

  always_comb begin
    if (next_z_o[3:0] != '0) begin
      next_level_o = (next_z_o[1:0] != '0) ? 3'd3 : 3'd2;
    end else begin
      next_level_o = (next_z_o[5:4] != '0) ? 3'd1 : 3'd0;
    end
    if (next_level_o > level_i) begin
      next_level_o = level_i;
    end
  end

endmodule : wv_md_walk
