// =============================================================================
// wv_md_ipath_chk.sv : inter path assertions
// =============================================================================

module wv_md_ipath_chk
  import wv_pkg::*;
  import wv_md_pkg::*;
  import wv_md_inter_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             stop_i,
    input logic             inter_frame_q,
    input logic             inter_busy,
    input logic             inter_cost_en,
    input logic             walk_cost_en_i,
    input logic             inter_src_en,
    input logic             txb_src_en_i,
    input logic             md_me_cand_en_o,
    input logic             md_me_win_rd_valid_o,
    input logic             job_push,
    input logic             job_room,
    input logic             cmd_take,
    input logic             kind_room,
    input logic             size_room,
    input logic             pack_push,
    input logic             pred_room,
    input logic             mcp_valid,
    input logic       [5:0] pred_level_q,
    input logic             beat_take,
    input logic             mc_job_take,
    input logic             owner_room,
    input logic             mc_pred_valid,
    input logic             owner_valid,
    input logic             tq_beat,
    input logic             size_valid,
    input logic       [6:0] owed_q,
    input logic             kind_valid,
    input logic             cmd_inter,
    input logic             txb_valid_i,
    input wv_md_inter_req_t blk_req_i,
    input wv_md_inter_rsp_t rsp
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || stop_i);

  // The shared ports never carry two reads in one cycle
  assert property (!(inter_cost_en && walk_cost_en_i));
  assert property (!(inter_src_en && txb_src_en_i));

  // Motion estimation is read on inter frames only
  assert property (md_me_cand_en_o |-> inter_frame_q);
  assert property (md_me_win_rd_valid_o |-> inter_frame_q);

  // A block starts the first tier only while the unit is free, and inter
  // commands come only from a block with an inter candidate
  assert property (blk_req_i.start |-> !inter_busy);
  assert property (txb_valid_i && cmd_inter |-> rsp.valid);

  // The queues of the transform path never overflow
  assert property (job_push |-> job_room && size_room);
  assert property (cmd_take |-> kind_room);
  assert property (pack_push |-> pred_room);
  assert property (mc_job_take |-> owner_room);

  // Every predicted beat has an owner, and a transform beat has its size
  assert property (mc_pred_valid |-> owner_valid);
  assert property (tq_beat |-> size_valid);

  // Every transform beat was promised when its job started
  assert property (pack_push |-> owed_q != '0);
  assert property (beat_take |-> kind_valid);

  // The prediction level counts every beat held and stays within the credits
  assert property (mcp_valid |-> pred_level_q != '0);
  assert property (7'(pred_level_q) + owed_q <= 7'd32);

endmodule : wv_md_ipath_chk

bind wv_md_ipath wv_md_ipath_chk u_wv_md_ipath_chk (.*);
