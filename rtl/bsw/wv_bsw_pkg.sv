// =============================================================================
// wv_bsw_pkg.sv : bitstream writer types and constants
// =============================================================================

package wv_bsw_pkg;

  // ===========================================================================
  // Boolean coder
  // ===========================================================================
  localparam int unsigned PROB_W = 8;
  localparam int unsigned RUN_W = 32;
  localparam int unsigned FLUSH_BINS = 32;
  localparam int unsigned STREAM_BYTES_W = 32;

  // One coder command: a bin, or the end of the stream
  typedef struct packed {
    logic              flush;
    logic              bit_value;
    logic [PROB_W-1:0] prob;
  } wv_bool_cmd_t;

  // ===========================================================================
  // Writer limits
  // ===========================================================================
  localparam int unsigned CODERS = 2;
  localparam int unsigned UPD_ENTRY_W = 9;  // update flag and update code
  localparam int unsigned COEF_TX_SIZES = 4;
  localparam int unsigned CHDR_BYTES = 4096;
  localparam int unsigned CHDR_WORDS = CHDR_BYTES / 16;
  localparam int unsigned CHDR_WADDR_W = $clog2(CHDR_WORDS);
  localparam int unsigned SYM_CHUNK_BEATS = 8;
  localparam int unsigned SYM_FIFO_BEATS = 32;

  // ===========================================================================
  // Motion vector components
  // ===========================================================================
  localparam int unsigned MV_CLASS_PATH = 7;

  typedef struct packed {
    logic       sign;
    logic [3:0] mv_class;
    logic [9:0] integer_part;  // class0 bit in [0] for class 0
    logic [1:0] fraction;
  } wv_bsw_mv_t;

  // Splits a nonzero component, z = abs(v) - 1 being ~v for a negative v
  function automatic wv_bsw_mv_t mv_split(input logic [15:0] value);
    wv_bsw_mv_t fields;
    logic [14:0] offset;
    logic [3:0] top;
    offset = value[15] ? 15'(~value) : 15'(value - 16'd1);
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

  // Class tree path, node list and bits from the root
  function automatic void mv_class_path(input logic [3:0] mv_class, output logic [2:0] len,
                                        output logic [MV_CLASS_PATH-1:0][3:0] nodes,
                                        output logic [MV_CLASS_PATH-1:0] bits);
    nodes = '0;
    bits  = '0;
    unique case (mv_class)
      4'd0: begin
        len = 3'd1;
      end
      4'd1: begin
        len = 3'd2;
        nodes[1:0] = {4'd1, 4'd0};
        bits[1:0] = 2'b01;
      end
      4'd2, 4'd3: begin
        len = 3'd4;
        nodes[3:0] = {4'd3, 4'd2, 4'd1, 4'd0};
        bits[3:0] = {mv_class[0], 3'b011};
      end
      4'd4, 4'd5: begin
        len = 3'd5;
        nodes[4:0] = {4'd5, 4'd4, 4'd2, 4'd1, 4'd0};
        bits[4:0] = {mv_class[0], 4'b0111};
      end
      4'd6: begin
        len = 3'd5;
        nodes[4:0] = {4'd6, 4'd4, 4'd2, 4'd1, 4'd0};
        bits[4:0] = 5'b01111;
      end
      4'd7, 4'd8: begin
        len = 3'd7;
        nodes[6:0] = {4'd8, 4'd7, 4'd6, 4'd4, 4'd2, 4'd1, 4'd0};
        bits[6:0] = {mv_class == 4'd8, 6'b011111};
      end
      default: begin
        len = 3'd7;
        nodes[6:0] = {4'd9, 4'd7, 4'd6, 4'd4, 4'd2, 4'd1, 4'd0};
        bits[6:0] = {mv_class == 4'd10, 6'b111111};
      end
    endcase
  endfunction

  // Trees of four leaves on a chain of three nodes (joint, fp, class0_fp)
  function automatic void leaf4_path(input logic [1:0] leaf, output logic [1:0] len,
                                     output logic [2:0] bits);
    unique case (leaf)
      2'd0: begin
        len  = 2'd1;
        bits = 3'b000;
      end
      2'd1: begin
        len  = 2'd2;
        bits = 3'b001;
      end
      2'd2: begin
        len  = 2'd3;
        bits = 3'b011;
      end
      default: begin
        len  = 2'd3;
        bits = 3'b111;
      end
    endcase
  endfunction

  // Inter mode as a leaf of its chain: ZEROMV, NEARESTMV, NEARMV, NEWMV
  function automatic logic [1:0] inter_mode_leaf(input logic [1:0] mode);
    logic [1:0] leaf;
    unique case (mode)
      2'd0: leaf = 2'd1;
      2'd1: leaf = 2'd2;
      2'd2: leaf = 2'd0;
      default: leaf = 2'd3;
    endcase
    return leaf;
  endfunction

endpackage : wv_bsw_pkg
