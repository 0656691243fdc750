// =============================================================================
// wv_fctl_resolve.sv : frame type, references and buffer choice
// =============================================================================

// Descriptor words, globals and geometry are partly used
/* verilator lint_off UNUSEDSIGNAL */
module wv_fctl_resolve
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
#(
    parameter bit TLAYER_EN = 1'b1,
    parameter bit ROI_EN    = 1'b1
) (
    input  wv_desc_t                        desc_i,
    input  wv_globals_t                     globals_i,
    input  wv_frame_geom_t                  geom_i,
    input  wv_ref_state_t                   view_i,
    input  logic           [   PHASE_W-1:0] view_phase_i,
    input  logic                            kf_pending_i,
    input  logic           [RECON_BUFS-1:0] recon_held_i,
    input  logic           [  MVF_BUFS-1:0] mvf_held_i,
    output wv_frame_res_t                   res_o
);

  wv_desc_frame_ctrl_t                                    frame_ctrl;
  wv_desc_ref_ctrl_t                                      ref_ctrl;
  wv_desc_roi_ctrl_t                                      roi_ctrl;
  logic                                                   keyframe;
  logic                                                   intra_only;
  logic                                                   inter;
  logic                [            2:0][            2:0] ref_slot;
  logic                [            2:0][RECON_IDX_W-1:0] ref_buf;
  logic                [            2:0][      DIM_W-1:0] ref_width;
  logic                [            2:0][      DIM_W-1:0] ref_height;
  logic                [            2:0]                  ref_bad;
  logic                                                   ref_error;
  logic                [RECON_IDX_W-1:0]                  recon_free;
  logic                [  MVF_IDX_W-1:0]                  mvf_free;
  logic                [            2:0]                  ref_enable;
  logic                [            7:0]                  refresh_flags;
  logic                [            1:0]                  layer;
  logic                [    PHASE_W-1:0]                  phase;
  logic                [    PHASE_W-1:0]                  next_phase;
  logic                                                   error_res;

  assign frame_ctrl = desc_i[DW_FRAME_CTRL];
  assign ref_ctrl = desc_i[DW_REF_CTRL];
  assign roi_ctrl = desc_i[DW_ROI_CTRL];

  // Frame type
  assign keyframe = !view_i.valid || (geom_i.width != view_i.last_width)
      || (geom_i.height != view_i.last_height) || kf_pending_i || frame_ctrl.kf_req;
  assign intra_only = !keyframe && frame_ctrl.intra_only;
  assign inter = !keyframe && !frame_ctrl.intra_only;

  // Layer pattern
  if (TLAYER_EN) begin : g_pattern
    wv_desc_layer_ctrl_t layer_ctrl;
    wv_desc_pattern_t    pattern;
    logic                active;

    assign layer_ctrl = desc_i[DW_LAYER_CTRL];
    assign active = pattern_active(desc_i, 1'b1);

    always_comb begin
      phase = '0;
      if (active && !keyframe && !layer_ctrl.restart && (view_phase_i <= layer_ctrl.period_m1)) begin
        phase = view_phase_i;
      end
    end

    assign pattern = desc_i[DW_PATTERN0+32'(phase)];
    assign next_phase = (!active || (phase == layer_ctrl.period_m1)) ? '0 : phase + 1'b1;
    assign layer = (active && !keyframe) ? pattern.layer : 2'd0;

    // A frame below the last frame's layer must not depend on that frame's
    // contexts or MV field, so it is coded error-resilient.
    assign error_res = frame_ctrl.error_res
        || (!keyframe && view_i.valid && (layer < view_i.last_layer));

    always_comb begin
      if (active) begin
        ref_enable    = pattern.ref_enable;
        ref_slot[0]   = pattern.last_slot;
        ref_slot[1]   = pattern.golden_slot;
        ref_slot[2]   = pattern.altref_slot;
        refresh_flags = pattern.refresh_flags;
      end else begin
        ref_enable    = ref_ctrl.ref_enable;
        ref_slot[0]   = ref_ctrl.last_slot;
        ref_slot[1]   = ref_ctrl.golden_slot;
        ref_slot[2]   = ref_ctrl.altref_slot;
        refresh_flags = ref_ctrl.refresh_flags;
      end
    end
  end else begin : g_no_pattern
    assign phase         = '0;
    assign next_phase    = '0;
    assign layer         = 2'd0;
    assign error_res     = frame_ctrl.error_res;
    assign ref_enable    = ref_ctrl.ref_enable;
    assign ref_slot[0]   = ref_ctrl.last_slot;
    assign ref_slot[1]   = ref_ctrl.golden_slot;
    assign ref_slot[2]   = ref_ctrl.altref_slot;
    assign refresh_flags = ref_ctrl.refresh_flags;
  end

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      ref_buf[k] = view_i.slot_buf[ref_slot[k]];
      ref_width[k] = view_i.slot_width[ref_slot[k]];
      ref_height[k] = view_i.slot_height[ref_slot[k]];
      // Every coded slot counts, enabled or not, because the decoder checks all three
      ref_bad[k] = !view_i.slot_valid[ref_slot[k]] || (ref_width[k] != geom_i.width)
          || (ref_height[k] != geom_i.height);
    end
  end

  assign ref_error = inter && ((ref_enable == '0) || (ref_bad != '0));

  // Lowest free recon and MV field buffers
  always_comb begin
    recon_free = '0;
    for (int i = RECON_BUFS - 1; i >= 0; i--) begin
      if (!recon_held_i[i]) begin
        recon_free = RECON_IDX_W'(i);
      end
    end
  end

  always_comb begin
    mvf_free = '0;
    for (int i = MVF_BUFS - 1; i >= 0; i--) begin
      if (!mvf_held_i[i]) begin
        mvf_free = MVF_IDX_W'(i);
      end
    end
  end

  // Result
  always_comb begin
    res_o                = '0;
    res_o.cfg_error      = geom_i.geom_error || ref_error;
    res_o.frame_type     = keyframe ? FRAME_KEY : (intra_only ? FRAME_INTRA_ONLY : FRAME_INTER);
    res_o.show_frame     = !intra_only;
    res_o.error_res      = error_res;
    res_o.reset_ctx      = (intra_only && !error_res) ? frame_ctrl.reset_ctx : 2'd0;
    res_o.refresh_ctx    = frame_ctrl.refresh_ctx && !error_res;
    res_o.frame_parallel = frame_ctrl.frame_parallel || error_res;
    res_o.frame_ctx_idx  = (inter && !error_res) ? frame_ctrl.frame_ctx_idx : 2'd0;
    res_o.last_was_key   = view_i.last_key;
    res_o.layer          = layer;
    res_o.phase          = phase;
    res_o.next_phase     = next_phase;
    res_o.refresh_flags  = keyframe ? 8'hFF : refresh_flags;
    if (inter) begin
      res_o.ref_enable = ref_enable;
      res_o.ref_slot   = ref_slot;
      res_o.ref_buf    = ref_buf;
      res_o.ref_width  = ref_width;
      res_o.ref_height = ref_height;
    end
    res_o.recon_buf = recon_free;
    res_o.mvf_wr_buf = mvf_free;
    res_o.mvf_rd_buf = view_i.mvf_last;
    res_o.use_prev_mvs = inter && !error_res && view_i.last_show
        && !view_i.last_intra_only && (geom_i.width == view_i.last_width)
        && (geom_i.height == view_i.last_height);
    res_o.sym_half = view_i.sym_half;
    res_o.sym_base     = globals_i.sym_base
        + (view_i.sym_half ? AXI_ADDR_W'(globals_i.sym_half_size) : '0);
    res_o.kf_served = keyframe && (kf_pending_i || frame_ctrl.kf_req);
    res_o.seg_enable = ROI_EN && roi_ctrl.enable && (roi_ctrl.count != '0);
  end

endmodule : wv_fctl_resolve
/* verilator lint_on UNUSEDSIGNAL */
