// =============================================================================
// tb_ctrl.sv : control and rate-control unit testbench
// =============================================================================

module tb_ctrl_core #(
    parameter bit TLAYER_EN = 1'b1,
    parameter bit ROI_EN    = 1'b1
);

  import wv_pkg::*;
  import wv_ctrl_pkg::*;
  import ctrl_model_pkg::*;

  // Rate control of the encoder model
  import "DPI-C" function void wv_model_rc_reset();
  import "DPI-C" function void wv_model_rc_grant(
    input int unsigned desc[48],
    input int layer,
    input int intra,
    input int keyframe,
    input int sbs,
    output int qindex,
    output int lf_level,
    output int est_log,
    output int reinit
  );
  import "DPI-C" function void wv_model_rc_enter_write();
  import "DPI-C" function int wv_model_rc_overflows(input longint bytes);
  import "DPI-C" function void wv_model_rc_commit(input longint bytes);
  import "DPI-C" function void wv_model_rc_drop(input longint bytes);
  import "DPI-C" function void wv_model_rc_discard();

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 400000;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      finish_test($sformatf("watchdog after %0d cycles", cycle));
    end
  end

  // ===========================================================================
  // Device
  // ===========================================================================
  logic          [LITE_ADDR_W-1:0]               awaddr = '0;
  logic                                          awvalid = 1'b0;
  logic                                          awready;
  logic          [           31:0]               wdata = '0;
  logic          [            3:0]               wstrb = '0;
  logic                                          wvalid = 1'b0;
  logic                                          wready;
  logic          [            1:0]               bresp;
  logic                                          bvalid;
  logic                                          bready = 1'b1;
  logic          [LITE_ADDR_W-1:0]               araddr = '0;
  logic                                          arvalid = 1'b0;
  logic                                          arready;
  logic          [           31:0]               rdata;
  logic          [            1:0]               rresp;
  logic                                          rvalid;
  logic                                          rready = 1'b1;
  logic                                          irq;

  wv_frame_cfg_t                                 enc_cfg;
  wv_frame_cfg_t                                 wr_cfg;
  wv_frame_cfg_t                                 commit_cfg;
  wv_rc_cfg_t                                    rc_cfg;
  logic                                          rc_req;
  logic                                          rc_ack;
  logic          [   QINDEX_W-1:0]               rc_qindex;
  logic          [   SEGMENTS-1:0][QINDEX_W-1:0] rc_seg_qindex;
  logic          [ LF_LEVEL_W-1:0]               rc_lf_level;
  wv_rc_cfg_t                                    rc_wr_cfg;
  logic                                          rc_transfer;
  logic                                          rc_wr_drop;
  logic                                          rc_wr_discard;
  logic                                          prob_setup;
  logic                                          prob_setup_done = 1'b0;
  logic                                          pipe_start;
  logic          [            5:0]               stage_done = '0;
  logic                                          me_pipe_start;
  logic                                          me_en;
  logic                                          enc_wr_idle = 1'b1;
  logic                                          prob_end;
  logic                                          prob_end_done = 1'b0;
  logic                                          bsw_start;
  logic                                          bsw_done = 1'b0;
  logic          [           31:0]               bsw_bytes = '0;
  logic                                          wr_wr_idle = 1'b1;
  logic                                          rc_bytes_valid;
  logic          [           31:0]               rc_bytes;
  logic                                          rc_drop_valid;
  logic                                          rc_drop;
  logic                                          drop_force = 1'b0;
  logic                                          commit;
  logic                                          discard;
  logic                                          stop;
  logic                                          rd_err = 1'b0;
  logic                                          wr_err = 1'b0;
  logic          [   AXI_ID_W-1:0]               err_id = '0;
  logic                                          tok_overflow = 1'b0;
  logic                                          bsw_overflow = 1'b0;
  logic                                          mem_idle;

  wv_ctrl #(
      .TLAYER_EN(TLAYER_EN),
      .ROI_EN   (ROI_EN)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .s_axil_awaddr         (awaddr),
      .s_axil_awprot         (3'b000),
      .s_axil_awvalid        (awvalid),
      .s_axil_awready        (awready),
      .s_axil_wdata          (wdata),
      .s_axil_wstrb          (wstrb),
      .s_axil_wvalid         (wvalid),
      .s_axil_wready         (wready),
      .s_axil_bresp          (bresp),
      .s_axil_bvalid         (bvalid),
      .s_axil_bready         (bready),
      .s_axil_araddr         (araddr),
      .s_axil_arprot         (3'b000),
      .s_axil_arvalid        (arvalid),
      .s_axil_arready        (arready),
      .s_axil_rdata          (rdata),
      .s_axil_rresp          (rresp),
      .s_axil_rvalid         (rvalid),
      .s_axil_rready         (rready),
      .irq_o                 (irq),
      .fctl_enc_cfg_o        (enc_cfg),
      .fctl_rc_req_o         (rc_req),
      .fctl_rc_cfg_o         (rc_cfg),
      .rc_fctl_ack_i         (rc_ack),
      .rc_fctl_qindex_i      (rc_qindex),
      .rc_fctl_seg_qindex_i  (rc_seg_qindex),
      .rc_fctl_lf_level_i    (rc_lf_level),
      .fctl_prob_setup_o     (prob_setup),
      .prob_fctl_setup_done_i(prob_setup_done),
      .fctl_pipe_start_o     (pipe_start),
      .mem_fctl_done_i       (stage_done[0]),
      .ie_fctl_done_i        (stage_done[1]),
      .md_fctl_done_i        (stage_done[2]),
      .lf_fctl_done_i        (stage_done[3]),
      .tok_fctl_done_i       (stage_done[4]),
      .me_fctl_done_i        (stage_done[5]),
      .fctl_me_pipe_start_o  (me_pipe_start),
      .fctl_me_en_o          (me_en),
      .mem_fctl_enc_wr_idle_i(enc_wr_idle),
      .fctl_prob_end_o       (prob_end),
      .prob_fctl_end_done_i  (prob_end_done),
      .fctl_wr_cfg_o         (wr_cfg),
      .fctl_bsw_start_o      (bsw_start),
      .bsw_fctl_done_i       (bsw_done),
      .bsw_fctl_bytes_i      (bsw_bytes),
      .mem_fctl_wr_wr_idle_i (wr_wr_idle),
      .fctl_rc_bytes_valid_o (rc_bytes_valid),
      .fctl_rc_wr_cfg_o      (rc_wr_cfg),
      .fctl_rc_transfer_o    (rc_transfer),
      .fctl_rc_bytes_o       (rc_bytes),
      .fctl_rc_drop_o        (rc_wr_drop),
      .fctl_rc_wr_discard_o  (rc_wr_discard),
      .rc_fctl_drop_valid_i  (rc_drop_valid),
      .rc_fctl_drop_i        (rc_drop || drop_force),
      .fctl_commit_o         (commit),
      .fctl_commit_cfg_o     (commit_cfg),
      .fctl_discard_o        (discard),
      .fctl_stop_o           (stop),
      .mem_fctl_rd_err_i     (rd_err),
      .mem_fctl_wr_err_i     (wr_err),
      .mem_fctl_err_id_i     (err_id),
      .tok_fctl_overflow_i   (tok_overflow),
      .bsw_fctl_overflow_i   (bsw_overflow),
      .mem_fctl_idle_i       (mem_idle)
  );

  wv_rc #(
      .TLAYER_EN(TLAYER_EN),
      .ROI_EN   (ROI_EN)
  ) u_rc (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .fctl_rc_stop_i       (stop),
      .fctl_rc_req_i        (rc_req),
      .fctl_rc_cfg_i        (rc_cfg),
      .rc_fctl_ack_o        (rc_ack),
      .rc_fctl_qindex_o     (rc_qindex),
      .rc_fctl_seg_qindex_o (rc_seg_qindex),
      .rc_fctl_lf_level_o   (rc_lf_level),
      .fctl_rc_wr_cfg_i     (rc_wr_cfg),
      .fctl_rc_transfer_i   (rc_transfer),
      .fctl_rc_bytes_valid_i(rc_bytes_valid),
      .fctl_rc_bytes_i      (rc_bytes),
      .rc_fctl_drop_valid_o (rc_drop_valid),
      .rc_fctl_drop_o       (rc_drop),
      .fctl_rc_commit_i     (commit),
      .fctl_rc_drop_i       (rc_wr_drop),
      .fctl_rc_wr_discard_i (rc_wr_discard)
  );

  // ===========================================================================
  // Behavioural units
  // ===========================================================================
  int unsigned delay_max = 12;
  int unsigned stage_delay_max = 60;
  int unsigned drain_max = 40;
  bit          auto_setup = 1;
  bit          auto_stages = 1;
  bit          auto_end = 1;
  bit          auto_bsw = 1;
  bit          idle_noise = 1;
  int unsigned setup_count;
  int unsigned end_count;
  int unsigned bsw_count;
  int unsigned drain_count;
  int unsigned stage_count          [6];
  int unsigned mem_busy_count;

  function automatic int unsigned delay(int unsigned max);
    return 1 + $urandom_range(0, max);
  endfunction

  bit setup_pending;
  bit end_pending;
  bit bsw_pending;
  bit stage_pending;
  bit me_pending;

  // A request that arrives while its response is held stays pending until the
  // case releases it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_count = 0;
      end_count = 0;
      bsw_count = 0;
      drain_count = 0;
      setup_pending = 0;
      end_pending = 0;
      bsw_pending = 0;
      stage_pending = 0;
      me_pending = 0;
      foreach (stage_count[i]) stage_count[i] = 0;
      prob_setup_done <= 1'b0;
      stage_done <= '0;
      bsw_done <= 1'b0;
      if (auto_end) prob_end_done <= 1'b0;
    end else begin
      prob_setup_done <= 1'b0;
      stage_done <= '0;
      bsw_done <= 1'b0;
      if (auto_end) prob_end_done <= 1'b0;
      if (stop) begin
        setup_count = 0;
        end_count = 0;
        bsw_count = 0;
        setup_pending = 0;
        end_pending = 0;
        bsw_pending = 0;
        stage_pending = 0;
        me_pending = 0;
        foreach (stage_count[i]) stage_count[i] = 0;
        drain_count = $urandom_range(0, drain_max);
      end else begin
        if (drain_count > 0) drain_count--;
        if (prob_setup) setup_pending = 1;
        if (pipe_start) stage_pending = 1;
        if (me_pipe_start) me_pending = 1;
        if (prob_end) end_pending = 1;
        if (bsw_start) bsw_pending = 1;
        if (prob_end_done) end_pending = 0;

        // Probability setup
        if (setup_pending && auto_setup) begin
          setup_count   = delay(delay_max);
          setup_pending = 0;
        end else if (setup_count == 1) begin
          prob_setup_done <= 1'b1;
          setup_count = 0;
        end else if (setup_count > 1) setup_count--;

        // Pipeline stages
        // Motion estimation runs only on the frames it was started for
        for (int i = 0; i < 6; i++) begin
          if ((i < 5 ? stage_pending : me_pending) && auto_stages) stage_count[i] = delay(stage_delay_max);
          else if (stage_count[i] == 1) begin
            stage_done[i] <= 1'b1;
            stage_count[i] = 0;
          end else if (stage_count[i] > 1) stage_count[i]--;
        end
        if (auto_stages) begin
          stage_pending = 0;
          me_pending    = 0;
        end

        // Frame end
        if (end_pending && auto_end) begin
          end_count   = delay(delay_max);
          end_pending = 0;
        end else if (end_count == 1) begin
          prob_end_done <= 1'b1;
          end_count = 0;
        end else if (end_count > 1) end_count--;

        // Writer
        if (bsw_pending && auto_bsw) begin
          bsw_count   = delay(stage_delay_max);
          bsw_pending = 0;
        end else if (bsw_count == 1) begin
          bsw_done  <= 1'b1;
          bsw_bytes <= $urandom_range(1000, bsw_bytes_max);
          bsw_count = 0;
        end else if (bsw_count > 1) bsw_count--;
      end
      mem_busy_count = drain_count + bsw_count;
      foreach (stage_count[i]) mem_busy_count += stage_count[i];
      enc_wr_idle <= !idle_noise || ($urandom_range(0, 3) != 0);
      wr_wr_idle  <= !idle_noise || ($urandom_range(0, 3) != 0);
    end
  end

  assign mem_idle = (drain_count == 0) && (mem_busy_count == 0);

  // Drop forced by the testbench, used once
  always @(posedge clk) begin
    if (rc_drop_valid && drop_force) drop_force <= 1'b0;
  end

  // ===========================================================================
  // Reference model, driven by the cycle strobes of the frame controller
  // ===========================================================================
  ctrl_model model = new(ROI_EN, TLAYER_EN);
  logic [31:0] staging[DESC_WORDS];
  logic [31:0] globals[12];
  int discards_seen;
  int kf_at_resolve;
  int abort_at_commit;
  int push_at_pop;
  int flush_at_pop;
  int abort_at_pop;
  int w1c_at_set;
  int refill_in_drain;
  int read_at_push;
  int frames_started;
  bit no_start_expected;

  // Rate control of the model, driven by the control model's frames
  bit rate_grant_open;
  int unsigned rate_desc[48];
  int rate_est;
  int rate_reinit;
  int rate_q;
  int rate_lf;
  int rate_seg[SEGMENTS];
  bit rate_drop;
  int rate_grants_bucket;
  int rate_drops;
  int bsw_bytes_max = 200000;

  function automatic bit word_kept(int index);
    if (!TLAYER_EN && index >= DW_LAYER_CTRL && index < DW_ROI_CTRL) return 0;
    if (!ROI_EN && index >= DW_ROI_CTRL && index < DW_ROI0 + 2 * ROI_MAX) return 0;
    return 1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      model.reset();
      wv_model_rc_reset();
      rate_grant_open = 0;
    end else begin
      automatic int level = int'(u_dut.cmdq_reg_level);

      // Rate control: an answer (which may meet the stop that discards it), entry
      // to the write phase, stop, outcomes, then requests
      if (rc_ack) begin
        if (!rate_grant_open) model.fail("rate-control answer with no request");
        if (int'(rc_qindex) != rate_q)
          model.fail($sformatf("rate qindex %0d, expected %0d", rc_qindex, rate_q));
        if (int'(rc_lf_level) != rate_lf)
          model.fail($sformatf("rate lf_level %0d, expected %0d", rc_lf_level, rate_lf));
        rate_grant_open = 0;
      end
      if (rc_transfer != bsw_start) model.fail("rate-control transfer pulse");
      if (bsw_start) wv_model_rc_enter_write();
      if (stop) rate_grant_open = 0;
      if (commit && model.wr != null) wv_model_rc_commit(longint'(model.wr.bytes));
      if (rc_wr_drop && model.wr != null) wv_model_rc_drop(longint'(model.wr.bytes));
      if (rc_wr_discard) wv_model_rc_discard();
      if (rc_req && model.enc != null) begin
        automatic ctrl_frame f = model.enc;
        foreach (rate_desc[i]) rate_desc[i] = f.desc[i];
        wv_model_rc_grant(rate_desc, f.layer, int'(f.frame_type != 1), int'(f.frame_type == 0),
                          ((f.width + 63) / 64) * ((f.height + 63) / 64), rate_q, rate_lf, rate_est,
                          rate_reinit);
        rate_seg[0] = rate_q;
        for (int i = 1; i < SEGMENTS; i++) begin
          automatic logic [31:0] word = f.desc[DW_ROI0+2*(i-1)];
          automatic int q = rate_q + int'($signed(word[27:20]));
          if (!f.seg_enable || i > int'(f.desc[DW_ROI_CTRL][2:0])) q = rate_q;
          rate_seg[i] = (q < 0) ? 0 : ((q > 255) ? 255 : q);
        end
        rate_grant_open = 1;
        if (f.desc[DW_QP_CTRL][25:24] != RC_CQP) rate_grants_bucket++;
      end
      if (rc_bytes_valid && model.wr != null)
        rate_drop = (wv_model_rc_overflows(longint'(model.wr.bytes)) != 0);
      if (rc_drop_valid) begin
        if (rc_drop != rate_drop) model.fail($sformatf("rate drop %0b, expected %0b", rc_drop, rate_drop));
        if (rc_drop) rate_drops++;
      end

      if (level != model.queue.size()) begin
        model.fail($sformatf("queue level %0d != model %0d", level, model.queue.size()));
      end

      // Errors and drops of this cycle
      if (!u_dut.u_fctl.stopping) begin
        if (rd_err || wr_err) model.bus_error(rd_err, err_id, commit);
        if (tok_overflow) model.overflow(1, commit);
        if (bsw_overflow) model.overflow(0, commit);
      end
      if (rc_drop_valid && (rc_drop || drop_force) && model.wr != null) model.wr.drop = 1;
      if (prob_setup && model.enc != null) begin
        model.quant(model.enc);
        if (model.enc.desc[DW_QP_CTRL][25:24] != RC_CQP) begin
          model.enc.qindex = rate_q;
          model.enc.lf_level = rate_lf;
          foreach (rate_seg[i]) model.enc.seg_q[i] = rate_seg[i];
        end
        model.check_quant(model.enc, enc_cfg);
      end
      if (rc_req) model.check_cfg(model.enc, enc_cfg);
      if (me_pipe_start && !pipe_start) model.fail("motion estimation start without the pipeline start");
      if (pipe_start && model.enc != null && (me_pipe_start != (model.enc.frame_type == 1)))
        model.fail($sformatf("tag %0d motion estimation start %0b on frame type %0d", model.enc.tag(),
                             me_pipe_start, model.enc.frame_type));
      if (pipe_start && model.enc != null && (me_en != (model.enc.frame_type == 1)))
        model.fail("motion estimation enable does not follow the frame type");
      if (discard) discards_seen++;
      if (u_dut.u_reg.read && u_dut.fctl_stat_push) read_at_push++;
      if (u_dut.u_cmdq.fill_write && u_dut.u_cmdq.drain_active_q
          && u_dut.u_cmdq.fill_entry_q == u_dut.u_cmdq.drain_entry_q)
        refill_in_drain++;
      if (u_dut.u_reg.irq_clear[IRQ_FRAME_DONE] && u_dut.irq_set[IRQ_FRAME_DONE]) w1c_at_set++;

      // Abort request clears when nothing is in flight
      if (model.abort_pend && !u_dut.u_fctl.stopping && model.enc == null && model.wr == null)
        model.abort_pend = 0;
      if (u_dut.reg_fctl_err_clear) model.halted = 0;

      // Stop decision: a cause on the oldest frame stops both frames in this
      // cycle unless a frame retires in it.
      begin
        automatic ctrl_frame old = (model.wr != null) ? model.wr : model.enc;
        automatic bit retire = commit || (u_dut.u_fctl.rec_push && !u_dut.u_fctl.stopping);
        automatic bit cause = (old != null) && ((old.fail >= 0) || old.drop || model.abort_pend);
        if (cause && !retire && !u_dut.u_fctl.stopping && !u_dut.u_fctl.stop_go) begin
          model.fail($sformatf("tag %0d has a stop cause but no stop", old.tag()));
        end
      end
      if (u_dut.u_fctl.stop_go) model.stop_begin();

      // Frame start uses the state at the start of the cycle
      if (u_dut.u_fctl.resolve) begin
        if (model.enc == null) model.fail("resolve with no frame");
        else model.resolve(model.enc);
        if (u_dut.reg_fctl_kf_req) kf_at_resolve++;
      end

      // Retirement
      if (commit) begin
        if (model.wr != null && commit_cfg.tag != 16'(model.wr.tag())) model.fail("commit tag");
        if (u_dut.reg_fctl_abort) abort_at_commit++;
        model.commit();
      end else if (u_dut.u_fctl.rec_push) begin
        if (u_dut.u_fctl.stopping) begin
          automatic bit of_wr = (model.plan.size() != 0) && (model.plan[0] == model.wr);
          automatic bit dropped_wr = of_wr && (model.plan_outcome[0] == OUTCOME_DROPPED);
          if (rc_wr_drop != dropped_wr) model.fail("rate-control drop pulse");
          if (rc_wr_discard != (of_wr && !dropped_wr)) model.fail("rate-control discard pulse");
          model.stop_record();
        end else model.retire_refused();
      end else if (rc_wr_drop || rc_wr_discard) begin
        model.fail("rate-control outcome pulse without a record");
      end

      // Encode to write phase
      if (u_dut.u_fctl.transfer) begin
        if (model.wr != null) model.fail("transfer into a busy write phase");
        model.wr  = model.enc;
        model.enc = null;
      end
      if (bsw_start && (model.wr == null || wr_cfg.tag != 16'(model.wr.tag())))
        model.fail("writer start tag");
      if (bsw_done && model.wr != null) model.wr.bytes = bsw_bytes;

      // Queue
      if (u_dut.u_fctl.start) begin
        ctrl_frame f;
        frames_started++;
        if (no_start_expected) model.fail("frame started while it must not");
        if (model.halted) model.fail("frame started while halted");
        if (model.enc != null) model.fail("start with a busy encode phase");
        if (model.queue.size() == 0) model.fail("start from an empty queue");
        else begin
          f = model.queue.pop_front();
          foreach (globals[i]) f.glob[i] = globals[i];
          model.enc = f;
        end
        if (u_dut.reg_cmdq_push) push_at_pop++;
        if (u_dut.reg_fctl_abort) abort_at_pop++;
        if (u_dut.reg_cmdq_flush) flush_at_pop++;
      end
      if (u_dut.reg_cmdq_flush) model.queue.delete();
      if (u_dut.reg_cmdq_push) begin
        if (level < CMDQ_DEPTH || u_dut.reg_cmdq_flush) begin
          automatic ctrl_frame f = new();
          foreach (staging[i]) f.desc[i] = staging[i];
          model.queue.push_back(f);
        end
      end

      // Requests written this cycle
      if (u_dut.reg_fctl_kf_req) model.kf_pend = 1;
      if (u_dut.reg_fctl_abort) model.abort_pend = 1;
    end
  end

  // ===========================================================================
  // Register port
  // ===========================================================================
  // One driver process serves every access, so that each call site stays
  // small. A request waits for its own completion number.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } lite_req_t;

  lite_req_t lite_queue[$];
  int unsigned lite_issued;
  int unsigned lite_done;
  logic [31:0] lite_rdata;

  initial begin
    lite_req_t req;
    forever begin
      while (lite_queue.size() == 0) @(posedge clk);
      req = lite_queue.pop_front();
      if (req.write) begin
        awaddr  <= req.addr;
        wdata   <= req.data;
        wstrb   <= req.strb;
        awvalid <= 1'b1;
        wvalid  <= 1'b1;
        forever begin
          @(negedge clk);
          if (awready && wready) break;
        end
        @(posedge clk);
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        shadow_write(req.addr, req.data, req.strb);
        forever begin
          @(negedge clk);
          if (bvalid) break;
        end
        if (bresp != AXI_RESP_OKAY) finish_test("write response not OKAY");
      end else begin
        araddr  <= req.addr;
        arvalid <= 1'b1;
        forever begin
          @(negedge clk);
          if (arready) break;
        end
        @(posedge clk);
        arvalid <= 1'b0;
        forever begin
          @(negedge clk);
          if (rvalid) break;
        end
        lite_rdata = rdata;
        if (rresp != AXI_RESP_OKAY) finish_test("read response not OKAY");
      end
      lite_done++;
      @(posedge clk);
    end
  end

  task automatic lite_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, output logic [31:0] result);
    int unsigned ticket;
    lite_req_t   req;
    req.write = write;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    ticket = lite_issued;
    lite_issued++;
    lite_queue.push_back(req);
    wait (lite_done > ticket);
    result = lite_rdata;
  endtask

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    lite_access(1'b1, addr, data, strb, unused);
  endtask

  function automatic void shadow_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    int index;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    if (addr >= REG_DESC_BASE && addr < REG_DESC_BASE + 4 * DESC_WORDS) begin
      index = (addr - REG_DESC_BASE) / 4;
      if (word_kept(index)) staging[index] = (staging[index] & ~mask) | (data & mask);
    end else if (addr >= REG_RECON_BASE_LO && addr <= REG_STG_SIZE) begin
      index = (addr - REG_RECON_BASE_LO) / 4;
      if (index == 1 || index == 4 || index == 7 || index == 10) mask &= 32'hFF;
      globals[index] = (globals[index] & ~mask) | (data & mask);
    end
  endfunction

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    lite_access(1'b0, addr, '0, '0, data);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    axil_read(addr, data);
    if (data !== value) begin
      finish_test($sformatf("%s: read 0x%08x at 0x%03x, expected 0x%08x", what, data, addr, value));
    end
  endtask

  task automatic cmd(input int bits);
    axil_write(REG_CMD, 32'(bits));
  endtask

  // ===========================================================================
  // Descriptors
  // ===========================================================================
  class desc_spec_t;
    int tag;
    int width;
    int height;
    bit kf_req;
    bit intra_only;
    bit error_res;
    bit refresh_ctx;
    int ctx_idx;
    int reset_ctx;
    int tiles;
    int fixed;
    int refresh;
    int ref_enable;
    int slot[3];
    int qindex;
    int min_qindex;
    int rc_mode;
    int roi_count;
    int roi_delta[ROI_MAX];
    int stride;
    int out_size;
    int lf_override;
    int target_kbps;
    int layer_ctrl;
    int pattern[8];
    int layer_kbps[3];

    function new(int tag);
      this.tag = tag;
      width = 128;
      height = 96;
      refresh_ctx = 1;
      fixed = 2;
      refresh = 8'h01;
      ref_enable = 1;
      slot = '{0, 1, 2};
      qindex = 100;
      out_size = 32'h0010_0000;
      lf_override = -1;
      target_kbps = 1000;
    endfunction
  endclass

  function automatic desc_spec_t default_spec(int tag);
    desc_spec_t s = new(tag);
    return s;
  endfunction

  task automatic write_desc_body(input desc_spec_t s);
    logic [31:0] words[DESC_WORDS];
    foreach (words[i]) words[i] = '0;
    words[DW_FRAME_CTRL] = {
      1'b0,
      3'(s.fixed),
      3'(s.tiles),
      2'(s.reset_ctx),
      2'(s.ctx_idx),
      1'b0,
      1'(s.refresh_ctx),
      1'(s.error_res),
      1'(s.intra_only),
      1'(s.kf_req),
      16'(s.tag)
    };
    words[DW_FRAME_SIZE] = {3'b0, 13'(s.height), 3'b0, 13'(s.width)};
    words[DW_REF_CTRL] = {
      12'b0, 8'(s.refresh), 3'(s.ref_enable), 3'(s.slot[2]), 3'(s.slot[1]), 3'(s.slot[0])
    };
    words[DW_SRC_Y_LO] = 32'h0200_0000;
    words[DW_SRC_Y_HI] = 32'h0000_0001;
    words[DW_SRC_UV_LO] = 32'h0280_0000;
    words[DW_SRC_UV_HI] = 32'h0000_0001;
    words[DW_SRC_STRIDE] = (s.stride != 0) ? s.stride : ((s.width + 15) / 16) * 16;
    words[DW_OUT_LO] = 32'h0300_0000 + 32'(s.tag) * 32'h1000;
    words[DW_OUT_SIZE] = s.out_size;
    words[DW_QP_CTRL] = {6'b0, 2'(s.rc_mode), 8'd255, 8'(s.min_qindex), 8'(s.qindex)};
    words[DW_LF_CTRL] = (s.lf_override >= 0) ? (32'h40 | 32'(s.lf_override)) : 32'h0;
    if (s.rc_mode != RC_CQP) begin
      words[DW_TARGET_KBPS] = s.target_kbps;
      words[DW_MAX_KBPS]    = 2 * s.target_kbps;
      words[DW_BUF_CTRL]    = {16'd500, 16'd1000};
      words[DW_FRAME_DUR]   = 33333;
    end
    words[DW_LAYER_CTRL] = s.layer_ctrl;
    for (int p = 0; p < 8; p++) words[DW_PATTERN0+p] = s.pattern[p];
    for (int l = 0; l < 3; l++) words[DW_LAYER_KBPS0+l] = s.layer_kbps[l];
    words[DW_ROI_CTRL] = {28'b0, 1'(s.roi_count != 0), 3'(s.roi_count)};
    for (int r = 0; r < ROI_MAX; r++) begin
      words[DW_ROI0+2*r]   = {4'b0, 8'(s.roi_delta[r]), 10'(r), 10'(r)};
      words[DW_ROI0+2*r+1] = {12'b0, 10'(r + 2), 10'(r + 2)};
    end
    words[DW_SEARCH_CTRL] = {16'(s.tag * 37), 14'b0, 2'(s.tag)};
    for (int i = 0; i < DESC_WORDS; i++) begin
      if (words[i] != staging[i] && (word_kept(i) || words[i] != 0)) begin
        axil_write(REG_DESC_BASE + 12'(4 * i), words[i]);
      end
    end
  endtask

  task automatic push_body(input desc_spec_t s);
    write_desc_body(s);
    cmd(1 << CMD_PUSH);
  endtask

  task automatic program_globals();
    axil_write(REG_RECON_BASE_LO, 32'h0000_0000);
    axil_write(REG_RECON_BASE_HI, 32'h0000_0002);
    axil_write(REG_RECON_BUF_SIZE, 32'h0100_0000);
    axil_write(REG_MVF_BASE_LO, 32'h4000_0000);
    axil_write(REG_MVF_BASE_HI, 32'h0000_0000);
    axil_write(REG_MVF_BUF_SIZE, 32'h0020_0000);
    axil_write(REG_SYM_BASE_LO, 32'h5000_0000);
    axil_write(REG_SYM_BASE_HI, 32'h0000_0000);
    axil_write(REG_SYM_HALF_SIZE, 32'h0010_0000);
    axil_write(REG_STG_BASE_LO, 32'h6000_0000);
    axil_write(REG_STG_BASE_HI, 32'h0000_0000);
    axil_write(REG_STG_SIZE, 32'h0010_0000);
  endtask

  // ===========================================================================
  // Status records against the model
  // ===========================================================================
  int records_checked;

  task automatic check_records_body();
    logic [31:0] status;
    logic [31:0] words[STAT_WORDS];
    wv_status_rec_t got;
    wv_status_rec_t want;
    int level;
    axil_read(REG_STATUS, status);
    level = status[12:8];
    for (int n = 0; n < level; n++) begin
      for (int w = 0; w < STAT_WORDS; w++) axil_read(REG_STAT_WORD0 + 12'(4 * w), words[w]);
      got = {words[4], words[3], words[2], words[1], words[0]};
      if (model.expected.size() == 0) finish_test($sformatf("unexpected record tag %0d", got.tag));
      want = model.expected.pop_front();
      if (got.outcome == OUTCOME_DONE && got.write_cycles == 0) finish_test("zero write cycles");
      if (got.outcome != OUTCOME_CONFIG_ERROR && got.encode_cycles == 0)
        finish_test("zero encode cycles");
      got.encode_cycles = '0;
      got.write_cycles  = '0;
      if (got != want) begin
        finish_test($sformatf(
                    "record tag %0d outcome %0d key %0d buf %0d q %0d lf %0d bytes %0d, expected tag %0d outcome %0d key %0d buf %0d q %0d lf %0d bytes %0d",
                    got.tag,
                    got.outcome,
                    got.keyframe,
                    got.recon_buf,
                    got.qindex,
                    got.lf_level,
                    got.bytes,
                    want.tag,
                    want.outcome,
                    want.keyframe,
                    want.recon_buf,
                    want.qindex,
                    want.lf_level,
                    want.bytes
                    ));
      end
      records_checked++;
      cmd(1 << CMD_STAT_POP);
    end
  endtask

  task automatic wait_idle_body(input int unsigned limit);
    logic [31:0] status;
    longint unsigned start = cycle;
    forever begin
      axil_read(REG_STATUS, status);
      if (status[3:0] == 0 && !status[6] && !status[7] && !status[13]) break;
      if (status[5]) break;
      if (cycle - start > limit) finish_test("block did not become idle");
      if (status[12:8] >= 12) check_records_body();
    end
    check_records_body();
  endtask

  // ===========================================================================
  // Service process for the long sequences, one copy of each body
  // ===========================================================================
  typedef enum int {
    SERVICE_WRITE_DESC,
    SERVICE_PUSH,
    SERVICE_CHECK,
    SERVICE_IDLE
  } service_e;

  typedef struct {
    service_e    kind;
    desc_spec_t  spec;
    int unsigned limit;
  } service_req_t;

  service_req_t service_queue  [$];
  int unsigned  service_issued;
  int unsigned  service_done;

  initial begin
    service_req_t req;
    forever begin
      while (service_queue.size() == 0) @(posedge clk);
      req = service_queue.pop_front();
      case (req.kind)
        SERVICE_WRITE_DESC: write_desc_body(req.spec);
        SERVICE_PUSH: push_body(req.spec);
        SERVICE_CHECK: check_records_body();
        default: wait_idle_body(req.limit);
      endcase
      service_done++;
    end
  end

  task automatic service(input service_e kind, input desc_spec_t spec, input int unsigned limit);
    int unsigned  ticket;
    service_req_t req;
    req.kind = kind;
    req.spec = spec;
    req.limit = limit;
    ticket = service_issued;
    service_issued++;
    service_queue.push_back(req);
    wait (service_done > ticket);
  endtask

  task automatic write_desc(input desc_spec_t s);
    service(SERVICE_WRITE_DESC, s, 0);
  endtask

  task automatic push(input desc_spec_t s);
    service(SERVICE_PUSH, s, 0);
  endtask

  task automatic check_records();
    desc_spec_t none;
    service(SERVICE_CHECK, none, 0);
  endtask

  task automatic wait_idle(input int unsigned limit = 100000);
    desc_spec_t none;
    service(SERVICE_IDLE, none, limit);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_state(input int state, input int unsigned limit = 20000);
    longint unsigned start = cycle;
    while (int'(u_dut.u_fctl.enc_state_q) != state) begin
      @(negedge clk);
      if (cycle - start > limit) finish_test($sformatf("encode state %0d not reached", state));
    end
  endtask

  task automatic wait_wr_state(input int state, input int unsigned limit = 20000);
    longint unsigned start = cycle;
    while (int'(u_dut.u_fctl.wr_state_q) != state) begin
      @(negedge clk);
      if (cycle - start > limit) finish_test($sformatf("write state %0d not reached", state));
    end
  endtask

  task automatic pulse_error(input bit is_read, input int id);
    @(posedge clk);
    rd_err <= is_read;
    wr_err <= !is_read;
    err_id <= AXI_ID_W'(id);
    @(posedge clk);
    rd_err <= 1'b0;
    wr_err <= 1'b0;
  endtask

  // ===========================================================================
  // End of test
  // ===========================================================================
  bit finished;

  task automatic finish_test(input string reason);
    if (finished) return;
    finished = 1;
    if (reason == "" && model.errors != 0) reason = $sformatf("%0d model mismatches", model.errors);
    if (reason == "") begin
      $display("records checked %0d, frames started %0d, committed %0d", records_checked,
               frames_started, model.frames_committed);
      $display("TEST PASSED");
    end else begin
      $error("%s", reason);
      $display("TEST FAILED: %s", reason);
    end
    $finish;
  endtask

  task automatic final_checks();
    wait_idle();
    check_records();
    if (model.expected.size() != 0) finish_test("records missing");
    if (model.abort_pend) finish_test("abort left pending");
    if (discards_seen != model.discards_expected)
      finish_test($sformatf(
                  "discard pulses %0d, expected %0d", discards_seen, model.discards_expected));
    finish_test("");
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  `include "tb_ctrl_cases.svh"

  initial begin
    string test_case;
    int unsigned seed;
    foreach (staging[i]) staging[i] = '0;
    foreach (globals[i]) globals[i] = '0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "regs";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_case(test_case);
  end

endmodule : tb_ctrl_core

module tb_ctrl;
  tb_ctrl_core #(
      .TLAYER_EN(1'b1),
      .ROI_EN   (1'b1)
  ) u_core ();
endmodule : tb_ctrl

module tb_ctrl_reduced;
  tb_ctrl_core #(
      .TLAYER_EN(1'b0),
      .ROI_EN   (1'b0)
  ) u_core ();
endmodule : tb_ctrl_reduced
