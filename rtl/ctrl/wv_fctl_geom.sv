// =============================================================================
// wv_fctl_geom.sv : frame geometry and descriptor checks
// =============================================================================

// Descriptor words and rounding sums are partly used
/* verilator lint_off UNUSEDSIGNAL */
module wv_fctl_geom
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
#(
    parameter bit TLAYER_EN = 1'b1
) (
    input  wv_desc_t       desc_i,
    input  wv_globals_t    globals_i,
    output wv_frame_geom_t geom_o
);

  wv_desc_frame_ctrl_t              frame_ctrl;
  wv_desc_frame_size_t              frame_size;
  wv_desc_qp_ctrl_t                 qp_ctrl;
  wv_desc_layer_ctrl_t              layer_ctrl;
  logic                [ DIM_W-1:0] width;
  logic                [ DIM_W-1:0] height;
  logic                [      15:0] stride;
  logic                [   DIM_W:0] mi_cols_sum;
  logic                [   DIM_W:0] mi_rows_sum;
  logic                [   DIM_W:0] sb_cols_sum;
  logic                [   DIM_W:0] sb_rows_sum;
  logic                [SB_COL_W:0] sb_cols;
  logic                [SB_ROW_W:0] sb_rows;
  logic                [      13:0] sb_count;
  logic                [      31:0] recon_need;
  logic                [      31:0] mvf_need;
  logic                [SB_COL_W:0] tile_sb_cols;
  logic                             size_error;
  logic                             align_error;
  logic                             stride_error;
  logic                             tile_error;
  logic                             field_error;
  logic                             lossless_error;
  logic                             buffer_error;
  logic                             bucket_mode;
  wv_desc_buf_ctrl_t                buf_ctrl;
  logic                             rate_error;
  logic                             layer_error;

  assign frame_ctrl = desc_i[DW_FRAME_CTRL];
  assign frame_size = desc_i[DW_FRAME_SIZE];
  assign qp_ctrl = desc_i[DW_QP_CTRL];
  assign layer_ctrl = desc_i[DW_LAYER_CTRL];
  assign width = frame_size.width;
  assign height = frame_size.height;
  assign stride = desc_i[DW_SRC_STRIDE][15:0];

  // Geometry
  assign mi_cols_sum = {1'b0, width} + (DIM_W + 1)'(7);
  assign mi_rows_sum = {1'b0, height} + (DIM_W + 1)'(7);
  assign sb_cols_sum = {1'b0, width} + (DIM_W + 1)'(63);
  assign sb_rows_sum = {1'b0, height} + (DIM_W + 1)'(63);
  assign sb_cols = sb_cols_sum[SB_COL_W+6:6];
  assign sb_rows = sb_rows_sum[SB_ROW_W+6:6];
  assign sb_count = sb_cols * sb_rows;
  assign recon_need = 32'(sb_count) * 32'(RECON_SB_BYTES);
  assign mvf_need = 32'(sb_count) * 32'(MVF_SB_BYTES);
  assign tile_sb_cols = sb_cols >> frame_ctrl.tile_cols_log2;

  // Checks
  assign size_error = width[0] || height[0]
      || (width < DIM_W'(MIN_DIM)) || (width > DIM_W'(MAX_WIDTH))
      || (height < DIM_W'(MIN_DIM)) || (height > DIM_W'(MAX_HEIGHT));

  assign align_error = (desc_i[DW_SRC_Y_LO][3:0] != '0) || (desc_i[DW_SRC_UV_LO][3:0] != '0)
      || (desc_i[DW_OUT_LO][3:0] != '0) || (globals_i.recon_base[3:0] != '0)
      || (globals_i.mvf_base[3:0] != '0) || (globals_i.sym_base[3:0] != '0)
      || (globals_i.stg_base[3:0] != '0);

  assign stride_error = (stride[3:0] != '0) || (stride < 16'(width));

  assign tile_error = (frame_ctrl.tile_cols_log2 > TILE_LOG2_W'(3))
      || ((frame_ctrl.tile_cols_log2 != '0) && (tile_sb_cols < (SB_COL_W + 1)'(MIN_TILE_SB)));

  assign field_error = (frame_ctrl.fixed_part > FIXED_PART_4) || (qp_ctrl.rc_mode == 2'd3)
      || (TLAYER_EN && (layer_ctrl.layers_m1 == 2'd3));

  // A frame qindex of 0 would code a lossless frame, which the block does not support
  assign lossless_error = (qp_ctrl.base_qindex == '0)
      || (((qp_ctrl.rc_mode == RC_CBR) || (qp_ctrl.rc_mode == RC_VBR)) && (qp_ctrl.min_qindex == '0));

  // Rate settings of the bucket modes
  assign bucket_mode = (qp_ctrl.rc_mode == RC_CBR) || (qp_ctrl.rc_mode == RC_VBR);
  assign buf_ctrl = desc_i[DW_BUF_CTRL];

  assign rate_error = bucket_mode && ((qp_ctrl.min_qindex > qp_ctrl.max_qindex)
      || (desc_i[DW_TARGET_KBPS] == '0) || (desc_i[DW_TARGET_KBPS] > KBPS_MAX)
      || (desc_i[DW_FRAME_DUR] == '0) || (desc_i[DW_FRAME_DUR] > KBPS_MAX)
      || (buf_ctrl.size_ms == '0) || (buf_ctrl.initial_ms > buf_ctrl.size_ms)
      || ((qp_ctrl.rc_mode == RC_VBR) && ((desc_i[DW_MAX_KBPS] < desc_i[DW_TARGET_KBPS])
      || (desc_i[DW_MAX_KBPS] > KBPS_MAX))));

  if (TLAYER_EN) begin : g_layer_check
    wv_desc_pattern_t pattern;
    logic             active;

    assign active = pattern_active(desc_i, 1'b1);

    always_comb begin
      layer_error = 1'b0;
      for (int p = 0; p < PATTERN_MAX; p++) begin
        pattern = desc_i[DW_PATTERN0+p];
        if (active && (p <= int'(layer_ctrl.period_m1)) && (pattern.layer > layer_ctrl.layers_m1)) begin
          layer_error = 1'b1;
        end
      end
      for (int l = 0; l < LAYER_MAX; l++) begin
        if (active && bucket_mode && (l <= int'(layer_ctrl.layers_m1))) begin
          if ((desc_i[DW_LAYER_KBPS0+l] == '0) || (desc_i[DW_LAYER_KBPS0+l] > KBPS_MAX)) begin
            layer_error = 1'b1;
          end
          if ((l > 0) && (desc_i[DW_LAYER_KBPS0+l] < desc_i[DW_LAYER_KBPS0+l-1])) begin
            layer_error = 1'b1;
          end
        end
      end
    end
  end else begin : g_no_layer_check
    assign layer_error = 1'b0;
  end

  assign buffer_error = (desc_i[DW_OUT_SIZE] < OUT_SIZE_MIN) || (desc_i[DW_OUT_SIZE][3:0] != '0)
      || (globals_i.recon_buf_size < recon_need) || (globals_i.recon_buf_size[3:0] != '0)
      || (globals_i.mvf_buf_size < mvf_need) || (globals_i.mvf_buf_size[3:0] != '0)
      || (globals_i.sym_half_size < SYM_HALF_MIN) || (globals_i.sym_half_size[6:0] != '0)
      || (globals_i.stg_size < STG_SIZE_MIN) || (globals_i.stg_size[3:0] != '0);

  // Result
  assign geom_o.geom_error = size_error || align_error || stride_error || tile_error
      || field_error || lossless_error || buffer_error || rate_error || layer_error;
  assign geom_o.mi_cols = mi_cols_sum[MI_COL_W+2:3];
  assign geom_o.mi_rows = mi_rows_sum[MI_ROW_W+2:3];
  assign geom_o.sb_cols = sb_cols;
  assign geom_o.sb_rows = sb_rows;
  assign geom_o.width = width;
  assign geom_o.height = height;

endmodule : wv_fctl_geom
/* verilator lint_on UNUSEDSIGNAL */
