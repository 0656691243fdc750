// =============================================================================
// wv_fctl_state.sv : committed reference state and speculative view
// =============================================================================

// Only the reference fields of the write-phase frame are used
/* verilator lint_off UNUSEDSIGNAL */
module wv_fctl_state
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
#(
    parameter bit TLAYER_EN = 1'b1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            commit_i,
    input  logic                            drop_i,
    input  logic                            wr_busy_i,
    input  wv_frame_res_t                   wr_res_i,
    input  wv_frame_geom_t                  wr_geom_i,
    output wv_ref_state_t                   committed_o,
    output wv_ref_state_t                   view_o,
    output logic           [   PHASE_W-1:0] view_phase_o,
    output logic           [RECON_BUFS-1:0] recon_held_o,
    output logic           [  MVF_BUFS-1:0] mvf_held_o
);

  wv_ref_state_t                  committed_q;
  wv_ref_state_t                  applied;
  logic          [RECON_BUFS-1:0] slot_held;

  // Write-phase frame applied to the committed state
  always_comb begin
    applied       = committed_q;
    applied.valid = 1'b1;
    for (int i = 0; i < REF_SLOTS; i++) begin
      if (wr_res_i.refresh_flags[i]) begin
        applied.slot_valid[i]  = 1'b1;
        applied.slot_buf[i]    = wr_res_i.recon_buf;
        applied.slot_width[i]  = wr_geom_i.width;
        applied.slot_height[i] = wr_geom_i.height;
      end
    end
    applied.last_width      = wr_geom_i.width;
    applied.last_height     = wr_geom_i.height;
    applied.last_show       = wr_res_i.show_frame;
    applied.last_intra_only = (wr_res_i.frame_type == FRAME_INTRA_ONLY);
    applied.last_key        = (wr_res_i.frame_type == FRAME_KEY);
    applied.last_layer      = wr_res_i.layer;
    applied.mvf_last        = wr_res_i.mvf_wr_buf;
    applied.sym_half        = !wr_res_i.sym_half;
  end

  assign view_o      = wr_busy_i ? applied : committed_q;
  assign committed_o = committed_q;

  // Commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (commit_i) begin
      committed_q <= applied;
    end
  end

  // Pattern phase, advanced by a commit or a drop
  if (TLAYER_EN) begin : g_phase
    logic [PHASE_W-1:0] phase_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q <= '0;
      end else if (commit_i || drop_i) begin
        phase_q <= wr_res_i.next_phase;
      end
    end

    assign view_phase_o = wr_busy_i ? wr_res_i.next_phase : phase_q;
  end else begin : g_no_phase
    assign view_phase_o = '0;
  end

  // Buffers held by the committed map or the write-phase frame. The
  // speculative map holds a subset of these, so it needs no term of its own.
  always_comb begin
    slot_held = '0;
    for (int i = 0; i < REF_SLOTS; i++) begin
      if (committed_q.slot_valid[i]) begin
        slot_held[committed_q.slot_buf[i]] = 1'b1;
      end
    end
    if (wr_busy_i) begin
      slot_held[wr_res_i.recon_buf] = 1'b1;
    end
  end

  assign recon_held_o = slot_held;

  always_comb begin
    mvf_held_o = '0;
    if (committed_q.valid) begin
      mvf_held_o[committed_q.mvf_last] = 1'b1;
    end
    if (wr_busy_i) begin
      mvf_held_o[wr_res_i.mvf_wr_buf] = 1'b1;
    end
  end

endmodule : wv_fctl_state
/* verilator lint_on UNUSEDSIGNAL */
