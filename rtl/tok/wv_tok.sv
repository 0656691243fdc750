// =============================================================================
// wv_tok.sv : tokenizer and symbol counts
// =============================================================================

module wv_tok
  import wv_pkg::*;
  import wv_tok_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // frame control
    input  logic                                    fctl_tok_pipe_start_i,
    input  wv_frame_cfg_t                           fctl_tok_enc_cfg_i,
    input  logic                                    fctl_tok_stop_i,
    output logic                                    tok_fctl_done_o,
    output logic                                    tok_fctl_overflow_o,
    // M-to-P bank
    input  logic                                    md_tok_bank_valid_i,
    input  logic          [    MP_BANK_W-1:0]       md_tok_bank_i,
    output logic                                    tok_md_bank_done_o,
    output logic          [  ITEM_PORT_W-1:0]       tok_md_item_addr_o,
    output logic                                    tok_md_item_en_o,
    input  logic          [       ITEM_W-1:0]       md_tok_item_data_i,
    output logic          [  COEF_PORT_W-1:0]       tok_md_coef_addr_o,
    output logic                                    tok_md_coef_en_o,
    input  logic          [  COEF_DATA_W-1:0]       md_tok_coef_data_i,
    // memory engine sym write client
    output logic                                    tok_mem_wr_cmd_valid_o,
    input  logic                                    mem_tok_wr_cmd_ready_i,
    output wv_dma_cmd_t                             tok_mem_wr_cmd_o,
    output logic                                    tok_mem_wr_valid_o,
    input  logic                                    mem_tok_wr_ready_i,
    output wv_dma_wdata_t                           tok_mem_wr_data_o,
    // writer
    output logic          [MAX_TILE_COLS-1:0][31:0] tok_bsw_tile_beats_o,
    // probability engine
    input  logic                                    prob_tok_cnt_en_i,
    input  logic          [   CNT_ADDR_W-1:0]       prob_tok_cnt_addr_i,
    output logic          [   CNT_WORD_W-1:0]       tok_prob_cnt_data_o
);

  localparam int unsigned ELEM_FIFO_DEPTH = 8;
  localparam int unsigned ELEM_LEVEL_W = $clog2(ELEM_FIFO_DEPTH + 1);
  localparam int unsigned WALK_IN_FLIGHT = 3;

  logic                            walk_room;
  logic                            walk_elem_valid;
  wv_tok_elem_t                    walk_elem;
  logic                            elem_valid;
  logic                            elem_ready;
  logic                            wr_ready;
  logic                            cnt_last;
  wv_tok_elem_t                    elem;
  logic         [ELEM_LEVEL_W-1:0] elem_level;
  logic                            clear;

  assign clear = fctl_tok_stop_i || fctl_tok_pipe_start_i;

  // Room for the new element and every element still in the walk stages
  assign walk_room = (elem_level <= ELEM_LEVEL_W'(ELEM_FIFO_DEPTH - WALK_IN_FLIGHT - 1));

  // ===========================================================================
  // Item walk
  // ===========================================================================
  wv_tok_walk u_walk (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .fctl_tok_pipe_start_i(fctl_tok_pipe_start_i),
      .fctl_tok_enc_cfg_i   (fctl_tok_enc_cfg_i),
      .fctl_tok_stop_i      (fctl_tok_stop_i),
      .md_tok_bank_valid_i  (md_tok_bank_valid_i),
      .md_tok_bank_i        (md_tok_bank_i),
      .tok_md_bank_done_o   (tok_md_bank_done_o),
      .tok_md_item_addr_o   (tok_md_item_addr_o),
      .tok_md_item_en_o     (tok_md_item_en_o),
      .md_tok_item_data_i   (md_tok_item_data_i),
      .tok_md_coef_addr_o   (tok_md_coef_addr_o),
      .tok_md_coef_en_o     (tok_md_coef_en_o),
      .md_tok_coef_data_i   (md_tok_coef_data_i),
      .walk_room_i          (walk_room),
      .walk_elem_valid_o    (walk_elem_valid),
      .walk_elem_o          (walk_elem)
  );

  // ===========================================================================
  // Element queue and region writes
  // ===========================================================================
  wv_fifo #(
      .WIDTH(ELEM_W),
      .DEPTH(ELEM_FIFO_DEPTH)
  ) u_elem_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_valid_i(walk_elem_valid),
      /* verilator lint_off PINCONNECTEMPTY */  // the walk credit keeps room
      .push_ready_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data_i (walk_elem),
      .pop_valid_o (elem_valid),
      .pop_ready_i (elem_ready),
      .pop_data_o  (elem),
      .level_o     (elem_level)
  );

  // ===========================================================================
  // Counts
  // ===========================================================================
  // Counted at the queue head, which a record of several count words holds
  // until its last word, so the writer takes it only then.
  assign elem_ready = wr_ready && cnt_last;

  wv_tok_cnt u_cnt (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (fctl_tok_pipe_start_i),
      .flush_i            (clear),
      .elem_valid_i       (elem_valid),
      .elem_i             (elem),
      .elem_pop_i         (elem_valid && elem_ready),
      .elem_last_o        (cnt_last),
      .prob_tok_cnt_en_i  (prob_tok_cnt_en_i),
      .prob_tok_cnt_addr_i(prob_tok_cnt_addr_i),
      .tok_prob_cnt_data_o(tok_prob_cnt_data_o)
  );

  wv_tok_wr u_wr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .fctl_tok_pipe_start_i (fctl_tok_pipe_start_i),
      .fctl_tok_enc_cfg_i    (fctl_tok_enc_cfg_i),
      .fctl_tok_stop_i       (fctl_tok_stop_i),
      .elem_valid_i          (elem_valid && cnt_last),
      .elem_ready_o          (wr_ready),
      .elem_i                (elem),
      .tok_mem_wr_cmd_valid_o(tok_mem_wr_cmd_valid_o),
      .mem_tok_wr_cmd_ready_i(mem_tok_wr_cmd_ready_i),
      .tok_mem_wr_cmd_o      (tok_mem_wr_cmd_o),
      .tok_mem_wr_valid_o    (tok_mem_wr_valid_o),
      .mem_tok_wr_ready_i    (mem_tok_wr_ready_i),
      .tok_mem_wr_data_o     (tok_mem_wr_data_o),
      .tok_fctl_done_o       (tok_fctl_done_o),
      .tok_fctl_overflow_o   (tok_fctl_overflow_o),
      .tok_bsw_tile_beats_o  (tok_bsw_tile_beats_o)
  );

endmodule : wv_tok
