// =============================================================================
// wv_md_ctrl_chk.sv : walker assertions
// =============================================================================

module wv_md_ctrl_chk
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         stop_i,
    input logic                         sb_start_i,
    input logic                         walk_done_o,
    input logic                         cand_en_o,
    input logic                         item_wr_o,
    input logic       [ITEM_ADDR_W-1:0] item_addr_o,
    input logic                         txb_valid_o,
    input wv_md_txb_t                   txb_o,
    input logic                         restore_o,
    input logic                         commit_o,
    input logic                         have_top_sb_i,
    input logic                         have_left_sb_i,
    input logic       [            2:0] level_q,
    input logic                         walking
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || stop_i);

  // A walk starts only when none runs, and reads candidates only while it runs
  assert property (sb_start_i |-> !walking);
  assert property (cand_en_o |-> walking);
  assert property (walk_done_o |=> !walking);

  // Items fit the bank, so no SB wraps the item store
  assert property (item_wr_o |-> item_addr_o != '1);

  // Copy controls never meet
  assert property (!(restore_o && commit_o));
  assert property (!(sb_start_i && (restore_o || commit_o)));

  // Walker stays inside the tree
  assert property (level_q <= 3'd3);

  // Transform blocks stay inside the SB plane
  assert property (txb_valid_o |-> (txb_o.plane == PLANE_Y) || (txb_o.x < 6'd32 && txb_o.y < 6'd32));

  // Final top-left block of an SB that reads the corner of the SB row above
  cover property (txb_valid_o && txb_o.final_pass && txb_o.x == '0 && txb_o.y == '0 && have_top_sb_i
                  && have_left_sb_i && txb_o.mode inside {TM_PRED, D135_PRED, D117_PRED, D153_PRED});

endmodule : wv_md_ctrl_chk

bind wv_md_ctrl wv_md_ctrl_chk u_wv_md_ctrl_chk (
    .walking(state_q != ST_IDLE),
    .*
);
