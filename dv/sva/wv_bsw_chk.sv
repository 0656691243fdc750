// =============================================================================
// wv_bsw_chk.sv : writer client handshakes and frame end
// =============================================================================

module wv_bsw_chk
  import wv_pkg::*;
  import wv_bsw_pkg::CODERS;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             fctl_bsw_stop_i,
    input logic                             fctl_bsw_start_i,
    input logic                             bsw_fctl_done_o,
    input logic                             bsw_fctl_overflow_o,
    input logic                             bsw_mem_sym_rd_cmd_valid_o,
    input logic                             mem_bsw_sym_rd_cmd_ready_i,
    input wv_dma_cmd_t                      bsw_mem_sym_rd_cmd_o,
    input logic                             bsw_mem_stg_rd_cmd_valid_o,
    input logic                             mem_bsw_stg_rd_cmd_ready_i,
    input wv_dma_cmd_t                      bsw_mem_stg_rd_cmd_o,
    input logic                             bsw_mem_stg_wr_cmd_valid_o,
    input logic                             mem_bsw_stg_wr_cmd_ready_i,
    input wv_dma_cmd_t                      bsw_mem_stg_wr_cmd_o,
    input logic                             bsw_mem_stg_wr_valid_o,
    input logic                             mem_bsw_stg_wr_ready_i,
    input wv_dma_wdata_t                    bsw_mem_stg_wr_data_o,
    input logic                             bsw_mem_bs_wr_cmd_valid_o,
    input logic                             mem_bsw_bs_wr_cmd_ready_i,
    input wv_dma_cmd_t                      bsw_mem_bs_wr_cmd_o,
    input logic                             bsw_mem_bs_wr_valid_o,
    input logic                             mem_bsw_bs_wr_ready_i,
    input wv_dma_wdata_t                    bsw_mem_bs_wr_data_o,
    // Tile scheduler
    input logic          [CODERS-1:0]       tile_start,
    input logic          [CODERS-1:0][31:0] sym_beats
);

  // Commands hold while they wait. The stop is sampled in the property,
  // because disable iff sees the value after the edge.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bsw_mem_sym_rd_cmd_valid_o && !mem_bsw_sym_rd_cmd_ready_i && !fctl_bsw_stop_i |=>
                   fctl_bsw_stop_i || bsw_mem_sym_rd_cmd_valid_o && $stable(
      bsw_mem_sym_rd_cmd_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bsw_mem_stg_rd_cmd_valid_o && !mem_bsw_stg_rd_cmd_ready_i && !fctl_bsw_stop_i |=>
                   fctl_bsw_stop_i || bsw_mem_stg_rd_cmd_valid_o && $stable(
      bsw_mem_stg_rd_cmd_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bsw_mem_stg_wr_cmd_valid_o && !mem_bsw_stg_wr_cmd_ready_i && !fctl_bsw_stop_i |=>
                   fctl_bsw_stop_i || bsw_mem_stg_wr_cmd_valid_o && $stable(
      bsw_mem_stg_wr_cmd_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bsw_mem_bs_wr_cmd_valid_o && !mem_bsw_bs_wr_cmd_ready_i && !fctl_bsw_stop_i |=>
                   fctl_bsw_stop_i || bsw_mem_bs_wr_cmd_valid_o && $stable(
      bsw_mem_bs_wr_cmd_o
  ));

  // Write data hold while they wait
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bsw_mem_stg_wr_valid_o && !mem_bsw_stg_wr_ready_i && !fctl_bsw_stop_i |=>
                   fctl_bsw_stop_i || bsw_mem_stg_wr_valid_o && $stable(
      bsw_mem_stg_wr_data_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bsw_mem_bs_wr_valid_o && !mem_bsw_bs_wr_ready_i && !fctl_bsw_stop_i |=>
                   fctl_bsw_stop_i || bsw_mem_bs_wr_valid_o && $stable(
      bsw_mem_bs_wr_data_o
  ));

  // Commands have beats, and no command follows a stop
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bsw_mem_stg_wr_cmd_valid_o |-> bsw_mem_stg_wr_cmd_o.beats != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bsw_mem_bs_wr_cmd_valid_o |-> bsw_mem_bs_wr_cmd_o.beats != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fctl_bsw_stop_i |=> !(bsw_mem_sym_rd_cmd_valid_o || bsw_mem_stg_rd_cmd_valid_o ||
                                         bsw_mem_stg_wr_cmd_valid_o || bsw_mem_bs_wr_cmd_valid_o));

  // Write beats of each command, counted against its length
  int unsigned stg_owed_q;
  int unsigned bs_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_owed_q <= 0;
      bs_owed_q  <= 0;
    end else if (fctl_bsw_stop_i) begin
      stg_owed_q <= 0;
      bs_owed_q  <= 0;
    end else begin
      stg_owed_q <= stg_owed_q +
          ((bsw_mem_stg_wr_cmd_valid_o && mem_bsw_stg_wr_cmd_ready_i) ?
           int'(bsw_mem_stg_wr_cmd_o.beats) : 0) -
          ((bsw_mem_stg_wr_valid_o && mem_bsw_stg_wr_ready_i) ? 1 : 0);
      bs_owed_q <= bs_owed_q +
          ((bsw_mem_bs_wr_cmd_valid_o && mem_bsw_bs_wr_cmd_ready_i) ?
           int'(bsw_mem_bs_wr_cmd_o.beats) : 0) -
          ((bsw_mem_bs_wr_valid_o && mem_bsw_bs_wr_ready_i) ? 1 : 0);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || fctl_bsw_stop_i)
                   bsw_mem_stg_wr_valid_o |-> stg_owed_q != 0 ||
                   (bsw_mem_stg_wr_cmd_valid_o && mem_bsw_stg_wr_cmd_ready_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni || fctl_bsw_stop_i)
                   bsw_mem_bs_wr_valid_o |-> bs_owed_q != 0 ||
                   (bsw_mem_bs_wr_cmd_valid_o && mem_bsw_bs_wr_cmd_ready_i));

  // A frame ends once, by done or by overflow
  logic frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= 1'b0;
    end else if (fctl_bsw_stop_i || bsw_fctl_done_o || bsw_fctl_overflow_o) begin
      frame_q <= 1'b0;
    end else if (fctl_bsw_start_i) begin
      frame_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) bsw_fctl_done_o |-> frame_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) bsw_fctl_overflow_o |-> frame_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bsw_fctl_done_o && bsw_fctl_overflow_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fctl_bsw_start_i |-> !frame_q);

  // A tile handed to a coder has at least the beat of its end marker. With
  // no beats the coder never sees the marker and the frame never ends.
  for (genvar coder = 0; coder < CODERS; coder++) begin : g_tile_beats
    assert property (@(posedge clk_i) disable iff (!rst_ni || fctl_bsw_stop_i)
                     tile_start[coder] |-> sym_beats[coder] != '0);
  end

endmodule : wv_bsw_chk

bind wv_bsw wv_bsw_chk u_wv_bsw_chk (.*);
