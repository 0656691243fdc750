// =============================================================================
// wv_md_seq.sv : SB sequence, banks and line buffers
// =============================================================================

module wv_md_seq
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   stop_i,
    // frame
    input  logic                                   pipe_start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only geometry, quantizer and filter level fields
    input  wv_frame_cfg_t                          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   done_o,
    // input banks
    input  logic                                   src_valid_i,
    input  logic          [   SRC_BANK_W-1:0]      src_bank_i,
    output logic                                   src_done_o,
    output logic          [   SRC_BANK_W-1:0]      src_bank_o,
    input  logic                                   cand_valid_i,
    input  logic          [  CAND_BANK_W-1:0]      cand_bank_i,
    output logic                                   cand_done_o,
    output logic          [  CAND_BANK_W-1:0]      cand_bank_o,
    // output bank
    input  logic                                   prod_ready_i,
    output logic                                   prod_done_o,
    input  logic                                   rec_idle_i,
    // line buffers
    output logic                                   lb_pix_en_o,
    output logic                                   lb_pix_we_o,
    output logic          [LB_PIX_ADDR_W-1:0]      lb_pix_addr_o,
    output logic          [            127:0]      lb_pix_wdata_o,
    input  logic          [            127:0]      lb_pix_rdata_i,
    output logic                                   lb_ctx_en_o,
    output logic                                   lb_ctx_we_o,
    output logic          [     SB_COL_W-1:0]      lb_ctx_addr_o,
    output logic                                   ctx_capture_o,
    // walk of the SB's tree
    input  logic                                   seg_ready_i,
    output logic                                   sb_start_o,
    input  logic                                   walk_done_i,
    output logic          [     SB_COL_W-1:0]      sb_col_o,
    output logic          [     SB_ROW_W-1:0]      sb_row_o,
    output logic          [     MI_COL_W-1:0]      mi_cols_o,
    output logic          [     MI_ROW_W-1:0]      mi_rows_o,
    output logic          [              2:0]      fixed_level_o,
    output logic                                   search_o,
    output logic                                   prune_en_o,
    output logic           [                  1:0] inter_refs_o,
    output logic                                   inter_frame_o,
    output logic                                   guard_en_o,
    output logic          [             15:0]      guard_limit_o,
    output logic          [   LF_LEVEL_W-1:0]      lf_level_o,
    output logic          [              6:0]      luma_w_o,
    output logic          [              6:0]      luma_h_o,
    // edges
    output logic          [             63:0][7:0] sb_above_y_o,
    output logic          [             31:0][7:0] sb_above_u_o,
    output logic          [             31:0][7:0] sb_above_v_o,
    output logic                                   have_top_sb_o,
    output logic                                   have_left_sb_o,
    output logic          [              2:0][6:0] edge_w_o,
    output logic          [              2:0][6:0] edge_h_o,
    input  logic          [             63:0][7:0] bottom_y_i,
    input  logic          [             31:0][7:0] bottom_u_i,
    input  logic          [             31:0][7:0] bottom_v_i
);

  // ===========================================================================
  // States
  // ===========================================================================
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT_SB,
    ST_LOAD,
    ST_SB_START,
    ST_WALK,
    ST_SB_END,
    ST_SB_DONE
  } wv_md_seq_state_e;

  wv_md_seq_state_e                                 state_q;
  logic             [              3:0]             ld_cnt_q;

  // ===========================================================================
  // Frame configuration
  // ===========================================================================
  logic             [     MI_COL_W-1:0]             mi_cols_q;
  logic             [     MI_ROW_W-1:0]             mi_rows_q;
  logic             [       SB_COL_W:0]             sb_cols_q;
  logic             [       SB_ROW_W:0]             sb_rows_q;
  logic             [              2:0]             fixed_level_q;
  logic                                             search_q;
  logic                                             prune_en_q;
  logic             [                  1:0]         inter_refs_q;
  logic                                             inter_frame_q;
  logic                                             guard_en_q;
  logic             [             15:0]             guard_limit_q;
  logic             [   LF_LEVEL_W-1:0]             lf_level_q;
  logic             [MAX_TILE_COLS-1:0]             tile_start_hit;
  logic             [MAX_TILE_COLS-1:0][SB_COL_W:0] tile_start_q;
  logic             [  TILE_LOG2_W-1:0]             tile_log2_q;

  always_ff @(posedge clk_i) begin
    if (pipe_start_i && state_q == ST_IDLE) begin
      mi_cols_q     <= cfg_i.mi_cols;
      mi_rows_q     <= cfg_i.mi_rows;
      sb_cols_q     <= cfg_i.sb_cols;
      sb_rows_q     <= cfg_i.sb_rows;
      tile_log2_q   <= cfg_i.tile_cols_log2;
      lf_level_q    <= cfg_i.lf_level;
      search_q      <= (cfg_i.fixed_part == FIXED_PART_OFF);
      prune_en_q    <= cfg_i.search_ctrl.prune_en;
      inter_frame_q <= (cfg_i.frame_type == FRAME_INTER);
      inter_refs_q  <= (cfg_i.frame_type == FRAME_INTER)
                       ? 2'(cfg_i.ref_enable[0]) + 2'(cfg_i.ref_enable[1]) + 2'(cfg_i.ref_enable[2]) : 2'd0;
      guard_en_q    <= cfg_i.search_ctrl.guard_en;
      guard_limit_q <= cfg_i.search_ctrl.guard_limit;
      unique case (cfg_i.fixed_part)
        FIXED_PART_64: fixed_level_q <= 3'd0;
        FIXED_PART_32: fixed_level_q <= 3'd1;
        FIXED_PART_16: fixed_level_q <= 3'd2;
        FIXED_PART_8:  fixed_level_q <= 3'd3;
        default:       fixed_level_q <= 3'd4;
      endcase
      for (int tile = 0; tile < MAX_TILE_COLS; tile++) begin
        tile_start_q[tile] <= (SB_COL_W + 1)'((10'(tile) * 10'(cfg_i.sb_cols)) >> cfg_i.tile_cols_log2);
      end
    end
  end

  assign mi_cols_o     = mi_cols_q;
  assign mi_rows_o     = mi_rows_q;
  assign fixed_level_o = fixed_level_q;
  assign search_o      = search_q;
  assign prune_en_o    = prune_en_q;
  assign inter_refs_o  = inter_refs_q;
  assign inter_frame_o = inter_frame_q;
  assign guard_en_o    = guard_en_q;
  assign guard_limit_o = guard_limit_q;
  assign lf_level_o    = lf_level_q;

  // ===========================================================================
  // SB position
  // ===========================================================================
  logic [   SB_COL_W-1:0] sb_col_q;
  logic [   SB_ROW_W-1:0] sb_row_q;
  logic [ SRC_BANK_W-1:0] src_bank_q;
  logic [CAND_BANK_W-1:0] cand_bank_q;
  logic                   sb_last;
  logic                   row_last;
  logic                   have_left_sb;
  logic [        DIM_W:0] luma_right;
  logic [        DIM_W:0] luma_bottom;
  logic [            6:0] luma_w;
  logic [            6:0] luma_h;
  logic [            6:0] chroma_w;
  logic [            6:0] chroma_h;

  assign row_last = ((SB_COL_W + 1)'(sb_col_q) + 1'b1 == sb_cols_q);
  assign sb_last  = row_last && ((SB_ROW_W + 1)'(sb_row_q) + 1'b1 == sb_rows_q);

  always_comb begin
    for (int tile = 0; tile < MAX_TILE_COLS; tile++) begin
      tile_start_hit[tile] = (tile < (1 << tile_log2_q)) && (tile_start_q[tile] == (SB_COL_W + 1)'(sb_col_q));
    end
  end
  assign have_left_sb   = !(|tile_start_hit);

  // Pixels from the SB's left and top edges to the frame's 8-aligned edges
  assign luma_right     = (DIM_W + 1)'({mi_cols_q, 3'b000}) - (DIM_W + 1)'({sb_col_q, 6'b0});
  assign luma_bottom    = (DIM_W + 1)'({mi_rows_q, 3'b000}) - (DIM_W + 1)'({sb_row_q, 6'b0});
  assign luma_w         = (luma_right > (DIM_W + 1)'(64)) ? 7'd64 : 7'(luma_right);
  assign luma_h         = (luma_bottom > (DIM_W + 1)'(64)) ? 7'd64 : 7'(luma_bottom);
  assign chroma_w       = luma_w >> 1;
  assign chroma_h       = luma_h >> 1;

  assign have_top_sb_o  = (sb_row_q != '0);
  assign have_left_sb_o = have_left_sb;
  assign edge_w_o       = {chroma_w, chroma_w, luma_w};
  assign edge_h_o       = {chroma_h, chroma_h, luma_h};
  assign src_bank_o     = src_bank_q;
  assign cand_bank_o    = cand_bank_q;
  assign sb_col_o       = sb_col_q;
  assign sb_row_o       = sb_row_q;
  assign luma_w_o       = luma_w;
  assign luma_h_o       = luma_h;

  // ===========================================================================
  // Line buffers
  // ===========================================================================
  logic [ 63:0][7:0] sb_above_y_q;
  logic [ 31:0][7:0] sb_above_u_q;
  logic [ 31:0][7:0] sb_above_v_q;
  logic [127:0]      lb_store_word;

  assign lb_pix_addr_o = {sb_col_q, ld_cnt_q[2:0]};
  assign lb_ctx_addr_o = sb_col_q;
  assign lb_pix_en_o    = ((state_q == ST_LOAD) && have_top_sb_o && (ld_cnt_q < 4'd8))
                          || ((state_q == ST_SB_END) && (ld_cnt_q < 4'd8));
  assign lb_pix_we_o = (state_q == ST_SB_END);
  assign lb_ctx_en_o    = ((state_q == ST_LOAD) && have_top_sb_o && (ld_cnt_q == 4'd0))
                          || ((state_q == ST_SB_END) && (ld_cnt_q == 4'd0));
  assign lb_ctx_we_o = (state_q == ST_SB_END);
  assign lb_pix_wdata_o = lb_store_word;
  assign ctx_capture_o = (state_q == ST_LOAD) && (ld_cnt_q == 4'd1);

  always_comb begin
    unique case (ld_cnt_q[2:0])
      3'd0: lb_store_word = bottom_y_i[15:0];
      3'd1: lb_store_word = bottom_y_i[31:16];
      3'd2: lb_store_word = bottom_y_i[47:32];
      3'd3: lb_store_word = bottom_y_i[63:48];
      3'd4: lb_store_word = bottom_u_i[15:0];
      3'd5: lb_store_word = bottom_u_i[31:16];
      3'd6: lb_store_word = bottom_v_i[15:0];
      default: lb_store_word = bottom_v_i[31:16];
    endcase
  end

  assign sb_above_y_o = sb_above_y_q;
  assign sb_above_u_o = sb_above_u_q;
  assign sb_above_v_o = sb_above_v_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_LOAD && ld_cnt_q != '0) begin
      unique case (ld_cnt_q[3:0])
        4'd1: sb_above_y_q[15:0] <= lb_pix_rdata_i;
        4'd2: sb_above_y_q[31:16] <= lb_pix_rdata_i;
        4'd3: sb_above_y_q[47:32] <= lb_pix_rdata_i;
        4'd4: sb_above_y_q[63:48] <= lb_pix_rdata_i;
        4'd5: sb_above_u_q[15:0] <= lb_pix_rdata_i;
        4'd6: sb_above_u_q[31:16] <= lb_pix_rdata_i;
        4'd7: sb_above_v_q[15:0] <= lb_pix_rdata_i;
        default: sb_above_v_q[31:16] <= lb_pix_rdata_i;
      endcase
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  assign sb_start_o  = (state_q == ST_SB_START);
  assign src_done_o  = (state_q == ST_SB_DONE) && rec_idle_i;
  assign cand_done_o = src_done_o;
  assign prod_done_o = src_done_o;
  assign done_o      = src_done_o && sb_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      sb_col_q    <= '0;
      sb_row_q    <= '0;
      src_bank_q  <= '0;
      cand_bank_q <= '0;
      ld_cnt_q    <= '0;
    end else if (stop_i) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (pipe_start_i) begin
            sb_col_q <= '0;
            sb_row_q <= '0;
            state_q  <= ST_WAIT_SB;
          end
        end

        ST_WAIT_SB: begin
          if (src_valid_i && cand_valid_i && prod_ready_i && seg_ready_i) begin
            src_bank_q  <= src_bank_i;
            cand_bank_q <= cand_bank_i;
            ld_cnt_q    <= '0;
            state_q     <= ST_LOAD;
          end
        end

        // Eight pixel words and one context word, each read a cycle ahead
        ST_LOAD: begin
          if (!have_top_sb_o || ld_cnt_q == 4'd8) begin
            state_q <= ST_SB_START;
          end else begin
            ld_cnt_q <= ld_cnt_q + 1'b1;
          end
        end

        ST_SB_START: state_q <= ST_WALK;

        ST_WALK: begin
          if (walk_done_i) begin
            ld_cnt_q <= '0;
            state_q  <= ST_SB_END;
          end
        end

        ST_SB_END: begin
          if (ld_cnt_q == 4'd7) begin
            state_q <= ST_SB_DONE;
          end else begin
            ld_cnt_q <= ld_cnt_q + 1'b1;
          end
        end

        ST_SB_DONE: begin
          if (rec_idle_i) begin
            if (sb_last) begin
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_WAIT_SB;
              if (row_last) begin
                sb_col_q <= '0;
                sb_row_q <= sb_row_q + 1'b1;
              end else begin
                sb_col_q <= sb_col_q + 1'b1;
              end
            end
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule : wv_md_seq
