// =============================================================================
// wv_ctrl_pkg.sv : control unit types and decode functions
// =============================================================================

package wv_ctrl_pkg;

  import wv_pkg::*;

  // ===========================================================================
  // Descriptor and global registers
  // ===========================================================================
  typedef logic [DESC_WORDS-1:0][31:0] wv_desc_t;

  // The queue moves a descriptor in parts of four words
  localparam int unsigned DESC_PART_WORDS = 4;
  localparam int unsigned DESC_PART_BITS = DESC_PART_WORDS * 32;
  localparam int unsigned DESC_PARTS = DESC_WORDS / DESC_PART_WORDS;
  localparam int unsigned DESC_PART_W = 4;

  typedef struct packed {
    axi_addr_t   recon_base;
    logic [31:0] recon_buf_size;
    axi_addr_t   mvf_base;
    logic [31:0] mvf_buf_size;
    axi_addr_t   sym_base;
    logic [31:0] sym_half_size;
    axi_addr_t   stg_base;
    logic [31:0] stg_size;
  } wv_globals_t;

  // Minimum sizes in bytes
  localparam logic [31:0] OUT_SIZE_MIN = 32'd256;
  localparam logic [31:0] SYM_HALF_MIN = 32'd4096;
  localparam logic [31:0] STG_SIZE_MIN = 32'd4096;
  localparam int unsigned RECON_SB_BYTES = 6144;
  localparam int unsigned MVF_SB_BYTES = 512;
  localparam int unsigned MIN_TILE_SB = 4;

  // Layer pattern and rate limits
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned RATE_W = 21;
  localparam int unsigned KBPS_W = 20;
  localparam int unsigned DUR_W = 20;
  localparam int unsigned SBS_W = 12;
  localparam int unsigned PHASES_W = 4;
  localparam logic [31:0] KBPS_MAX = 32'd1048575;

  // ===========================================================================
  // STATUS register
  // ===========================================================================
  typedef struct packed {
    logic                    kf_pending;
    logic                    stopping;
    logic [STAT_LEVEL_W-1:0] stat_level;
    logic                    wr_busy;
    logic                    enc_busy;
    logic                    halted;
    logic                    queue_full;
    logic [CMDQ_LEVEL_W-1:0] queue_level;
  } wv_status_t;

  // ===========================================================================
  // Reference state, committed or speculative
  // ===========================================================================
  typedef struct packed {
    logic                                  valid;
    logic [REF_SLOTS-1:0]                  slot_valid;
    logic [REF_SLOTS-1:0][RECON_IDX_W-1:0] slot_buf;
    logic [REF_SLOTS-1:0][DIM_W-1:0]       slot_width;
    logic [REF_SLOTS-1:0][DIM_W-1:0]       slot_height;
    logic [DIM_W-1:0]                      last_width;
    logic [DIM_W-1:0]                      last_height;
    logic                                  last_show;
    logic                                  last_intra_only;
    logic                                  last_key;
    logic [1:0]                            last_layer;
    logic [MVF_IDX_W-1:0]                  mvf_last;
    logic                                  sym_half;
  } wv_ref_state_t;

  // ===========================================================================
  // Frame resolution, two register stages
  // ===========================================================================
  typedef struct packed {
    logic                geom_error;
    logic [MI_COL_W-1:0] mi_cols;
    logic [MI_ROW_W-1:0] mi_rows;
    logic [SB_COL_W:0]   sb_cols;
    logic [SB_ROW_W:0]   sb_rows;
    logic [DIM_W-1:0]    width;
    logic [DIM_W-1:0]    height;
  } wv_frame_geom_t;

  typedef struct packed {
    logic                        cfg_error;
    wv_frame_type_e              frame_type;
    logic                        show_frame;
    logic                        error_res;
    logic [1:0]                  reset_ctx;
    logic                        refresh_ctx;
    logic                        frame_parallel;
    logic [1:0]                  frame_ctx_idx;
    logic                        last_was_key;
    logic [1:0]                  layer;
    logic [PHASE_W-1:0]          phase;
    logic [PHASE_W-1:0]          next_phase;
    logic [2:0]                  ref_enable;
    logic [2:0][2:0]             ref_slot;
    logic [2:0][RECON_IDX_W-1:0] ref_buf;
    logic [2:0][DIM_W-1:0]       ref_width;
    logic [2:0][DIM_W-1:0]       ref_height;
    logic [7:0]                  refresh_flags;
    logic [RECON_IDX_W-1:0]      recon_buf;
    logic [MVF_IDX_W-1:0]        mvf_wr_buf;
    logic [MVF_IDX_W-1:0]        mvf_rd_buf;
    logic                        use_prev_mvs;
    logic                        sym_half;
    axi_addr_t                   sym_base;
    logic                        kf_served;
    logic                        seg_enable;
  } wv_frame_res_t;

  typedef struct packed {
    logic [QINDEX_W-1:0]               base_qindex;
    logic [SEGMENTS-1:0][QINDEX_W-1:0] seg_qindex;
    logic [LF_LEVEL_W-1:0]             lf_level;
  } wv_frame_quant_t;

  // ===========================================================================
  // Rate-control request
  // ===========================================================================
  typedef struct packed {
    wv_rc_mode_e                        rc_mode;
    logic [QINDEX_W-1:0]                base_qindex;
    logic [QINDEX_W-1:0]                min_qindex;
    logic [QINDEX_W-1:0]                max_qindex;
    logic [KBPS_W-1:0]                  target_kbps;
    logic [KBPS_W-1:0]                  max_kbps;
    wv_desc_buf_ctrl_t                  buf_ctrl;
    logic [DUR_W-1:0]                   frame_dur;
    wv_frame_type_e                     frame_type;
    logic [1:0]                         layer;
    logic                               pattern_active;
    logic [1:0]                         layers_m1;
    logic [PHASES_W-1:0]                period;
    logic [LAYER_MAX-1:0][PHASES_W-1:0] layer_phases;
    logic [LAYER_MAX-1:0][KBPS_W-1:0]   layer_kbps;
    logic [SBS_W-1:0]                   sbs;
    logic                               lf_override;
    logic [LF_LEVEL_W-1:0]              lf_level;
    logic                               seg_enable;
    logic [2:0]                         roi_count;
    logic [ROI_MAX-1:0][QINDEX_W-1:0]   roi_qindex_delta;
  } wv_rc_cfg_t;

  // ===========================================================================
  // Descriptor field access
  // ===========================================================================
  // Descriptor words decode as whole structs, so reserved fields go unused
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic axi_addr_t desc_addr(wv_desc_t desc, int unsigned word);
    return {desc[word+1][AXI_ADDR_W-33:0], desc[word]};
  endfunction

  function automatic wv_desc_roi_t desc_roi(wv_desc_t desc, int unsigned index);
    return {desc[DW_ROI0+2*index+1], desc[DW_ROI0+2*index]};
  endfunction

  function automatic logic pattern_active(wv_desc_t desc, logic tlayer_en);
    wv_desc_layer_ctrl_t layer_ctrl;
    layer_ctrl = desc[DW_LAYER_CTRL];
    return tlayer_en && ((layer_ctrl.layers_m1 != '0) || (layer_ctrl.period_m1 != '0));
  endfunction

  // Phases of each layer in one period of the pattern, counted by an adder tree
  function automatic logic [LAYER_MAX-1:0][PHASES_W-1:0] layer_phases(wv_desc_t desc,
                                                                      logic tlayer_en);
    wv_desc_layer_ctrl_t                                  layer_ctrl;
    wv_desc_pattern_t                                     pattern;
    logic                [LAYER_MAX-1:0][PATTERN_MAX-1:0] hit;
    logic                [LAYER_MAX-1:0][   PHASES_W-1:0] phases;
    logic                                                 active;
    layer_ctrl = desc[DW_LAYER_CTRL];
    active     = pattern_active(desc, tlayer_en);
    for (int p = 0; p < PATTERN_MAX; p++) begin
      pattern = desc[DW_PATTERN0+p];
      for (int l = 0; l < LAYER_MAX; l++) begin
        hit[l][p] = active && (p <= int'(layer_ctrl.period_m1)) && (pattern.layer == 2'(l));
      end
    end
    for (int l = 0; l < LAYER_MAX; l++) begin
      phases[l] = ((PHASES_W'(hit[l][0]) + PHASES_W'(hit[l][1]))
          + (PHASES_W'(hit[l][2]) + PHASES_W'(hit[l][3])))
          + ((PHASES_W'(hit[l][4]) + PHASES_W'(hit[l][5]))
          + (PHASES_W'(hit[l][6]) + PHASES_W'(hit[l][7])));
    end
    if (!active) begin
      phases[0] = PHASES_W'(1);
    end
    return phases;
  endfunction

  function automatic wv_rc_cfg_t rc_cfg(wv_desc_t desc, wv_frame_res_t res, wv_frame_geom_t geom,
                                        logic [LAYER_MAX-1:0][PHASES_W-1:0] phases,
                                        logic tlayer_en);
    wv_desc_qp_ctrl_t    qp;
    wv_desc_lf_ctrl_t    lf_ctrl;
    wv_desc_layer_ctrl_t layer_ctrl;
    wv_desc_roi_ctrl_t   roi_ctrl;
    wv_desc_roi_t        roi;
    wv_rc_cfg_t          cfg;
    qp                 = desc[DW_QP_CTRL];
    lf_ctrl            = desc[DW_LF_CTRL];
    layer_ctrl         = desc[DW_LAYER_CTRL];
    roi_ctrl           = desc[DW_ROI_CTRL];
    cfg.rc_mode        = qp.rc_mode;
    cfg.base_qindex    = qp.base_qindex;
    cfg.min_qindex     = qp.min_qindex;
    cfg.max_qindex     = qp.max_qindex;
    cfg.target_kbps    = desc[DW_TARGET_KBPS][KBPS_W-1:0];
    cfg.max_kbps       = desc[DW_MAX_KBPS][KBPS_W-1:0];
    cfg.buf_ctrl       = desc[DW_BUF_CTRL];
    cfg.frame_dur      = desc[DW_FRAME_DUR][DUR_W-1:0];
    cfg.frame_type     = res.frame_type;
    cfg.layer          = res.layer;
    cfg.pattern_active = pattern_active(desc, tlayer_en);
    cfg.layers_m1      = cfg.pattern_active ? layer_ctrl.layers_m1 : 2'd0;
    cfg.period         = cfg.pattern_active ? PHASES_W'(layer_ctrl.period_m1) + 1'b1 : PHASES_W'(1);

    cfg.layer_phases   = phases;
    for (int l = 0; l < LAYER_MAX; l++) begin
      cfg.layer_kbps[l] = cfg.pattern_active ? desc[DW_LAYER_KBPS0+l][KBPS_W-1:0]
          : ((l == 0) ? cfg.target_kbps : '0);
    end

    cfg.sbs         = SBS_W'(geom.sb_cols * geom.sb_rows);
    cfg.lf_override = lf_ctrl.level_override;
    cfg.lf_level    = lf_ctrl.level;
    cfg.seg_enable  = res.seg_enable;
    cfg.roi_count   = roi_ctrl.count;
    for (int i = 0; i < ROI_MAX; i++) begin
      roi                     = desc_roi(desc, i);
      cfg.roi_qindex_delta[i] = roi.qindex_delta;
    end
    return cfg;
  endfunction

  // ===========================================================================
  // Frame configuration from the shadow
  // ===========================================================================
  function automatic wv_frame_cfg_t frame_cfg(wv_desc_t desc, wv_globals_t globals,
                                              wv_frame_geom_t geom, wv_frame_res_t res,
                                              wv_frame_quant_t quant);
    wv_desc_frame_ctrl_t frame_ctrl;
    wv_desc_lf_ctrl_t    lf_ctrl;
    wv_desc_roi_ctrl_t   roi_ctrl;
    wv_desc_roi_t        roi;
    wv_roi_rect_t        rect;
    wv_frame_cfg_t       cfg;
    frame_ctrl            = desc[DW_FRAME_CTRL];
    lf_ctrl               = desc[DW_LF_CTRL];
    roi_ctrl              = desc[DW_ROI_CTRL];

    // identity
    cfg.tag               = frame_ctrl.tag;
    cfg.frame_type        = res.frame_type;
    cfg.show_frame        = res.show_frame;
    cfg.error_res         = res.error_res;
    cfg.reset_ctx         = res.reset_ctx;
    cfg.refresh_ctx       = res.refresh_ctx;
    cfg.frame_parallel    = res.frame_parallel;
    cfg.frame_ctx_idx     = res.frame_ctx_idx;
    cfg.last_was_key      = res.last_was_key;
    cfg.layer             = res.layer;

    // geometry
    cfg.width             = geom.width;
    cfg.height            = geom.height;
    cfg.mi_cols           = geom.mi_cols;
    cfg.mi_rows           = geom.mi_rows;
    cfg.sb_cols           = geom.sb_cols;
    cfg.sb_rows           = geom.sb_rows;
    cfg.tile_cols_log2    = frame_ctrl.tile_cols_log2;
    cfg.fixed_part        = frame_ctrl.fixed_part;
    cfg.search_ctrl       = desc[DW_SEARCH_CTRL];

    // references
    cfg.ref_enable        = res.ref_enable;
    cfg.ref_slot          = res.ref_slot;
    cfg.ref_buf           = res.ref_buf;
    cfg.ref_width         = res.ref_width;
    cfg.ref_height        = res.ref_height;
    cfg.refresh_flags     = res.refresh_flags;
    cfg.recon_buf         = res.recon_buf;
    cfg.mvf_wr_buf        = res.mvf_wr_buf;
    cfg.mvf_rd_buf        = res.mvf_rd_buf;
    cfg.use_prev_mvs      = res.use_prev_mvs;

    // quantizer and loop filter
    cfg.base_qindex       = quant.base_qindex;
    cfg.seg_enable        = res.seg_enable;
    cfg.seg_qindex        = quant.seg_qindex;
    cfg.lf_level          = quant.lf_level;
    cfg.lf_level_override = lf_ctrl.level_override;

    // region of interest
    cfg.roi_count         = res.seg_enable ? roi_ctrl.count : '0;
    for (int i = 0; i < ROI_MAX; i++) begin
      roi             = desc_roi(desc, i);
      rect.x0         = roi.x0;
      rect.y0         = roi.y0;
      rect.x1         = roi.x1;
      rect.y1         = roi.y1;
      cfg.roi_rect[i] = res.seg_enable ? rect : '0;
    end

    // DRAM
    cfg.src_y_base     = desc_addr(desc, DW_SRC_Y_LO);
    cfg.src_uv_base    = desc_addr(desc, DW_SRC_UV_LO);
    cfg.src_stride     = desc[DW_SRC_STRIDE][15:0];
    cfg.out_base       = desc_addr(desc, DW_OUT_LO);
    cfg.out_size       = desc[DW_OUT_SIZE];
    cfg.recon_base     = globals.recon_base;
    cfg.recon_buf_size = globals.recon_buf_size;
    cfg.mvf_base       = globals.mvf_base;
    cfg.mvf_buf_size   = globals.mvf_buf_size;
    cfg.sym_base       = res.sym_base;
    cfg.sym_half_size  = globals.sym_half_size;
    cfg.stg_base       = globals.stg_base;
    cfg.stg_size       = globals.stg_size;
    return cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage : wv_ctrl_pkg
