// =============================================================================
// wv_md_mvref_chk.sv : MV reference list assertions
// =============================================================================

module wv_md_mvref_chk
  import wv_pkg::*;
  import wv_md_mi_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             req_valid_i,
    input wv_md_mvref_req_t                 req_i,
    input logic             [ MI_COL_W-1:0] mi_cols_i,
    input logic             [ MI_ROW_W-1:0] mi_rows_i,
    input logic                             s1_valid_q,
    input wv_md_mi_pos_t    [ MI_READS-1:0] mi_pos_o,
    input logic                             md_me_pmv_en_o,
    input logic                             res_valid_o,
    input wv_md_mvref_res_t                 res_o
);

  localparam int unsigned LATENCY = 5;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A block starts inside the frame and its tile, on its own size grid
  assert property (req_valid_i |-> req_i.mi_row < mi_rows_i && req_i.mi_col < mi_cols_i
                                   && req_i.mi_col >= req_i.tile_col_start
                                   && req_i.tile_col_start[2:0] == '0);
  assert property (req_valid_i |-> req_i.bsize >= BLOCK_8X8);

  // Every read stays within the store's areas
  for (genvar port = 0; port < MI_READS; port++) begin : g_pos
    assert property (s1_valid_q |-> mi_pos_o[port].row >= -4'sd3 && mi_pos_o[port].col >= -4'sd3);
  end

  assert property (md_me_pmv_en_o |-> s1_valid_q);

  // Fixed latency, one result per request
  assert property (req_valid_i |-> ##LATENCY res_valid_o);
  assert property (res_valid_o |-> $past(req_valid_i, LATENCY));

  // Contexts in range, and every vector at quarter-pel precision
  assert property (res_valid_o |-> res_o.mode_ctx <= 3'd6 && res_o.ref_p1_ctx <= 3'd4
                                   && res_o.ref_p2_ctx <= 3'd4);
  for (genvar ref_idx = 0; ref_idx < MV_REFS; ref_idx++) begin : g_even
    assert property (res_valid_o |-> !res_o.nearest_mv[ref_idx].row[0]
                                     && !res_o.nearest_mv[ref_idx].col[0]
                                     && !res_o.near_mv[ref_idx].row[0]
                                     && !res_o.near_mv[ref_idx].col[0]
                                     && res_o.best_mv[ref_idx] == res_o.nearest_mv[ref_idx]);
  end

endmodule : wv_md_mvref_chk

bind wv_md_mvref wv_md_mvref_chk u_wv_md_mvref_chk (.*);
