// =============================================================================
// wv_md_node.sv : option geometry, order, pruning and guard of a node
// =============================================================================

module wv_md_node
  import wv_pkg::*;
  import wv_md_pkg::*;
  import wv_md_inter_pkg::*;
(
    // node
    input  logic          [            2:0]              level_i,
    input  logic          [            2:0]              node_r_i,
    input  logic          [            2:0]              node_c_i,
    input  logic                                         has_rows_i,
    input  logic                                         has_cols_i,
    input  logic          [            6:0]              luma_w_i,
    input  logic          [            6:0]              luma_h_i,
    input  logic          [            1:0]              refs_i,
    // segments allow the option's blocks
    input  logic                                         none_ok_i,
    input  logic                                         horz_ok_i,
    input  logic                                         vert_ok_i,
    // option at a step of the order
    input  logic          [            1:0]              step_i,
    input  logic                                         code_i,
    input  wv_partition_e                                decided_i,
    output wv_partition_e                                option_o,
    output logic                                         legal_o,
    output logic                                         leaf_o,
    output logic                                         second_o,
    output logic          [    UNITS_W-1:0]              first_units_o,
    output logic          [            3:0][UNITS_W-1:0] option_units_o,  // by option
    // blocks of the option in progress
    input  wv_partition_e                                run_option_i,
    input  logic                                         block_index_i,
    output wv_md_shape_t                                 shape_o,
    output logic          [BLK_UNITS_W-1:0]              shape_units_o
);

  logic          full;
  logic          none_legal;
  logic          horz_legal;
  logic          vert_legal;
  wv_partition_e first;

  assign full       = has_rows_i && has_cols_i;
  assign none_legal = full && none_ok_i;
  assign horz_legal = has_cols_i && horz_ok_i;
  assign vert_legal = has_rows_i && vert_ok_i;

  // ===========================================================================
  // Order: the cheapest legal partition, then SPLIT, HORZ and VERT
  // ===========================================================================
  always_comb begin
    if (none_legal) begin
      first = PARTITION_NONE;
    end else if (horz_legal) begin
      first = PARTITION_HORZ;
    end else if (vert_legal) begin
      first = PARTITION_VERT;
    end else begin
      first = PARTITION_SPLIT;
    end
  end

  always_comb begin
    unique case (step_i)
      2'd0:    option_o = first;
      2'd1:    option_o = PARTITION_SPLIT;
      2'd2:    option_o = PARTITION_HORZ;
      default: option_o = PARTITION_VERT;
    endcase
    if (code_i) begin
      option_o = decided_i;
    end
    unique case (option_o)
      PARTITION_NONE: legal_o = none_legal;
      PARTITION_HORZ: legal_o = horz_legal;
      PARTITION_VERT: legal_o = vert_legal;
      default:        legal_o = 1'b1;
    endcase
    if (code_i) begin
      legal_o = (step_i == 2'd0);
    end else if (step_i != 2'd0 && option_o == first) begin
      legal_o = 1'b0;
    end
  end

  // ===========================================================================
  // Blocks of an option
  // ===========================================================================
  function automatic wv_md_shape_t option_shape(input logic [2:0] level, input logic [2:0] r,
                                                input logic [2:0] c, input wv_partition_e option,
                                                input logic index);
    wv_md_shape_t shape;
    logic [2:0] side;
    logic [2:0] half;
    side             = 3'd4 - level;
    half             = 3'(4'd4 >> level);
    shape.row        = r;
    shape.col        = c;
    shape.width_log  = side;
    shape.height_log = side;
    if (level == 3'd3) begin
      shape.width_log  = (option == PARTITION_NONE || option == PARTITION_HORZ) ? 3'd1 : 3'd0;
      shape.height_log = (option == PARTITION_NONE || option == PARTITION_VERT) ? 3'd1 : 3'd0;
    end else if (option == PARTITION_HORZ) begin
      shape.height_log = side - 3'd1;
      shape.row        = r + (index ? half : 3'd0);
    end else if (option == PARTITION_VERT) begin
      shape.width_log = side - 3'd1;
      shape.col       = c + (index ? half : 3'd0);
    end
    return shape;
  endfunction

  function automatic logic option_second(input logic [2:0] level, input wv_partition_e option,
                                         input logic has_rows, input logic has_cols);
    return (level != 3'd3)
           && ((option == PARTITION_HORZ && has_rows) || (option == PARTITION_VERT && has_cols));
  endfunction

  function automatic logic option_leaf(input logic [2:0] level, input wv_partition_e option);
    return (option != PARTITION_SPLIT) || (level == 3'd3);
  endfunction

  // Units of a block, with the inter units on an inter frame
  function automatic logic [BLK_UNITS_W-1:0] block_units(input wv_md_shape_t shape);
    return shape_units(shape, luma_w_i, luma_h_i) + BLK_UNITS_W'(inter_units(shape, luma_w_i, luma_h_i, refs_i));
  endfunction

  // Guard units of every option, each from the node position alone, so that
  // the block sums do not wait for the option of the step.
  wv_partition_e                        candidate;
  logic          [3:0][BLK_UNITS_W-1:0] units_first;
  logic          [3:0][BLK_UNITS_W-1:0] units_second;
  logic          [3:0][    UNITS_W-1:0] units_option;

  always_comb begin
    candidate = PARTITION_NONE;
    for (int index = 0; index < 4; index++) begin
      candidate = wv_partition_e'(index);
      units_first[index] = block_units(option_shape(level_i, node_r_i, node_c_i, candidate, 1'b0));
      units_second[index] = block_units(option_shape(level_i, node_r_i, node_c_i, candidate, 1'b1));
      units_option[index] = '0;
      if (option_leaf(level_i, candidate)) begin
        units_option[index] = UNITS_W'(units_first[index]);
        if (option_second(level_i, candidate, has_rows_i, has_cols_i)) begin
          units_option[index] = units_option[index] + UNITS_W'(units_second[index]);
        end
      end
    end
  end

  assign leaf_o = option_leaf(level_i, option_o);
  assign second_o = option_second(level_i, run_option_i, has_rows_i, has_cols_i);
  assign first_units_o = units_option[first];
  assign option_units_o = units_option;
  assign shape_o = option_shape(level_i, node_r_i, node_c_i, run_option_i, block_index_i);
  assign shape_units_o = block_units(shape_o);

endmodule : wv_md_node
