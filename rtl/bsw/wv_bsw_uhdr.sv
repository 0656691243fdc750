// =============================================================================
// wv_bsw_uhdr.sv : uncompressed frame header writer
// =============================================================================

module wv_bsw_uhdr
  import wv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input wv_frame_cfg_t cfg_i,  // header fields of the whole configuration
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [15:0] chdr_bytes_i,
    input logic [SEGMENTS-2:0][7:0] seg_tree_i,
    // Header bytes
    output logic byte_valid_o,
    input logic byte_ready_i,
    output logic [7:0] byte_o,
    output logic done_o
);

  typedef enum logic [4:0] {
    F_IDLE,
    F_START,
    F_SYNC,
    F_COLOR,
    F_INTRA_ONLY,
    F_RESET_CTX,
    F_REFRESH,
    F_REFS,
    F_FOUND_REF,
    F_WIDTH,
    F_HEIGHT,
    F_RENDER,
    F_MV_FILTER,
    F_CTX_FLAGS,
    F_CTX_IDX,
    F_LOOP_FILTER,
    F_QUANT,
    F_SEG_ENABLE,
    F_SEG_TREE,
    F_SEG_FLAGS,
    F_SEG_DATA,
    F_TILE_INC,
    F_TILE_ROWS,
    F_HDR_SIZE,
    F_ALIGN,
    F_DRAIN
  } field_e;

  localparam logic [23:0] SYNC_CODE = 24'h498342;

  field_e        field_q;
  logic   [ 2:0] index_q;
  logic   [39:0] acc_q;
  logic   [ 5:0] acc_count_q;
  logic          keyframe;
  logic          intra_only;
  logic          intra;
  logic   [ 2:0] tile_max_log2;
  logic   [ 2:0] tile_incs;
  logic          tile_stop_bit;
  logic   [ 2:0] align_bits;

  // Field value and width
  logic   [23:0] value;
  logic   [ 4:0] width;
  field_e        next_field;
  logic          next_index;

  assign keyframe   = (cfg_i.frame_type == FRAME_KEY);
  assign intra_only = (cfg_i.frame_type == FRAME_INTRA_ONLY);
  assign intra      = keyframe || intra_only;

  // Largest tile_cols_log2 with at least four superblocks a tile column. The
  // smallest is zero for every width up to the supported 4096 pixels.
  always_comb begin
    tile_max_log2 = 3'd0;
    for (int k = 1; k <= 6; k++) begin
      if ((cfg_i.sb_cols >> k) >= 4) begin
        tile_max_log2 = 3'(k);
      end
    end
  end

  assign tile_incs     = cfg_i.tile_cols_log2;
  assign align_bits    = 3'd0 - acc_count_q[2:0];
  assign tile_stop_bit = (cfg_i.tile_cols_log2 < tile_max_log2);

  always_comb begin
    value      = '0;
    width      = '0;
    next_field = field_q;
    next_index = 1'b0;
    unique case (field_q)
      F_START: begin
        // frame_marker, profile 0, show_existing_frame, frame_type, show_frame, error_res
        value      = 24'({2'b10, 2'b00, 1'b0, !keyframe, cfg_i.show_frame, cfg_i.error_res});
        width      = 5'd8;
        next_field = keyframe ? F_SYNC : (cfg_i.show_frame ? F_RESET_CTX : F_INTRA_ONLY);
        if (!keyframe && cfg_i.show_frame && cfg_i.error_res) next_field = F_REFRESH;
      end
      F_INTRA_ONLY: begin
        value      = 24'(intra_only);
        width      = 5'd1;
        next_field = cfg_i.error_res ? (intra_only ? F_SYNC : F_REFRESH) : F_RESET_CTX;
      end
      F_RESET_CTX: begin
        value      = 24'(cfg_i.reset_ctx);
        width      = 5'd2;
        next_field = intra_only ? F_SYNC : F_REFRESH;
      end
      F_SYNC: begin
        value      = SYNC_CODE;
        width      = 5'd24;
        next_field = keyframe ? F_COLOR : F_REFRESH;
      end
      F_COLOR: begin
        // BT.601, studio range
        value      = 24'(4'b0010);
        width      = 5'd4;
        next_field = F_WIDTH;
      end
      F_REFRESH: begin
        value      = 24'(cfg_i.refresh_flags);
        width      = 5'd8;
        next_field = intra_only ? F_WIDTH : F_REFS;
      end
      F_REFS: begin
        // ref_frame_idx and a zero sign bias for LAST, GOLDEN, ALTREF
        value = 24'({cfg_i.ref_slot[0], 1'b0, cfg_i.ref_slot[1], 1'b0, cfg_i.ref_slot[2], 1'b0});
        width = 5'd12;
        next_field = F_FOUND_REF;
      end
      F_FOUND_REF: begin
        // found_ref 1 on LAST, whose size the frame must have
        value      = 24'(1'b1);
        width      = 5'd1;
        next_field = F_RENDER;
      end
      F_WIDTH: begin
        value      = 24'(16'(cfg_i.width) - 16'd1);
        width      = 5'd16;
        next_field = F_HEIGHT;
      end
      F_HEIGHT: begin
        value      = 24'(16'(cfg_i.height) - 16'd1);
        width      = 5'd16;
        next_field = F_RENDER;
      end
      F_RENDER: begin
        value      = '0;
        width      = 5'd1;
        next_field = intra ? (cfg_i.error_res ? F_CTX_IDX : F_CTX_FLAGS) : F_MV_FILTER;
      end
      F_MV_FILTER: begin
        // allow_high_precision_mv 0, is_filter_switchable 0, EIGHTTAP
        value      = 24'(4'b0001);
        width      = 5'd4;
        next_field = cfg_i.error_res ? F_CTX_IDX : F_CTX_FLAGS;
      end
      F_CTX_FLAGS: begin
        value      = 24'({cfg_i.refresh_ctx, cfg_i.frame_parallel});
        width      = 5'd2;
        next_field = F_CTX_IDX;
      end
      F_CTX_IDX: begin
        value      = 24'((intra || cfg_i.error_res) ? 2'd0 : cfg_i.frame_ctx_idx);
        width      = 5'd2;
        next_field = F_LOOP_FILTER;
      end
      F_LOOP_FILTER: begin
        // level, sharpness 0, mode_ref_delta_enabled 0
        value      = 24'({cfg_i.lf_level, 3'd0, 1'b0});
        width      = 5'd10;
        next_field = F_QUANT;
      end
      F_QUANT: begin
        // base_q_idx and three zero delta_coded flags
        value      = 24'({cfg_i.base_qindex, 3'b000});
        width      = 5'd11;
        next_field = F_SEG_ENABLE;
      end
      F_SEG_ENABLE: begin
        // enabled, then update_map 1
        value      = cfg_i.seg_enable ? 24'(2'b11) : 24'(1'b0);
        width      = cfg_i.seg_enable ? 5'd2 : 5'd1;
        next_field = cfg_i.seg_enable ? F_SEG_TREE : F_TILE_INC;
      end
      F_SEG_TREE: begin
        // 255 is sent as prob_coded 0
        value      = (seg_tree_i[index_q] == 8'd255) ? 24'(1'b0) : 24'({1'b1, seg_tree_i[index_q]});
        width      = (seg_tree_i[index_q] == 8'd255) ? 5'd1 : 5'd9;
        next_index = (index_q != 3'd6);
        next_field = (index_q == 3'd6) ? F_SEG_FLAGS : F_SEG_TREE;
      end
      F_SEG_FLAGS: begin
        // temporal_update 0, update_data 1, abs_or_delta_update 1
        value      = 24'(3'b011);
        width      = 5'd3;
        next_field = F_SEG_DATA;
      end
      F_SEG_DATA: begin
        // ALT_Q enabled with its absolute value and sign 0, the other three off
        value      = 24'({1'b1, cfg_i.seg_qindex[index_q], 1'b0, 3'b000});
        width      = 5'd13;
        next_index = (index_q != 3'd7);
        next_field = (index_q == 3'd7) ? F_TILE_INC : F_SEG_DATA;
      end
      F_TILE_INC: begin
        // One increment bit per step above the minimum, then a stop bit below the maximum
        value      = ((24'd1 << tile_incs) - 24'd1) << tile_stop_bit;
        width      = 5'(tile_incs) + 5'(tile_stop_bit);
        next_field = F_TILE_ROWS;
      end
      F_TILE_ROWS: begin
        value      = '0;
        width      = 5'd1;
        next_field = F_HDR_SIZE;
      end
      F_HDR_SIZE: begin
        value      = 24'(chdr_bytes_i);
        width      = 5'd16;
        next_field = F_ALIGN;
      end
      F_ALIGN: begin
        value      = '0;
        width      = 5'(align_bits);
        next_field = F_DRAIN;
      end
      default: begin
        value      = '0;
        width      = '0;
        next_field = field_q;
      end
    endcase
  end

  // Bit accumulator, most significant bit first
  logic field_take;
  logic byte_out;

  assign byte_out     = (acc_count_q >= 6'd8);
  assign byte_valid_o = byte_out;
  assign byte_o       = 8'(acc_q >> (acc_count_q - 6'd8));
  assign done_o       = (field_q == F_DRAIN) && (acc_count_q == '0);
  assign field_take   = (field_q != F_IDLE) && (field_q != F_DRAIN) && (acc_count_q < 6'd16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_q     <= F_IDLE;
      index_q     <= '0;
      acc_q       <= '0;
      acc_count_q <= '0;
    end else if (clear_i) begin
      field_q     <= F_IDLE;
      index_q     <= '0;
      acc_q       <= '0;
      acc_count_q <= '0;
    end else if (start_i) begin
      field_q     <= F_START;
      index_q     <= '0;
      acc_q       <= '0;
      acc_count_q <= '0;
    end else begin
      logic [5:0] count;
      count = acc_count_q;
      if (byte_out && byte_ready_i) begin
        count = count - 6'd8;
      end
      if (field_take) begin
        acc_q <= (acc_q << width) | 40'(value);
        count = count + 6'(width);
        field_q <= next_field;
        index_q <= next_index ? index_q + 1'b1 : '0;
      end
      acc_count_q <= count;
      if (done_o) begin
        field_q <= F_IDLE;
      end
    end
  end

endmodule : wv_bsw_uhdr
