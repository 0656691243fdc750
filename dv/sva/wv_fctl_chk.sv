// =============================================================================
// wv_fctl_chk.sv : frame controller assertions
// =============================================================================

module wv_fctl_chk
  import wv_pkg::*;
  import wv_ctrl_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic          [             3:0] enc_state_q,
    input logic          [             2:0] wr_state_q,
    input logic          [             1:0] stop_state_q,
    input logic                             start,
    input logic                             resolve,
    input logic                             commit,
    input logic                             halted_q,
    input logic                             stopping,
    input wv_frame_res_t                    res,
    input logic          [  RECON_BUFS-1:0] recon_held,
    input wv_ref_state_t                    committed,
    input wv_frame_cfg_t                    fctl_enc_cfg_o,
    input wv_frame_cfg_t                    fctl_wr_cfg_o,
    input logic                             fctl_stat_push_o,
    input logic          [STAT_LEVEL_W-1:0] stat_fctl_level_i,
    input logic                             fctl_stop_o,
    input logic                             fctl_rc_req_o,
    input logic                             fctl_prob_setup_o,
    input logic                             fctl_pipe_start_o,
    input logic                             fctl_me_pipe_start_o,
    input logic                             fctl_me_en_o,
    input logic                             fctl_prob_end_o,
    input logic                             fctl_bsw_start_o,
    input logic                             fctl_commit_o,
    input logic                             fctl_discard_o,
    input logic                             mem_fctl_rd_err_i,
    input logic                             mem_fctl_wr_err_i,
    input logic                             mem_fctl_idle_i
);

  localparam logic [3:0] E_IDLE = 4'd0;
  localparam logic [3:0] E_SETUP = 4'd5;
  localparam logic [3:0] E_PIPE = 4'd6;
  localparam logic [3:0] E_END = 4'd7;
  localparam logic [2:0] W_IDLE = 3'd0;
  localparam logic [1:0] S_WAIT = 2'd1;
  localparam logic [1:0] S_OLD = 2'd2;

  logic enc_running;
  logic wr_running;

  assign enc_running = (enc_state_q == E_SETUP) || (enc_state_q == E_PIPE)
      || (enc_state_q == E_END);
  assign wr_running = (wr_state_q != W_IDLE);

  // One-cycle pulses
  assert property (@(posedge clk_i) disable iff (!rst_ni) fctl_stop_o |=> !fctl_stop_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fctl_rc_req_o |=> !fctl_rc_req_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fctl_prob_setup_o |=> !fctl_prob_setup_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fctl_pipe_start_o |=> !fctl_pipe_start_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fctl_prob_end_o |=> !fctl_prob_end_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fctl_bsw_start_o |=> !fctl_bsw_start_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fctl_commit_o && fctl_discard_o));

  // Configuration changes only at frame start
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_running && $past(
      enc_running
  ) |-> $stable(
      fctl_enc_cfg_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_running && $past(
      wr_running
  ) |-> $stable(
      fctl_wr_cfg_o
  ));

  // Committed state changes only in the commit cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(commit) |-> $stable(committed));

  // Allocation takes no buffer that a slot or the write-phase frame holds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resolve && !res.cfg_error |-> !recon_held[res.recon_buf]
                   && (res.recon_buf < RECON_IDX_W'(RECON_BUFS)));

  // No frame starts while halted or stopping, and every record finds room
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !halted_q && !stopping);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fctl_stat_push_o |-> stat_fctl_level_i < STAT_LEVEL_W'(STAT_DEPTH));

  // Stopped frames end only with the memory engine idle
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stop_state_q == S_OLD) |-> $past(
      mem_fctl_idle_i
  ));

  // The memory engine reports one error a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(mem_fctl_rd_err_i && mem_fctl_wr_err_i));

  // Motion estimation starts with the pipeline of an inter frame, and its
  // enable changes only at a pipeline start
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fctl_me_pipe_start_o == (fctl_pipe_start_o && fctl_me_en_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fctl_pipe_start_o |-> fctl_me_en_o == (fctl_enc_cfg_o.frame_type == FRAME_INTER));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fctl_pipe_start_o |=> $stable(
      fctl_me_en_o
  ) || fctl_pipe_start_o);

  // Commit only from the write phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> wr_running);

endmodule : wv_fctl_chk

bind wv_fctl wv_fctl_chk u_wv_fctl_chk (
    .enc_state_q (4'(enc_state_q)),
    .wr_state_q  (3'(wr_state_q)),
    .stop_state_q(2'(stop_state_q)),
    .*
);
