// =============================================================================
// wv_tq.sv : transform, quantization and reconstruction
// =============================================================================

module wv_tq
  import wv_pkg::*;
  import wv_tq_pkg::*;
  import wv_prob_cost_pkg::BAND_W;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  fctl_tq_stop_i,
    input  logic                                  fctl_tq_frame_start_i,
    // Requests and beats
    input  logic                                  md_tq_req_valid_i,
    output logic                                  tq_md_req_ready_o,
    input  wv_tq_req_t                            md_tq_req_i,
    input  logic                                  md_tq_beat_valid_i,
    output logic                                  tq_md_beat_ready_o,
    input  logic       [TQ_LANES-1:0][       7:0] md_tq_src_i,
    input  logic       [TQ_LANES-1:0][       7:0] md_tq_pred_i,
    // Reconstruction
    output logic                                  tq_md_rec_valid_o,
    input  logic                                  md_tq_rec_ready_i,
    output logic       [TQ_LANES-1:0][       7:0] tq_md_rec_o,
    // Levels
    output logic                                  tq_md_coef_valid_o,
    input  logic                                  md_tq_coef_ready_i,
    output logic       [TQ_LANES-1:0][COEF_W-1:0] tq_md_coef_o,
    // Result
    output logic                                  tq_md_rsp_valid_o,
    input  logic                                  md_tq_rsp_ready_i,
    output wv_tq_rsp_t                            tq_md_rsp_o,
    // Cost tables
    output logic                                  tq_prob_cost_en_o,
    output logic       [         6:0]             tq_prob_cost_addr_o,
    input  logic       [  BAND_W-1:0]             prob_tq_cost_i
);

  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned SAMPLE_DEPTH = 256;
  localparam int unsigned COEF_DEPTH = 64;
  localparam int unsigned EOB_DEPTH = 64;
  localparam int unsigned REC_DEPTH = 2;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned REQ_LEVEL_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned EOB_LEVEL_W = $clog2(EOB_DEPTH + 1);
  localparam int unsigned REC_LEVEL_W = $clog2(REC_DEPTH + 1);
  localparam int unsigned RSP_LEVEL_W = $clog2(RSP_DEPTH + 1);

  logic clear;
  logic active_q;
  logic req_push_ready;
  logic order_push_ready;

  assign clear = fctl_tq_stop_i;

  // No request is taken while in reset or in its first cycle out of it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign tq_md_req_ready_o = req_push_ready && order_push_ready && active_q;

  // Ordered outputs ahead of the rate join
  wv_tq_lanes_t                   order_coef;
  logic                           order_coef_valid;
  logic                           order_coef_ready;
  logic                           order_rsp_valid;
  logic                           order_rsp_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // its rate field is replaced by the rate unit's
  wv_tq_rsp_t                     order_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Outputs of the large path, put in order at the ports
  logic                           large_coef_valid;
  logic                           large_coef_ready;
  wv_tq_lanes_t                   large_coef;
  logic                           large_rec_valid;
  logic                           large_rec_ready;
  wv_tq_pix_t                     large_rec;
  logic                           large_rsp_valid;
  logic                           large_rsp_ready;
  wv_tq_rsp_t                     large_rsp;

  // ===========================================================================
  // Requests and input beats
  // ===========================================================================
  logic                           req_valid;
  logic                           req_pop;
  // final_pass only steers where md stores the levels
  /* verilator lint_off UNUSEDSIGNAL */
  wv_tq_req_t                     req_head;
  logic         [REQ_LEVEL_W-1:0] req_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     BEAT_W-1:0] in_beat_q;
  logic                           in_fire;
  logic                           in_last;
  logic                           req_short;
  logic                           short_in_ready;
  logic                           row_fwd_ready;
  logic                           sample_push_ready;
  wv_tq_meta_t                    in_meta;
  wv_tq_lanes_t                   residual;

  wv_fifo #(
      .WIDTH($bits(wv_tq_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(md_tq_req_valid_i && order_push_ready && active_q),
      .push_ready_o(req_push_ready),
      .push_data_i (md_tq_req_i),
      .pop_valid_o (req_valid),
      .pop_ready_i (req_pop),
      .pop_data_o  (req_head),
      .level_o     (req_level)
  );

  // Blocks of 4x4 and 8x8 take the short path
  assign req_short = (req_head.tx_size == TX_4X4) || (req_head.tx_size == TX_8X8);
  assign tq_md_beat_ready_o =
      req_valid && (req_short ? short_in_ready : (row_fwd_ready && sample_push_ready));
  assign in_fire = md_tq_beat_valid_i && tq_md_beat_ready_o;
  assign in_last = (in_beat_q == last_beat(req_head.tx_size));
  assign req_pop = in_fire && in_last;

  always_comb begin
    in_meta.tx_size = req_head.tx_size;
    in_meta.tx_type = req_head.tx_type;
    in_meta.chroma  = req_head.chroma;
    in_meta.qindex  = req_head.qindex;
    in_meta.tag     = req_head.tag;
    in_meta.beat    = in_beat_q;
    in_meta.last    = in_last;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= 16 && req_head.tx_size == TX_4X4) begin
        residual[lane] = '0;
      end else begin
        residual[lane] =
            ELEM_W'($signed({1'b0, md_tq_src_i[lane]}) - $signed({1'b0, md_tq_pred_i[lane]}));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_beat_q <= '0;
    end else if (clear) begin
      in_beat_q <= '0;
    end else if (in_fire) begin
      in_beat_q <= in_last ? '0 : in_beat_q + 1'b1;
    end
  end

  // ===========================================================================
  // Source and prediction held for the reconstruction
  // ===========================================================================
  logic          sample_valid;
  logic          sample_pop;
  wv_tq_sample_t sample_head;

  wv_tq_ram_fifo #(
      .WIDTH($bits(wv_tq_sample_t)),
      .DEPTH(SAMPLE_DEPTH)
  ) u_sample_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(in_fire && !req_short),
      .push_ready_o(sample_push_ready),
      .push_data_i ({md_tq_src_i, md_tq_pred_i}),
      .pop_valid_o (sample_valid),
      .pop_ready_i (sample_pop),
      .pop_data_o  (sample_head)
  );

  // ===========================================================================
  // Forward transform
  // ===========================================================================
  logic         row_fwd_valid;
  logic         row_fwd_out_ready;
  wv_tq_meta_t  row_fwd_meta;
  wv_tq_lanes_t row_fwd_data;
  logic         tr_fwd_valid;
  logic         tr_fwd_ready;
  wv_tq_meta_t  tr_fwd_meta;
  wv_tq_lanes_t tr_fwd_data;
  logic         col_fwd_in_ready;
  logic         col_fwd_valid;
  logic         col_fwd_out_ready;
  wv_tq_meta_t  col_fwd_meta;
  wv_tq_lanes_t col_fwd_data;
  logic         tr_coef_valid;
  logic         tr_coef_ready;
  wv_tq_meta_t  tr_coef_meta;
  wv_tq_lanes_t tr_coef_data;

  // Residuals fit in 9 bits
  wv_tq_fwd_pass #(
      .COLUMN(1'b0),
      .IN_W  (9)
  ) u_row_fwd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (md_tq_beat_valid_i && req_valid && !req_short && sample_push_ready),
      .in_ready_o (row_fwd_ready),
      .in_meta_i  (in_meta),
      .in_data_i  (residual),
      .out_valid_o(row_fwd_valid),
      .out_ready_i(row_fwd_out_ready),
      .out_meta_o (row_fwd_meta),
      .out_data_o (row_fwd_data)
  );

  wv_tq_transpose u_tr_fwd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (row_fwd_valid),
      .in_ready_o (row_fwd_out_ready),
      .in_meta_i  (row_fwd_meta),
      .in_data_i  (row_fwd_data),
      .out_valid_o(tr_fwd_valid),
      .out_ready_i(tr_fwd_ready),
      .out_meta_o (tr_fwd_meta),
      .out_data_o (tr_fwd_data)
  );

  assign tr_fwd_ready = col_fwd_in_ready;

  wv_tq_fwd_pass #(
      .COLUMN(1'b1)
  ) u_col_fwd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (tr_fwd_valid),
      .in_ready_o (col_fwd_in_ready),
      .in_meta_i  (tr_fwd_meta),
      .in_data_i  (tr_fwd_data),
      .out_valid_o(col_fwd_valid),
      .out_ready_i(col_fwd_out_ready),
      .out_meta_o (col_fwd_meta),
      .out_data_o (col_fwd_data)
  );

  wv_tq_transpose u_tr_coef (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (col_fwd_valid),
      .in_ready_o (col_fwd_out_ready),
      .in_meta_i  (col_fwd_meta),
      .in_data_i  (col_fwd_data),
      .out_valid_o(tr_coef_valid),
      .out_ready_i(tr_coef_ready),
      .out_meta_o (tr_coef_meta),
      .out_data_o (tr_coef_data)
  );

  // ===========================================================================
  // Quantization, levels out and dequantized values on
  // ===========================================================================
  logic                           quant_valid;
  logic                           quant_ready;
  wv_tq_meta_t                    quant_meta;
  wv_tq_lanes_t                   quant_level;
  wv_tq_lanes_t                   quant_dequant;
  logic         [      EOB_W-1:0] quant_eob;
  logic                           quant_fire;
  logic                           coef_push_ready;
  logic                           row_inv_in_ready;
  logic                           eob_push_ready;
  logic                           eob_pop;
  logic         [      EOB_W-1:0] eob_head;
  // The levels and eob_valid are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           eob_valid;
  logic         [EOB_LEVEL_W-1:0] eob_level;
  logic         [REC_LEVEL_W-1:0] rec_level;
  logic         [RSP_LEVEL_W-1:0] rsp_level;
  /* verilator lint_on UNUSEDSIGNAL */

  wv_tq_quant u_quant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .in_valid_i   (tr_coef_valid),
      .in_ready_o   (tr_coef_ready),
      .in_meta_i    (tr_coef_meta),
      .in_data_i    (tr_coef_data),
      .out_valid_o  (quant_valid),
      .out_ready_i  (quant_ready),
      .out_meta_o   (quant_meta),
      .out_level_o  (quant_level),
      .out_dequant_o(quant_dequant),
      .out_eob_o    (quant_eob)
  );

  assign quant_ready = coef_push_ready && row_inv_in_ready && (!quant_meta.last || eob_push_ready);
  assign quant_fire  = quant_valid && quant_ready;

  wv_tq_ram_fifo #(
      .WIDTH($bits(wv_tq_lanes_t)),
      .DEPTH(COEF_DEPTH)
  ) u_coef_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(quant_fire),
      .push_ready_o(coef_push_ready),
      .push_data_i (quant_level),
      .pop_valid_o (large_coef_valid),
      .pop_ready_i (large_coef_ready),
      .pop_data_o  (large_coef)
  );

  wv_fifo #(
      .WIDTH(EOB_W),
      .DEPTH(EOB_DEPTH)
  ) u_eob_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(quant_fire && quant_meta.last),
      .push_ready_o(eob_push_ready),
      .push_data_i (quant_eob),
      .pop_valid_o (eob_valid),
      .pop_ready_i (eob_pop),
      .pop_data_o  (eob_head),
      .level_o     (eob_level)
  );

  // ===========================================================================
  // Inverse transform
  // ===========================================================================
  logic         row_inv_valid;
  logic         row_inv_out_ready;
  wv_tq_meta_t  row_inv_meta;
  wv_tq_lanes_t row_inv_data;
  logic         tr_inv_valid;
  logic         tr_inv_ready;
  wv_tq_meta_t  tr_inv_meta;
  wv_tq_lanes_t tr_inv_data;
  logic         col_inv_valid;
  logic         col_inv_out_ready;
  wv_tq_meta_t  col_inv_meta;
  wv_tq_lanes_t col_inv_data;
  logic         tr_rec_valid;
  logic         tr_rec_ready;
  wv_tq_meta_t  tr_rec_meta;
  wv_tq_lanes_t tr_rec_data;

  wv_tq_inv_pass #(
      .COLUMN(1'b0)
  ) u_row_inv (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (quant_valid && coef_push_ready && (!quant_meta.last || eob_push_ready)),
      .in_ready_o (row_inv_in_ready),
      .in_meta_i  (quant_meta),
      .in_data_i  (quant_dequant),
      .out_valid_o(row_inv_valid),
      .out_ready_i(row_inv_out_ready),
      .out_meta_o (row_inv_meta),
      .out_data_o (row_inv_data)
  );

  wv_tq_transpose u_tr_inv (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (row_inv_valid),
      .in_ready_o (row_inv_out_ready),
      .in_meta_i  (row_inv_meta),
      .in_data_i  (row_inv_data),
      .out_valid_o(tr_inv_valid),
      .out_ready_i(tr_inv_ready),
      .out_meta_o (tr_inv_meta),
      .out_data_o (tr_inv_data)
  );

  wv_tq_inv_pass #(
      .COLUMN(1'b1)
  ) u_col_inv (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (tr_inv_valid),
      .in_ready_o (tr_inv_ready),
      .in_meta_i  (tr_inv_meta),
      .in_data_i  (tr_inv_data),
      .out_valid_o(col_inv_valid),
      .out_ready_i(col_inv_out_ready),
      .out_meta_o (col_inv_meta),
      .out_data_o (col_inv_data)
  );

  wv_tq_transpose u_tr_rec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (col_inv_valid),
      .in_ready_o (col_inv_out_ready),
      .in_meta_i  (col_inv_meta),
      .in_data_i  (col_inv_data),
      .out_valid_o(tr_rec_valid),
      .out_ready_i(tr_rec_ready),
      .out_meta_o (tr_rec_meta),
      .out_data_o (tr_rec_data)
  );

  // ===========================================================================
  // Reconstruction, error and result
  // ===========================================================================
  logic                    recon_in_ready;
  logic                    recon_valid;
  logic                    recon_ready;
  // Only the tag and last flag are needed after the reconstruction
  /* verilator lint_off UNUSEDSIGNAL */
  wv_tq_meta_t             recon_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  wv_tq_pix_t              recon_pix;
  logic        [SSE_W-1:0] recon_sse;
  logic                    recon_fire;
  logic                    rec_push_ready;
  logic                    rsp_push_ready;
  wv_tq_rsp_t              rsp;

  assign tr_rec_ready = recon_in_ready && sample_valid;
  assign sample_pop   = tr_rec_valid && tr_rec_ready;

  wv_tq_recon u_recon (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (tr_rec_valid && sample_valid),
      .in_ready_o (recon_in_ready),
      .in_meta_i  (tr_rec_meta),
      .in_data_i  (tr_rec_data),
      .in_sample_i(sample_head),
      .out_valid_o(recon_valid),
      .out_ready_i(recon_ready),
      .out_meta_o (recon_meta),
      .out_recon_o(recon_pix),
      .out_sse_o  (recon_sse)
  );

  assign recon_ready = rec_push_ready && (!recon_meta.last || rsp_push_ready);
  assign recon_fire  = recon_valid && recon_ready;
  assign eob_pop     = recon_fire && recon_meta.last;

  wv_fifo #(
      .WIDTH($bits(wv_tq_pix_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(recon_fire),
      .push_ready_o(rec_push_ready),
      .push_data_i (recon_pix),
      .pop_valid_o (large_rec_valid),
      .pop_ready_i (large_rec_ready),
      .pop_data_o  (large_rec),
      .level_o     (rec_level)
  );

  always_comb begin
    rsp.tag  = recon_meta.tag;
    rsp.eob  = eob_head;
    rsp.sse  = recon_sse;
    rsp.rate = '0;
  end

  wv_fifo #(
      .WIDTH($bits(wv_tq_rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(recon_fire && recon_meta.last),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp),
      .pop_valid_o (large_rsp_valid),
      .pop_ready_i (large_rsp_ready),
      .pop_data_o  (large_rsp),
      .level_o     (rsp_level)
  );

  // ===========================================================================
  // Short path for 4x4 and 8x8 blocks
  // ===========================================================================
  logic             short_coef_valid;
  logic             short_coef_ready;
  wv_tq_block_t     short_coef;
  logic             short_rec_valid;
  logic             short_rec_ready;
  wv_tq_block_pix_t short_rec;
  logic             short_rsp_valid;
  logic             short_rsp_ready;
  wv_tq_rsp_t       short_rsp;

  wv_tq_short u_short (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .in_valid_i  (md_tq_beat_valid_i && req_valid && req_short),
      .in_ready_o  (short_in_ready),
      .in_meta_i   (in_meta),
      .in_src_i    (md_tq_src_i),
      .in_pred_i   (md_tq_pred_i),
      .coef_valid_o(short_coef_valid),
      .coef_ready_i(short_coef_ready),
      .coef_o      (short_coef),
      .rec_valid_o (short_rec_valid),
      .rec_ready_i (short_rec_ready),
      .rec_o       (short_rec),
      .rsp_valid_o (short_rsp_valid),
      .rsp_ready_i (short_rsp_ready),
      .rsp_o       (short_rsp)
  );

  // ===========================================================================
  // Outputs in request order
  // ===========================================================================
  wv_tq_order u_order (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .req_valid_i       (md_tq_req_valid_i && tq_md_req_ready_o),
      .req_ready_o       (order_push_ready),
      .req_size_i        (md_tq_req_i.tx_size),
      .large_coef_valid_i(large_coef_valid),
      .large_coef_ready_o(large_coef_ready),
      .large_coef_i      (large_coef),
      .large_rec_valid_i (large_rec_valid),
      .large_rec_ready_o (large_rec_ready),
      .large_rec_i       (large_rec),
      .large_rsp_valid_i (large_rsp_valid),
      .large_rsp_ready_o (large_rsp_ready),
      .large_rsp_i       (large_rsp),
      .short_coef_valid_i(short_coef_valid),
      .short_coef_ready_o(short_coef_ready),
      .short_coef_i      (short_coef),
      .short_rec_valid_i (short_rec_valid),
      .short_rec_ready_o (short_rec_ready),
      .short_rec_i       (short_rec),
      .short_rsp_valid_i (short_rsp_valid),
      .short_rsp_ready_o (short_rsp_ready),
      .short_rsp_i       (short_rsp),
      .coef_valid_o      (order_coef_valid),
      .coef_ready_i      (order_coef_ready),
      .coef_o            (order_coef),
      .rec_valid_o       (tq_md_rec_valid_o),
      .rec_ready_i       (md_tq_rec_ready_i),
      .rec_o             (tq_md_rec_o),
      .rsp_valid_o       (order_rsp_valid),
      .rsp_ready_i       (order_rsp_ready),
      .rsp_o             (order_rsp)
  );

  // ===========================================================================
  // Coefficient rate
  // ===========================================================================
  // The rate unit takes the level beats as soon as the paths deliver them and
  // passes them on through a queue of their own, so that a consumer that
  // takes levels block by block does not hold up the rate of later blocks.
  // Each result waits for the rate of its block.
  logic                              rate_coef_ready;
  logic                              copy_push_ready;
  logic                              rate_valid;
  logic [wv_tq_rate_pkg::RATE_W-1:0] rate;

  assign order_coef_ready  = copy_push_ready && rate_coef_ready;
  assign tq_md_rsp_valid_o = order_rsp_valid && rate_valid;
  assign order_rsp_ready   = md_tq_rsp_ready_i && rate_valid;

  always_comb begin
    tq_md_rsp_o      = order_rsp;
    tq_md_rsp_o.rate = rate;
  end

  wv_tq_ram_fifo #(
      .WIDTH($bits(wv_tq_lanes_t)),
      .DEPTH(COEF_DEPTH)
  ) u_level_copy_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(order_coef_valid && order_coef_ready),
      .push_ready_o(copy_push_ready),
      .push_data_i (order_coef),
      .pop_valid_o (tq_md_coef_valid_o),
      .pop_ready_i (md_tq_coef_ready_i),
      .pop_data_o  (tq_md_coef_o)
  );

  wv_tq_rate u_rate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .frame_start_i      (fctl_tq_frame_start_i),
      .req_take_i         (md_tq_req_valid_i && tq_md_req_ready_o),
      .req_i              (md_tq_req_i),
      .coef_ready_o       (rate_coef_ready),
      .coef_take_i        (order_coef_valid && order_coef_ready),
      .coef_i             (order_coef),
      .rate_valid_o       (rate_valid),
      .rate_o             (rate),
      .rate_take_i        (tq_md_rsp_valid_o && md_tq_rsp_ready_i),
      .tq_prob_cost_en_o  (tq_prob_cost_en_o),
      .tq_prob_cost_addr_o(tq_prob_cost_addr_o),
      .prob_tq_cost_i     (prob_tq_cost_i)
  );

endmodule : wv_tq
