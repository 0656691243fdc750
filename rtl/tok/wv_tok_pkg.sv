// =============================================================================
// wv_tok_pkg.sv : tokenizer private types and count layout
// =============================================================================

package wv_tok_pkg;

  import wv_pkg::*;

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  localparam int unsigned MP_BANK_W = 1;
  localparam int unsigned ITEM_PORT_W = MP_BANK_W + ITEM_ADDR_W;
  localparam int unsigned COEF_PORT_W = MP_BANK_W + COEF_WADDR_W;
  localparam int unsigned COEF_LANES = 32;
  localparam int unsigned COEF_DATA_W = COEF_LANES * COEF_W;

  // Coefficient store plane bases and widths
  localparam int unsigned COEF_BASE_U = 4096;
  localparam int unsigned COEF_BASE_V = 5120;
  localparam int unsigned COEF_OFS_W = 13;

  // ===========================================================================
  // Count store
  // ===========================================================================
  localparam int unsigned CNT_W = 24;
  localparam int unsigned CNT_FIELDS = 5;
  localparam int unsigned CNT_WORD_W = CNT_W * CNT_FIELDS;
  localparam int unsigned CNT_DEPTH = 1024;
  localparam int unsigned CNT_ADDR_W = 10;

  localparam int unsigned CNT_BASE_SKIP = 576;
  localparam int unsigned CNT_BASE_PART = 579;
  localparam int unsigned CNT_BASE_Y_MODE = 595;
  localparam int unsigned CNT_BASE_UV_MODE = 603;
  localparam int unsigned CNT_BASE_SEG = 623;
  localparam int unsigned CNT_BASE_INTRA_INTER = 625;
  localparam int unsigned CNT_BASE_SINGLE_REF = 629;
  localparam int unsigned CNT_BASE_INTER_MODE = 639;
  localparam int unsigned CNT_BASE_MV_JOINT = 646;
  localparam int unsigned CNT_BASE_MV_COMP = 647;
  localparam int unsigned CNT_MV_COMP_WORDS = 13;
  localparam int unsigned CNT_INTER_WORDS = 44;  // 629 to 672, held in registers

  localparam int unsigned CNT_FIELD_ZERO = 0;
  localparam int unsigned CNT_FIELD_ONE = 1;
  localparam int unsigned CNT_FIELD_TWO = 2;
  localparam int unsigned CNT_FIELD_EOB = 3;
  localparam int unsigned CNT_FIELD_BRANCH = 4;

  // ===========================================================================
  // Record stream inside the tokenizer
  // ===========================================================================
  localparam int unsigned REC_BITS = 32;

  typedef struct packed {
    wv_sym_rec_t           rec;
    logic                  write;      // record goes to the symbol region
    logic                  count;      // record updates the count store
    logic                  flush;      // pad the open beat and close the segment
    logic                  sb_end;     // last element of a superblock
    logic                  frame_end;  // last element of the frame
    logic [TILE_IDX_W-1:0] tile;
  } wv_tok_elem_t;

  localparam int unsigned ELEM_W = $bits(wv_tok_elem_t);

  // Write commands cover at most one AXI burst
  localparam int unsigned CMD_MAX_BEATS = 16;
  localparam int unsigned CMD_BEATS_W = 5;
  localparam int unsigned BEAT_FIFO_DEPTH = 16;

  // ===========================================================================
  // Level helpers
  // ===========================================================================
  function automatic logic [2:0] energy_class(input logic [COEF_W-1:0] level);
    logic [2:0] energy;
    if (level == '0) energy = 3'd0;
    else if (level == COEF_W'(1)) energy = 3'd1;
    else if (level == COEF_W'(2)) energy = 3'd2;
    else if (level <= COEF_W'(4)) energy = 3'd3;
    else if (level <= COEF_W'(10)) energy = 3'd4;
    else energy = 3'd5;
    return energy;
  endfunction

  function automatic logic [2:0] coef_band(input wv_tx_size_e tx_size, input logic [9:0] pos);
    logic [2:0] band;
    if (tx_size == TX_4X4) begin
      if (pos == 10'd0) band = 3'd0;
      else if (pos <= 10'd2) band = 3'd1;
      else if (pos <= 10'd5) band = 3'd2;
      else if (pos <= 10'd9) band = 3'd3;
      else if (pos <= 10'd12) band = 3'd4;
      else band = 3'd5;
    end else begin
      if (pos == 10'd0) band = 3'd0;
      else if (pos <= 10'd2) band = 3'd1;
      else if (pos <= 10'd5) band = 3'd2;
      else if (pos <= 10'd9) band = 3'd3;
      else if (pos <= 10'd20) band = 3'd4;
      else band = 3'd5;
    end
    return band;
  endfunction

  function automatic logic [7:0] morton4(input logic [3:0] row4, input logic [3:0] col4);
    return {row4[3], col4[3], row4[2], col4[2], row4[1], col4[1], row4[0], col4[0]};
  endfunction

  // Probability row of the y modes of a block in an inter frame
  function automatic logic [1:0] size_group(input wv_bsize_e bsize);
    logic [1:0] group;
    unique case (bsize)
      BLOCK_4X4, BLOCK_4X8, BLOCK_8X4: group = 2'd0;
      BLOCK_8X8, BLOCK_8X16, BLOCK_16X8: group = 2'd1;
      BLOCK_16X16, BLOCK_16X32, BLOCK_32X16: group = 2'd2;
      default: group = 2'd3;
    endcase
    return group;
  endfunction

  // Splits a mode or segment value 0..9 into word (0, 1) and field (0..4)
  function automatic logic [3:0] split_five(input logic [3:0] value);
    logic [3:0] result;
    if (value >= 4'd5) result = {1'b1, 3'(value - 4'd5)};
    else result = {1'b0, value[2:0]};
    return result;
  endfunction

  // ===========================================================================
  // Motion vector components
  // ===========================================================================
  localparam int unsigned MV_CLASSES = 11;
  localparam int unsigned MV_INT_BITS = 10;

  typedef struct packed {
    logic                   sign;
    logic [3:0]             mv_class;
    logic [MV_INT_BITS-1:0] integer_part;  // class0 bit in [0] for class 0
    logic [1:0]             fraction;
  } wv_mv_fields_t;

  // Splits a nonzero even component as the decoder reads it back
  function automatic wv_mv_fields_t mv_fields(input logic [15:0] value);
    wv_mv_fields_t fields;
    logic [15:0] magnitude;
    logic [14:0] offset;
    logic [3:0] top;
    magnitude = value[15] ? 16'(-value) : value;
    offset = 15'(magnitude - 16'd1);
    top = 4'd0;
    for (int bit_index = 4; bit_index < 14; bit_index++) begin
      if (offset[bit_index]) top = 4'(bit_index);
    end
    fields.sign = value[15];
    fields.mv_class = (top == 4'd0) ? 4'd0 : top - 4'd3;
    if (top != 4'd0) offset[top] = 1'b0;
    fields.integer_part = offset[12:3];
    fields.fraction = offset[2:1];
    return fields;
  endfunction

endpackage : wv_tok_pkg
