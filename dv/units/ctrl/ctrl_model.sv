// =============================================================================
// ctrl_model.sv : reference frame controller for the control testbench
// =============================================================================

package ctrl_model_pkg;

  import wv_pkg::*;

  // ===========================================================================
  // Frame in the model
  // ===========================================================================
  class ctrl_frame;
    logic [31:0] desc           [DESC_WORDS];
    logic [31:0] glob           [        12];

    // Resolution of the last attempt
    bit          refused;
    bit          resolved;
    int          frame_type;
    bit          show;
    bit          error_res;
    int          reset_ctx;
    bit          refresh_ctx;
    bit          frame_parallel;
    int          ctx_idx;
    bit          last_was_key;
    int          refresh;
    int          ref_enable;
    int          ref_buf        [         3];
    int          recon_buf;
    int          mvf_wr;
    int          mvf_rd;
    bit          use_prev;
    bit          sym_half;
    bit          served;
    bit          seg_enable;
    int          width;
    int          height;
    int          layer;
    int          phase;
    int          next_phase;

    // Quantizer
    bit          quant_set;
    int          qindex;
    int          seg_q          [  SEGMENTS];
    int          lf_level;

    // Outcome inputs
    int          bytes;
    int          fail;
    bit          drop;

    function new();
      fail = -1;
    endfunction

    function int tag();
      return desc[DW_FRAME_CTRL][15:0];
    endfunction
  endclass

  // ===========================================================================
  // Reference state
  // ===========================================================================
  typedef struct {
    bit valid;
    bit slot_valid[REF_SLOTS];
    int slot_buf[REF_SLOTS];
    int slot_w[REF_SLOTS];
    int slot_h[REF_SLOTS];
    int last_w;
    int last_h;
    bit last_show;
    bit last_intra;
    bit last_key;
    int last_layer;
    int mvf_last;
    bit sym_half;
  } ref_state_t;

  // ===========================================================================
  // Model
  // ===========================================================================
  class ctrl_model;
    bit             roi_en;
    bit             tlayer_en;
    ctrl_frame      queue             [$];
    ctrl_frame      enc;
    ctrl_frame      wr;
    ref_state_t     committed;
    int             committed_phase;
    bit             kf_pend;
    bit             abort_pend;
    bit             halted;
    wv_status_rec_t expected          [$];
    ctrl_frame      plan              [$];
    int             plan_outcome      [$];
    int             errors;
    int             discards_expected;
    int             frames_committed;
    int             refused_count;
    int             layer_count       [3];
    int             forced_resilient;
    int             drops_in_pattern;

    function new(bit roi_en, bit tlayer_en);
      this.roi_en    = roi_en;
      this.tlayer_en = tlayer_en;
      reset();
    endfunction

    function void reset();
      queue.delete();
      expected.delete();
      plan.delete();
      plan_outcome.delete();
      enc             = null;
      wr              = null;
      committed       = '{default: 0};
      committed_phase = 0;
      kf_pend         = 0;
      abort_pend      = 0;
      halted          = 0;
    endfunction

    function void fail(string msg);
      errors++;
      $display("MODEL MISMATCH at %0t: %s", $time, msg);
    endfunction

    // -------------------------------------------------------------------------
    // Speculative view
    // -------------------------------------------------------------------------
    function ref_state_t apply(ref_state_t s, ctrl_frame f);
      ref_state_t n = s;
      n.valid = 1;
      for (int i = 0; i < REF_SLOTS; i++) begin
        if (f.refresh[i]) begin
          n.slot_valid[i] = 1;
          n.slot_buf[i]   = f.recon_buf;
          n.slot_w[i]     = f.width;
          n.slot_h[i]     = f.height;
        end
      end
      n.last_w     = f.width;
      n.last_h     = f.height;
      n.last_show  = f.show;
      n.last_intra = (f.frame_type == 2);
      n.last_key   = (f.frame_type == 0);
      n.last_layer = f.layer;
      n.mvf_last   = f.mvf_wr;
      n.sym_half   = !f.sym_half;
      return n;
    endfunction

    function ref_state_t view();
      return (wr != null) ? apply(committed, wr) : committed;
    endfunction

    // -------------------------------------------------------------------------
    // Descriptor checks
    // -------------------------------------------------------------------------
    function bit geom_error(ctrl_frame f);
      int w = f.desc[DW_FRAME_SIZE][12:0];
      int h = f.desc[DW_FRAME_SIZE][28:16];
      int stride = f.desc[DW_SRC_STRIDE][15:0];
      int tiles = f.desc[DW_FRAME_CTRL][27:25];
      int fixed = f.desc[DW_FRAME_CTRL][30:28];
      int sbc = (w + 63) / 64;
      int sbr = (h + 63) / 64;
      longint need;
      if ((w % 2) != 0 || (h % 2) != 0 || w < 16 || w > 4096 || h < 16 || h > 2304) return 1;
      if (f.desc[DW_SRC_Y_LO][3:0] != 0 || f.desc[DW_SRC_UV_LO][3:0] != 0) return 1;
      if (f.desc[DW_OUT_LO][3:0] != 0) return 1;
      if (f.glob[0][3:0] != 0 || f.glob[3][3:0] != 0 || f.glob[6][3:0] != 0) return 1;
      if (f.glob[9][3:0] != 0) return 1;
      if ((stride % 16) != 0 || stride < w) return 1;
      if (tiles > 3) return 1;
      if (tiles != 0 && (sbc >> tiles) < 4) return 1;
      if (fixed > 5) return 1;
      if (f.desc[DW_QP_CTRL][25:24] == 3) return 1;
      if (f.desc[DW_QP_CTRL][7:0] == 0) return 1;
      if (f.desc[DW_QP_CTRL][25:24] inside {1, 2} && f.desc[DW_QP_CTRL][15:8] == 0) return 1;
      if (tlayer_en && f.desc[DW_LAYER_CTRL][1:0] == 3) return 1;
      if (rate_error(f)) return 1;
      if (f.desc[DW_OUT_SIZE] < 256 || (f.desc[DW_OUT_SIZE] % 16) != 0) return 1;
      need = longint'(sbc) * sbr * 6144;
      if (f.glob[2] < need || (f.glob[2] % 16) != 0) return 1;
      need = longint'(sbc) * sbr * 512;
      if (f.glob[5] < need || (f.glob[5] % 16) != 0) return 1;
      if (f.glob[8] < 4096 || (f.glob[8] % 128) != 0) return 1;
      if (f.glob[11] < 4096 || (f.glob[11] % 16) != 0) return 1;
      return 0;
    endfunction

    // Rate settings of the bucket modes and the layer pattern
    function bit rate_error(ctrl_frame f);
      int mode = f.desc[DW_QP_CTRL][25:24];
      int layers_m1 = f.desc[DW_LAYER_CTRL][1:0];
      int period_m1 = f.desc[DW_LAYER_CTRL][4:2];
      bit active = tlayer_en && (layers_m1 != 0 || period_m1 != 0);
      longint unsigned limit = 1048575;
      if (mode inside {1, 2}) begin
        if (f.desc[DW_QP_CTRL][15:8] > f.desc[DW_QP_CTRL][23:16]) return 1;
        if (f.desc[DW_TARGET_KBPS] == 0 || f.desc[DW_TARGET_KBPS] > limit) return 1;
        if (f.desc[DW_FRAME_DUR] == 0 || f.desc[DW_FRAME_DUR] > limit) return 1;
        if (f.desc[DW_BUF_CTRL][15:0] == 0) return 1;
        if (f.desc[DW_BUF_CTRL][31:16] > f.desc[DW_BUF_CTRL][15:0]) return 1;
      end
      if (mode == 2) begin
        if (f.desc[DW_MAX_KBPS] < f.desc[DW_TARGET_KBPS] || f.desc[DW_MAX_KBPS] > limit) return 1;
      end
      if (active) begin
        for (int p = 0; p <= period_m1; p++) begin
          if (f.desc[DW_PATTERN0+p][1:0] > layers_m1) return 1;
        end
        if (mode inside {1, 2}) begin
          for (int l = 0; l <= layers_m1; l++) begin
            if (f.desc[DW_LAYER_KBPS0+l] == 0 || f.desc[DW_LAYER_KBPS0+l] > limit) return 1;
            if (l > 0 && f.desc[DW_LAYER_KBPS0+l] < f.desc[DW_LAYER_KBPS0+l-1]) return 1;
          end
        end
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Frame start
    // -------------------------------------------------------------------------
    function void resolve(ctrl_frame f);
      ref_state_t v = view();
      bit key;
      bit intra;
      bit inter;
      bit ref_err;
      bit held[RECON_BUFS];
      bit mheld[MVF_BUFS];
      int fc = f.desc[DW_FRAME_CTRL];
      int rc = f.desc[DW_REF_CTRL];
      int roi = f.desc[DW_ROI_CTRL];
      logic [31:0] lc;
      logic [31:0] pat;
      bit active;
      bit err_res;
      int vphase;
      f.width = f.desc[DW_FRAME_SIZE][12:0];
      f.height = f.desc[DW_FRAME_SIZE][28:16];
      key = !v.valid || f.width != v.last_w || f.height != v.last_h || kf_pend || fc[16];
      intra = !key && fc[17];
      inter = !key && !fc[17];
      f.frame_type = key ? 0 : (intra ? 2 : 1);
      f.show = !intra;

      // Layer pattern phase against the view
      lc = f.desc[DW_LAYER_CTRL];
      active = tlayer_en && (lc[1:0] != 0 || lc[4:2] != 0);
      vphase = (wr != null) ? wr.next_phase : committed_phase;
      f.phase = (!active || key || lc[5] || vphase > lc[4:2]) ? 0 : vphase;
      f.next_phase = (!active || f.phase == lc[4:2]) ? 0 : f.phase + 1;
      pat = f.desc[DW_PATTERN0+f.phase];
      f.layer = (active && !key) ? pat[1:0] : 0;
      if (active) begin
        rc = {pat[21:14], pat[4:2], pat[13:11], pat[10:8], pat[7:5]};
      end
      err_res = fc[18] || (tlayer_en && !key && v.valid && f.layer < v.last_layer);
      if (!geom_error(f)) begin
        layer_count[f.layer]++;
        if (err_res && !fc[18]) forced_resilient++;
      end

      f.error_res = err_res;
      f.reset_ctx = (intra && !err_res) ? fc[24:23] : 0;
      f.refresh_ctx = fc[19] && !err_res;
      f.frame_parallel = fc[20] || err_res;
      f.ctx_idx = (inter && !err_res) ? fc[22:21] : 0;
      f.last_was_key = v.last_key;
      f.refresh = key ? 8'hFF : rc[19:12];
      f.ref_enable = inter ? rc[11:9] : 0;
      ref_err = 0;
      for (int k = 0; k < 3; k++) begin
        int slot = rc[3*k+:3];
        f.ref_buf[k] = v.slot_buf[slot];
        if (inter) begin
          if (!v.slot_valid[slot] || v.slot_w[slot] != f.width || v.slot_h[slot] != f.height)
            ref_err = 1;
        end
      end
      if (inter && rc[11:9] == 0) ref_err = 1;
      f.refused = geom_error(f) || ref_err;

      // Recon buffer: held by the committed map or the write-phase frame
      foreach (held[i]) held[i] = 0;
      for (int i = 0; i < REF_SLOTS; i++)
      if (committed.slot_valid[i]) held[committed.slot_buf[i]] = 1;
      if (wr != null) held[wr.recon_buf] = 1;
      f.recon_buf = -1;
      for (int i = 0; i < RECON_BUFS; i++) begin
        if (!held[i] && f.recon_buf < 0) f.recon_buf = i;
      end
      if (f.recon_buf < 0) fail("no free recon buffer");
      foreach (mheld[i]) mheld[i] = 0;
      if (committed.valid) mheld[committed.mvf_last] = 1;
      if (wr != null) mheld[wr.mvf_wr] = 1;
      f.mvf_wr = -1;
      for (int i = 0; i < MVF_BUFS; i++) if (!mheld[i] && f.mvf_wr < 0) f.mvf_wr = i;
      f.mvf_rd = v.mvf_last;
      // The decoder's use of the previous frame's vectors: an inter frame
      // without error resilience whose previous frame was shown and had its size
      f.use_prev = inter && !f.error_res && v.valid && v.last_show && (v.last_w == f.width)
          && (v.last_h == f.height);
      f.sym_half = v.sym_half;
      f.seg_enable = roi_en && roi[3] && (roi[2:0] != 0);
      f.served = key && (kf_pend || fc[16]);
      if (f.served) kf_pend = 0;
      f.resolved = !f.refused;
    endfunction

    // Quantizer as constant QP gives it
    function void quant(ctrl_frame f);
      int base = f.desc[DW_QP_CTRL][7:0];
      int count = f.desc[DW_ROI_CTRL][2:0];
      int lf = f.desc[DW_LF_CTRL];
      f.qindex   = base;
      f.seg_q[0] = base;
      for (int s = 1; s < SEGMENTS; s++) begin
        logic [31:0] word = f.desc[DW_ROI0+2*(s-1)];
        int delta = $signed(word[27:20]);
        int q = base + delta;
        if (!f.seg_enable || s > count) q = base;
        if (q < 0) q = 0;
        if (q > 255) q = 255;
        f.seg_q[s] = q;
      end
      f.lf_level = lf[6] ? lf[5:0] :
          int'(wv_lf_pkg::lf_level_from_qindex(8'(base), f.frame_type == 0));
      f.quant_set = 1;
    endfunction

    // -------------------------------------------------------------------------
    // Records
    // -------------------------------------------------------------------------
    function void push_record(ctrl_frame f, int outcome);
      wv_status_rec_t r = '0;
      r.tag = 16'(f.tag());
      r.outcome = wv_outcome_e'(outcome);
      if (outcome != OUTCOME_CONFIG_ERROR) begin
        if (f.resolved) begin
          r.keyframe   = (f.frame_type == 0);
          r.recon_buf  = 4'(f.recon_buf);
          r.frame_type = 2'(f.frame_type);
        end
        if (f.quant_set) begin
          r.qindex   = 8'(f.qindex);
          r.lf_level = 6'(f.lf_level);
        end
        if (outcome == OUTCOME_DONE || outcome == OUTCOME_DROPPED) r.bytes = f.bytes;
        if (outcome != OUTCOME_DONE) discards_expected++;
      end
      if (outcome == OUTCOME_BUS_ERROR) halted = 1;
      if (outcome == OUTCOME_DROPPED && f == wr) begin
        committed_phase = f.next_phase;
        if (f.next_phase != 0) drops_in_pattern++;
      end
      if (f.resolved && outcome != OUTCOME_CONFIG_ERROR) r.layer = 2'(f.layer);
      if (f.served) begin
        kf_pend  = 1;
        f.served = 0;
      end
      expected.push_back(r);
    endfunction

    function void commit();
      if (wr == null) begin
        fail("commit with no frame in the write phase");
        return;
      end
      if (wr.fail >= 0 || wr.drop)
        fail($sformatf("tag %0d committed although it failed", wr.tag()));
      committed = apply(committed, wr);
      committed_phase = wr.next_phase;
      wr.served = 0;
      push_record(wr, OUTCOME_DONE);
      frames_committed++;
      wr = null;
    endfunction

    function void retire_refused();
      if (enc == null || !enc.refused || wr != null) begin
        fail("refused record without a refused frame");
        return;
      end
      push_record(enc, OUTCOME_CONFIG_ERROR);
      refused_count++;
      enc = null;
    endfunction

    // -------------------------------------------------------------------------
    // Stop: the oldest frame ends, the younger ends with it or restarts
    // -------------------------------------------------------------------------
    function void stop_begin();
      ctrl_frame old = (wr != null) ? wr : enc;
      ctrl_frame young = (wr != null) ? enc : null;
      int outcome;
      if (old == null) begin
        fail("stop with no frame in flight");
        return;
      end
      if (old.fail >= 0) outcome = old.fail;
      else if (old == wr && wr.drop) outcome = OUTCOME_DROPPED;
      else if (abort_pend) begin
        outcome    = OUTCOME_ABORTED;
        abort_pend = 0;
      end else begin
        fail("stop without a cause");
        outcome = OUTCOME_ABORTED;
      end
      if (enc != null && enc.served) begin
        kf_pend = 1;
        enc.served = 0;
      end
      if (wr != null && wr.served) begin
        kf_pend   = 1;
        wr.served = 0;
      end
      plan.push_back(old);
      plan_outcome.push_back(outcome);
      if (young != null && young.fail >= 0) begin
        plan.push_back(young);
        plan_outcome.push_back(young.fail);
      end
    endfunction

    function void stop_record();
      ctrl_frame f;
      int outcome;
      if (plan.size() == 0) begin
        fail("record during a stop with nothing planned");
        return;
      end
      f = plan.pop_front();
      outcome = plan_outcome.pop_front();
      push_record(f, outcome);
      if (f == wr) wr = null;
      else if (f == enc) enc = null;
      // A younger frame left behind by the stop restarts from the encode slot
      if (wr != null && plan.size() == 0) begin
        fail("write frame still present after its record");
      end
    endfunction

    // -------------------------------------------------------------------------
    // Error attribution by AXI ID
    // -------------------------------------------------------------------------
    // An error for a phase with no frame, or for the write phase in its
    // commit cycle, is ignored.
    function void bus_error(bit is_read, int id, bit committing);
      bit to_enc = is_read ? (id <= RID_MVF) : (id <= WID_SYM);
      ctrl_frame f = to_enc ? enc : wr;
      if (f == null || (!to_enc && committing)) return;
      if (f.fail < 0) f.fail = OUTCOME_BUS_ERROR;
    endfunction

    function void overflow(bit on_enc, bit committing);
      ctrl_frame f = on_enc ? enc : wr;
      if (f == null || (!on_enc && committing)) return;
      if (f.fail < 0) f.fail = OUTCOME_OVERFLOW;
    endfunction

    // -------------------------------------------------------------------------
    // Configuration seen by the units
    // -------------------------------------------------------------------------
    function void check_cfg(ctrl_frame f, wv_frame_cfg_t cfg);
      logic [39:0] sym;
      if (f == null) begin
        fail("rate-control request with no frame");
        return;
      end
      if (f.refused) fail($sformatf("tag %0d refused but started", f.tag()));
      if (cfg.tag != 16'(f.tag())) fail($sformatf("tag %0d != %0d", cfg.tag, f.tag()));
      if (int'(cfg.frame_type) != f.frame_type)
        fail($sformatf("tag %0d frame type %0d != %0d", f.tag(), cfg.frame_type, f.frame_type));
      if (cfg.show_frame != f.show) fail("show_frame");
      if (int'(cfg.layer) != f.layer)
        fail($sformatf("tag %0d layer %0d != %0d", f.tag(), cfg.layer, f.layer));
      if (cfg.error_res != f.error_res) fail("error_res");
      if (int'(cfg.reset_ctx) != f.reset_ctx) fail("reset_ctx");
      if (cfg.refresh_ctx != f.refresh_ctx) fail("refresh_ctx");
      if (cfg.frame_parallel != f.frame_parallel) fail("frame_parallel");
      if (int'(cfg.frame_ctx_idx) != f.ctx_idx) fail("frame_ctx_idx");
      if (cfg.last_was_key != f.last_was_key) fail("last_was_key");
      if (int'(cfg.refresh_flags) != f.refresh) fail("refresh_flags");
      if (int'(cfg.ref_enable) != f.ref_enable) fail("ref_enable");
      for (int k = 0; k < 3; k++) begin
        if (f.ref_enable[k] && int'(cfg.ref_buf[k]) != f.ref_buf[k])
          fail($sformatf(
               "tag %0d ref %0d buffer %0d != %0d", f.tag(), k, cfg.ref_buf[k], f.ref_buf[k]));
      end
      if (int'(cfg.recon_buf) != f.recon_buf)
        fail($sformatf("tag %0d recon buffer %0d != %0d", f.tag(), cfg.recon_buf, f.recon_buf));
      if (int'(cfg.mvf_wr_buf) != f.mvf_wr) fail("mvf_wr_buf");
      if (int'(cfg.mvf_rd_buf) != f.mvf_rd) fail("mvf_rd_buf");
      if (cfg.use_prev_mvs != f.use_prev)
        fail($sformatf("tag %0d use_prev_mvs %0d != %0d", f.tag(), cfg.use_prev_mvs, f.use_prev));
      if (int'(cfg.width) != f.width || int'(cfg.height) != f.height) fail("size");
      if (int'(cfg.mi_cols) != (f.width + 7) / 8 || int'(cfg.mi_rows) != (f.height + 7) / 8)
        fail("mi size");
      if (int'(cfg.sb_cols) != (f.width + 63) / 64 || int'(cfg.sb_rows) != (f.height + 63) / 64)
        fail("sb size");
      if (cfg.seg_enable != f.seg_enable) fail("seg_enable");
      sym = {f.glob[7][7:0], f.glob[6]} + (f.sym_half ? 40'(f.glob[8]) : 40'd0);
      if (cfg.sym_base != sym) fail("sym_base");
      if (cfg.recon_base != {f.glob[1][7:0], f.glob[0]}) fail("recon_base");
      if (cfg.src_y_base != {f.desc[DW_SRC_Y_HI][7:0], f.desc[DW_SRC_Y_LO]}) fail("src_y_base");
      if (cfg.out_size != f.desc[DW_OUT_SIZE]) fail("out_size");
      if (cfg.search_ctrl != f.desc[DW_SEARCH_CTRL]) fail("search_ctrl");
    endfunction

    function void check_quant(ctrl_frame f, wv_frame_cfg_t cfg);
      if (f == null) return;
      if (int'(cfg.base_qindex) != f.qindex) fail("base_qindex");
      if (int'(cfg.lf_level) != f.lf_level)
        fail($sformatf("tag %0d lf_level %0d != %0d", f.tag(), cfg.lf_level, f.lf_level));
      for (int s = 0; s < SEGMENTS; s++) begin
        if (int'(cfg.seg_qindex[s]) != f.seg_q[s]) fail($sformatf("seg_qindex %0d", s));
      end
    endfunction
  endclass

endpackage : ctrl_model_pkg
