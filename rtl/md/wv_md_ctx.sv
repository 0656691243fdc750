// =============================================================================
// wv_md_ctx.sv : above and left entropy contexts
// =============================================================================

// Above arrays start each SB from the context line buffer (reset on the first
// SB row). Left arrays carry across SBs and reset at the first SB of a tile.
module wv_md_ctx
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // line buffer row
    input  logic                      capture_i,
    input  wv_md_ctx_row_t            row_i,
    input  logic                      load_i,
    input  logic                      have_top_sb_i,
    input  logic                      have_left_sb_i,
    output wv_md_ctx_row_t            row_o,
    // partition context of a node
    input  logic           [2:0]      node_r_i,
    input  logic           [2:0]      node_c_i,
    input  logic           [1:0]      level_i,
    output logic                      above_bit_o,
    output logic                      left_bit_o,
    // block contexts and their update
    input  logic                      block_end_i,
    input  logic           [3:0]      block_span_i,
    input  logic           [3:0]      part_value_i,
    input  logic                      skip_i,
    input  logic                      is4x4_i,
    input  logic           [3:0][3:0] ywin_i,
    output logic           [1:0]      skip_ctx_o,
    output logic           [3:0][3:0] above_modes_o,
    output logic           [3:0][3:0] left_modes_o,
    // nonzero contexts of a transform block
    input  logic                      nz_write_i,
    input  logic                      nz_value_i,
    input  wv_plane_e                 plane_i,
    input  logic           [3:0]      x4_i,
    input  logic           [3:0]      y4_i,
    input  logic           [3:0]      n4_i,
    input  logic           [6:0]      luma_w_i,
    input  logic           [6:0]      luma_h_i,
    output logic           [1:0]      nz_ctx_o,
    // nonzero flags seen by a transform block being issued
    input  wv_plane_e                 cmd_plane_i,
    input  logic           [3:0]      cmd_x4_i,
    input  logic           [3:0]      cmd_y4_i,
    input  logic           [3:0]      cmd_n4_i,
    output logic                      cmd_nz_above_o,
    output logic                      cmd_nz_left_o
);

  // ===========================================================================
  // Arrays
  // ===========================================================================
  logic           [ 7:0][3:0] above_part_q;
  logic           [ 7:0][3:0] left_part_q;
  logic           [ 7:0]      above_skip_q;
  logic           [ 7:0]      left_skip_q;
  logic           [15:0][3:0] above_mode_q;
  logic           [15:0][3:0] left_mode_q;
  logic           [15:0]      above_nz_y_q;
  logic           [15:0]      left_nz_y_q;
  logic           [ 7:0]      above_nz_u_q;
  logic           [ 7:0]      left_nz_u_q;
  logic           [ 7:0]      above_nz_v_q;
  logic           [ 7:0]      left_nz_v_q;
  wv_md_ctx_row_t             row_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      row_q <= row_i;
    end
  end

  always_comb begin
    row_o.part = above_part_q;
    row_o.skip = above_skip_q;
    row_o.mode = above_mode_q;
    row_o.nz_y = above_nz_y_q;
    row_o.nz_u = above_nz_u_q;
    row_o.nz_v = above_nz_v_q;
  end

  // ===========================================================================
  // Reads
  // ===========================================================================
  assign above_bit_o = above_part_q[node_c_i][2'd3-level_i];
  assign left_bit_o  = left_part_q[node_r_i][2'd3-level_i];
  assign skip_ctx_o  = 2'(above_skip_q[node_c_i]) + 2'(left_skip_q[node_r_i]);

  always_comb begin
    above_modes_o    = '0;
    left_modes_o     = '0;
    above_modes_o[0] = above_mode_q[{node_c_i, 1'b0}];
    left_modes_o[0]  = left_mode_q[{node_r_i, 1'b0}];
    if (is4x4_i) begin
      above_modes_o[1] = above_mode_q[{node_c_i, 1'b1}];
      left_modes_o[1]  = ywin_i[0];
      above_modes_o[2] = ywin_i[0];
      left_modes_o[2]  = left_mode_q[{node_r_i, 1'b1}];
      above_modes_o[3] = ywin_i[1];
      left_modes_o[3]  = ywin_i[2];
    end
  end

  // 4x4 columns and rows of each plane inside the frame
  logic [4:0] inside_w4;
  logic [4:0] inside_h4;
  logic [4:0] cmd_inside_w4;
  logic [4:0] cmd_inside_h4;

  assign inside_w4     = (plane_i == PLANE_Y) ? 5'(luma_w_i >> 2) : 5'(luma_w_i >> 3);
  assign inside_h4     = (plane_i == PLANE_Y) ? 5'(luma_h_i >> 2) : 5'(luma_h_i >> 3);
  assign cmd_inside_w4 = (cmd_plane_i == PLANE_Y) ? 5'(luma_w_i >> 2) : 5'(luma_w_i >> 3);
  assign cmd_inside_h4 = (cmd_plane_i == PLANE_Y) ? 5'(luma_h_i >> 2) : 5'(luma_h_i >> 3);

  logic [15:0] nz_above_row;
  logic [15:0] nz_left_row;
  logic [15:0] nz_mask_x;
  logic [15:0] nz_mask_y;

  always_comb begin
    unique case (plane_i)
      PLANE_Y: begin
        nz_above_row = above_nz_y_q;
        nz_left_row  = left_nz_y_q;
      end
      PLANE_U: begin
        nz_above_row = {8'd0, above_nz_u_q};
        nz_left_row  = {8'd0, left_nz_u_q};
      end
      default: begin
        nz_above_row = {8'd0, above_nz_v_q};
        nz_left_row  = {8'd0, left_nz_v_q};
      end
    endcase
    for (int pos = 0; pos < 16; pos++) begin
      nz_mask_x[pos] = (5'(pos) >= 5'(x4_i)) && (5'(pos) < 5'(x4_i) + 5'(n4_i)) && (5'(pos) < inside_w4);
      nz_mask_y[pos] = (5'(pos) >= 5'(y4_i)) && (5'(pos) < 5'(y4_i) + 5'(n4_i)) && (5'(pos) < inside_h4);
    end
  end

  assign nz_ctx_o = 2'(|(nz_above_row & nz_mask_x)) + 2'(|(nz_left_row & nz_mask_y));

  logic [15:0] cmd_above_row;
  logic [15:0] cmd_left_row;
  logic [15:0] cmd_mask_x;
  logic [15:0] cmd_mask_y;

  always_comb begin
    unique case (cmd_plane_i)
      PLANE_Y: begin
        cmd_above_row = above_nz_y_q;
        cmd_left_row  = left_nz_y_q;
      end
      PLANE_U: begin
        cmd_above_row = {8'd0, above_nz_u_q};
        cmd_left_row  = {8'd0, left_nz_u_q};
      end
      default: begin
        cmd_above_row = {8'd0, above_nz_v_q};
        cmd_left_row  = {8'd0, left_nz_v_q};
      end
    endcase
    for (int pos = 0; pos < 16; pos++) begin
      cmd_mask_x[pos] = (5'(pos) >= 5'(cmd_x4_i)) && (5'(pos) < 5'(cmd_x4_i) + 5'(cmd_n4_i))
                        && (5'(pos) < cmd_inside_w4);
      cmd_mask_y[pos] = (5'(pos) >= 5'(cmd_y4_i)) && (5'(pos) < 5'(cmd_y4_i) + 5'(cmd_n4_i))
                        && (5'(pos) < cmd_inside_h4);
    end
  end

  assign cmd_nz_above_o = |(cmd_above_row & cmd_mask_x);
  assign cmd_nz_left_o  = |(cmd_left_row & cmd_mask_y);

  // ===========================================================================
  // Updates
  // ===========================================================================
  logic [15:0][3:0] mode_below;
  logic [15:0][3:0] mode_right;

  always_comb begin
    for (int pos = 0; pos < 16; pos++) begin
      mode_below[pos] = ywin_i[0];
      mode_right[pos] = ywin_i[0];
      if (is4x4_i) begin
        mode_below[pos] = pos[0] ? ywin_i[3] : ywin_i[2];
        mode_right[pos] = pos[0] ? ywin_i[3] : ywin_i[1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_part_q <= '0;
      left_part_q  <= '0;
      above_skip_q <= '0;
      left_skip_q  <= '0;
      above_mode_q <= '0;
      left_mode_q  <= '0;
      above_nz_y_q <= '0;
      left_nz_y_q  <= '0;
      above_nz_u_q <= '0;
      left_nz_u_q  <= '0;
      above_nz_v_q <= '0;
      left_nz_v_q  <= '0;
    end else if (load_i) begin
      if (have_top_sb_i) begin
        above_part_q <= row_q.part;
        above_skip_q <= row_q.skip;
        above_mode_q <= row_q.mode;
        above_nz_y_q <= row_q.nz_y;
        above_nz_u_q <= row_q.nz_u;
        above_nz_v_q <= row_q.nz_v;
      end else begin
        above_part_q <= '0;
        above_skip_q <= '0;
        above_mode_q <= {16{DC_PRED}};
        above_nz_y_q <= '0;
        above_nz_u_q <= '0;
        above_nz_v_q <= '0;
      end
      if (!have_left_sb_i) begin
        left_part_q <= '0;
        left_skip_q <= '0;
        left_mode_q <= {16{DC_PRED}};
        left_nz_y_q <= '0;
        left_nz_u_q <= '0;
        left_nz_v_q <= '0;
      end
    end else begin
      if (nz_write_i) begin
        unique case (plane_i)
          PLANE_Y: begin
            above_nz_y_q <= (above_nz_y_q & ~nz_mask_x) | (nz_mask_x & {16{nz_value_i}});
            left_nz_y_q  <= (left_nz_y_q & ~nz_mask_y) | (nz_mask_y & {16{nz_value_i}});
          end
          PLANE_U: begin
            above_nz_u_q <= (above_nz_u_q & ~nz_mask_x[7:0]) | (nz_mask_x[7:0] & {8{nz_value_i}});
            left_nz_u_q  <= (left_nz_u_q & ~nz_mask_y[7:0]) | (nz_mask_y[7:0] & {8{nz_value_i}});
          end
          default: begin
            above_nz_v_q <= (above_nz_v_q & ~nz_mask_x[7:0]) | (nz_mask_x[7:0] & {8{nz_value_i}});
            left_nz_v_q  <= (left_nz_v_q & ~nz_mask_y[7:0]) | (nz_mask_y[7:0] & {8{nz_value_i}});
          end
        endcase
      end
      if (block_end_i) begin
        for (int pos = 0; pos < 8; pos++) begin
          if (3'(pos) >= node_c_i && 4'(pos) < 4'(node_c_i) + block_span_i) begin
            above_part_q[pos] <= part_value_i;
            above_skip_q[pos] <= skip_i;
          end
          if (3'(pos) >= node_r_i && 4'(pos) < 4'(node_r_i) + block_span_i) begin
            left_part_q[pos] <= part_value_i;
            left_skip_q[pos] <= skip_i;
          end
        end
        for (int pos = 0; pos < 16; pos++) begin
          if (4'(pos) >= {node_c_i, 1'b0} && 5'(pos) < 5'({node_c_i, 1'b0}) + 5'({block_span_i, 1'b0})) begin
            above_mode_q[pos] <= mode_below[pos];
          end
          if (4'(pos) >= {node_r_i, 1'b0} && 5'(pos) < 5'({node_r_i, 1'b0}) + 5'({block_span_i, 1'b0})) begin
            left_mode_q[pos] <= mode_right[pos];
          end
        end
      end
    end
  end

endmodule : wv_md_ctx
