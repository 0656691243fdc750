// =============================================================================
// wv_lf.sv : VP9 loop filter in decoder order
// =============================================================================

module wv_lf
  import wv_pkg::*;
  import wv_lf_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // frame control
    input  logic                           fctl_lf_pipe_start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // geometry and level fields only
    input  wv_frame_cfg_t                  fctl_lf_enc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           fctl_lf_stop_i,
    output logic                           lf_fctl_done_o,
    // M-to-P bank
    input  logic                           md_lf_bank_valid_i,
    input  logic          [ MP_BANK_W-1:0] md_lf_bank_i,
    output logic                           lf_md_bank_done_o,
    output logic          [ MI_PORT_W-1:0] lf_md_mi_addr_o,
    output logic                           lf_md_mi_en_o,
    input  wv_lf_mi_t                      md_lf_mi_data_i,
    output logic          [REC_PORT_W-1:0] lf_md_rec_addr_o,
    output logic                           lf_md_rec_en_o,
    input  logic          [AXI_DATA_W-1:0] md_lf_rec_data_i,
    // recon words to the memory engine
    output logic                           lf_mem_rec_valid_o,
    input  logic                           mem_lf_rec_ready_i,
    output wv_rec_word_t                   lf_mem_rec_o,
    // MV field writes to the memory engine
    output logic                           mvf_mem_wr_cmd_valid_o,
    input  logic                           mem_mvf_wr_cmd_ready_i,
    output wv_dma_cmd_t                    mvf_mem_wr_cmd_o,
    output logic                           mvf_mem_wr_valid_o,
    input  logic                           mem_mvf_wr_ready_i,
    output wv_dma_wdata_t                  mvf_mem_wr_data_o
);

  // ===========================================================================
  // States
  // ===========================================================================
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT,
    ST_LOAD,
    ST_FILTER,
    ST_OUT,
    ST_DRAIN
  } state_e;

  typedef enum logic [2:0] {
    F_LOAD_L,
    F_LOAD_R,
    F_OPS,
    F_STORE_L,
    F_SLIDE,
    F_STORE_LAST,
    F_NEXT
  } fstate_e;


  state_e                 state_q;
  logic   [ SB_COL_W-1:0] sb_col_q;
  logic   [ SB_ROW_W-1:0] sb_row_q;
  logic   [          2:0] ring_q;
  logic   [MP_BANK_W-1:0] bank_q;
  logic                   col_last;
  logic                   row_last;
  logic                   sb_done;
  logic                   frame_filter;

  assign col_last     = ({1'b0, sb_col_q} + 1'b1) == fctl_lf_enc_cfg_i.sb_cols;
  assign row_last     = ({1'b0, sb_row_q} + 1'b1) == fctl_lf_enc_cfg_i.sb_rows;
  assign frame_filter = (fctl_lf_enc_cfg_i.lf_level != '0);

  // Physical word column of logical column -1..3, rotated so that column 3
  // of one superblock is column -1 of the next without a copy.
  function automatic logic [2:0] phys_col(input logic [2:0] ring, input logic signed [3:0] column);
    logic [3:0] sum;
    sum = 4'(ring) + 4'(column + 4'sd1);
    return (sum >= 4'd5) ? 3'(sum - 4'd5) : 3'(sum);
  endfunction

  // Working buffer address, chroma rows from word 576
  function automatic logic [WB_ADDR_W-1:0] wb_addr(input logic plane, input logic signed [7:0] row,
                                                   input logic [2:0] ring,
                                                   input logic signed [3:0] column);
    logic [WB_ADDR_W-1:0] base;
    base = plane ? WB_ADDR_W'(WB_CHROMA_BASE) : '0;
    return base + WB_ADDR_W'({8'(row + 8'sd8), 3'b000}) + WB_ADDR_W'(phys_col(ring, column));
  endfunction

  // ===========================================================================
  // Working buffer and line buffer
  // ===========================================================================
  logic                  wb_we;
  logic [ WB_ADDR_W-1:0] wb_waddr;
  logic [AXI_DATA_W-1:0] wb_wdata;
  logic                  wb_re;
  logic [ WB_ADDR_W-1:0] wb_raddr;
  logic [AXI_DATA_W-1:0] wb_rdata;

  wv_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(WB_DEPTH)
  ) u_work_ram (
      .clk_i  (clk_i),
      .we_i   (wb_we),
      .waddr_i(wb_waddr),
      .wdata_i(wb_wdata),
      .re_i   (wb_re),
      .raddr_i(wb_raddr),
      .rdata_o(wb_rdata)
  );

  logic                  lb_en;
  logic                  lb_we;
  logic [ LB_ADDR_W-1:0] lb_addr;
  logic [AXI_DATA_W-1:0] lb_wdata;
  logic [AXI_DATA_W-1:0] lb_rdata;

  wv_ram_sp #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(LB_DEPTH)
  ) u_line_ram (
      .clk_i  (clk_i),
      .en_i   (lb_en),
      .we_i   (lb_we),
      .addr_i (lb_addr),
      .wdata_i(lb_wdata),
      .rdata_o(lb_rdata)
  );

  function automatic logic [LB_ADDR_W-1:0] lb_word(input logic plane, input logic [2:0] row,
                                                   input logic [SB_COL_W-1:0] sb_col,
                                                   input logic [1:0] word);
    return {plane, row, sb_col, word};
  endfunction

  // ===========================================================================
  // Load of rows above, the recon bank and lf info
  // ===========================================================================
  logic        [          8:0] load_idx_q;
  logic                        load_lb_phase_q;
  logic                        load_issue;
  logic                        load_last;
  logic                        load_wr_q;
  logic                        load_from_lb_q;
  logic        [WB_ADDR_W-1:0] load_waddr_q;
  logic                        load_done_q;
  logic        [          6:0] mi_idx_q;
  logic                        mi_rd_q;
  logic        [          5:0] mi_pos_q;
  logic                        mvf_room;
  logic                        mvf_idle;
  logic                        load_plane;
  logic signed [          7:0] load_row;
  logic signed [          3:0] load_col;

  // Line buffer words first, then the bank in source-bank order
  always_comb begin
    if (load_lb_phase_q) begin
      load_plane = load_idx_q[5];
      load_row   = -8'sd8 + 8'(load_idx_q[4:2]);
      load_col   = 4'(load_idx_q[1:0]);
    end else begin
      load_plane = load_idx_q[8];
      load_row   = load_idx_q[8] ? 8'(load_idx_q[6:2]) : 8'(load_idx_q[7:2]);
      load_col   = 4'(load_idx_q[1:0]);
    end
  end

  assign load_issue = (state_q == ST_LOAD) && !load_done_q;
  assign load_last  = load_lb_phase_q ? (load_idx_q == 9'd63) :
      (load_idx_q == 9'(SRC_BANK_WORDS - 1));

  assign lf_md_rec_en_o = load_issue && !load_lb_phase_q;
  assign lf_md_rec_addr_o = {bank_q, SRC_WADDR_W'(load_idx_q)};
  assign lf_md_mi_en_o = (state_q == ST_LOAD) && !mi_idx_q[6] && mvf_room;
  assign lf_md_mi_addr_o = {bank_q, mi_idx_q[5:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_idx_q      <= '0;
      load_lb_phase_q <= 1'b0;
      load_wr_q       <= 1'b0;
      load_from_lb_q  <= 1'b0;
      load_done_q     <= 1'b0;
      mi_idx_q        <= '0;
      mi_rd_q         <= 1'b0;
      mi_pos_q        <= '0;
    end else if (fctl_lf_stop_i || (state_q == ST_WAIT)) begin
      load_idx_q      <= '0;
      load_lb_phase_q <= (sb_row_q != '0);
      load_wr_q       <= 1'b0;
      load_from_lb_q  <= 1'b0;
      load_done_q     <= 1'b0;
      mi_idx_q        <= '0;
      mi_rd_q         <= 1'b0;
    end else begin
      load_wr_q      <= load_issue;
      load_from_lb_q <= load_lb_phase_q;
      if (load_issue) begin
        load_waddr_q <= wb_addr(load_plane, load_row, ring_q, load_col);
        if (load_last) begin
          load_idx_q <= '0;
          if (load_lb_phase_q) load_lb_phase_q <= 1'b0;
          else load_done_q <= 1'b1;
        end else begin
          load_idx_q <= load_idx_q + 1'b1;
        end
      end
      mi_rd_q <= lf_md_mi_en_o;
      if (lf_md_mi_en_o) begin
        mi_idx_q <= mi_idx_q + 1'b1;
        mi_pos_q <= mi_idx_q[5:0];
      end
    end
  end

  // ===========================================================================
  // MV field writer
  // ===========================================================================
  wv_lf_mvf u_mvf (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .stop_i                (fctl_lf_stop_i),
      .start_i               (fctl_lf_pipe_start_i),
      .cfg_i                 (fctl_lf_enc_cfg_i),
      .mi_valid_i            (mi_rd_q),
      .mi_pos_i              (mi_pos_q),
      .mi_i                  (md_lf_mi_data_i),
      .room_o                (mvf_room),
      .idle_o                (mvf_idle),
      .mvf_mem_wr_cmd_valid_o(mvf_mem_wr_cmd_valid_o),
      .mem_mvf_wr_cmd_ready_i(mem_mvf_wr_cmd_ready_i),
      .mvf_mem_wr_cmd_o      (mvf_mem_wr_cmd_o),
      .mvf_mem_wr_valid_o    (mvf_mem_wr_valid_o),
      .mem_mvf_wr_ready_i    (mem_mvf_wr_ready_i),
      .mvf_mem_wr_data_o     (mvf_mem_wr_data_o)
  );

  // ===========================================================================
  // Masks
  // ===========================================================================
  wv_lf_mask_t                            luma_mask;
  wv_lf_mask_t                            chroma_mask;
  logic        [7:0][7:0][LF_LEVEL_W-1:0] level;

  wv_lf_mask u_mask (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (state_q == ST_WAIT),
      .mi_valid_i    (mi_rd_q),
      .mi_row_i      (mi_pos_q[5:3]),
      .mi_col_i      (mi_pos_q[2:0]),
      .mi_i          (md_lf_mi_data_i),
      .sb_mi_row_i   (MI_ROW_W'({sb_row_q, 3'b000})),
      .sb_mi_col_i   (MI_COL_W'({sb_col_q, 3'b000})),
      .mi_rows_i     (fctl_lf_enc_cfg_i.mi_rows),
      .mi_cols_i     (fctl_lf_enc_cfg_i.mi_cols),
      .frame_filter_i(frame_filter),
      .luma_mask_o   (luma_mask),
      .chroma_mask_o (chroma_mask),
      .level_o       (level)
  );

  // ===========================================================================
  // Filter sequencing
  // ===========================================================================
  fstate_e           fstate_q;
  wv_lf_pass_e       pass_q;
  logic        [1:0] unit_q;  // band or strip
  logic        [1:0] step_q;
  logic        [4:0] word_q;  // word of a half, or op slot
  logic              rd_pend_q;  // a window read returns this cycle
  logic        [3:0] rd_word_q;
  logic              rd_right_q;
  logic              filter_done;
  logic              pass_vertical;
  logic              pass_chroma;
  logic        [1:0] last_step;
  logic        [1:0] last_unit;
  logic        [2:0] op_count;

  assign pass_vertical = (pass_q == PASS_YV) || (pass_q == PASS_CV);
  assign pass_chroma   = (pass_q == PASS_CV) || (pass_q == PASS_CH);
  assign last_step     = (pass_q == PASS_CH) ? 2'd1 : 2'd3;
  assign last_unit     = (pass_q == PASS_CV) ? 2'd1 : 2'd3;
  assign op_count      = 3'd4;

  // Word w of half h (-1..3) of the current unit
  logic signed [7:0] half_row;
  logic signed [3:0] half_col;
  logic              half_word_ok;
  logic signed [2:0] access_half;
  logic        [3:0] access_word;

  always_comb begin
    if (pass_vertical) begin
      half_row     = 8'({unit_q, 4'b0000}) + 8'(access_word);
      half_col     = 4'(access_half);
      half_word_ok = 1'b1;
    end else begin
      half_row     = 8'(signed'({access_half, 4'b0000})) + 8'(access_word);
      half_col     = 4'(unit_q);
      half_word_ok = (access_half != -3'sd1) || access_word[3];
    end
  end

  // ===========================================================================
  // Window of 32 positions by 16 lanes
  // ===========================================================================
  logic [31:0][LF_LANES-1:0][7:0] win_q;

  // Edge operation issue
  logic                           op_issue;
  logic [ 1:0]                    op_k;
  logic                           op_plane;
  logic [ 2:0]                    op_slot_q;
  logic [ 1:0]                    op_wait_q;
  logic                           s1_valid_q;
  logic                           s2_valid_q;
  logic [ 1:0]                    s1_k_q;
  logic                           s1_plane_q;
  logic [ 1:0]                    s2_k_q;
  logic                           s2_plane_q;

  assign op_k = pass_q == PASS_CV ? {1'b0, op_slot_q[1]} : op_slot_q[1:0];
  assign op_plane = (pass_q == PASS_CV) ? op_slot_q[0] : 1'b0;
  assign op_issue = (state_q == ST_FILTER) && (fstate_q == F_OPS) && (op_wait_q == '0) &&
      (op_slot_q < op_count);

  // Window position of tap j of lane l for edge k
  function automatic logic [5:0] tap_pos(input logic chroma_v, input logic [1:0] k,
                                         input logic plane, input logic [3:0] j);
    if (chroma_v) return {1'b0, k, 3'b000} + {1'b0, j, 1'b0} + 6'(plane);
    return 6'd8 + {2'b00, k, 2'b00} + 6'(j);
  endfunction

  // ===========================================================================
  // Lane parameters
  // ===========================================================================
  wv_lf_wd_e                  wd_a;
  wv_lf_wd_e                  wd_b;
  logic      [LF_LEVEL_W-1:0] level_a;
  logic      [LF_LEVEL_W-1:0] level_b;

  wv_lf_param u_param (
      .pass_i       (pass_q),
      .unit_i       (unit_q),
      .step_i       (step_q),
      .edge_i       (op_k),
      .sb_col_i     (sb_col_q),
      .sb_row_i     (sb_row_q),
      .luma_mask_i  (luma_mask),
      .chroma_mask_i(chroma_mask),
      .level_i      (level),
      .wd_a_o       (wd_a),
      .wd_b_o       (wd_b),
      .level_a_o    (level_a),
      .level_b_o    (level_b)
  );

  // ===========================================================================
  // Filter lanes
  // ===========================================================================
  wv_lf_line_t  [LF_LANES-1:0] lane_in;
  wv_lf_param_t [LF_LANES-1:0] lane_param;
  wv_lf_line_t  [LF_LANES-1:0] lane_out;
  wv_lf_line_t  [LF_LANES-1:0] result_q;

  always_comb begin
    for (int lane = 0; lane < LF_LANES; lane++) begin
      for (int j = 0; j < LF_TAPS; j++) begin
        logic [5:0] pos;
        pos = tap_pos(pass_q == PASS_CV, op_k, op_plane, 4'(j));
        lane_in[lane][j] = pos[5] ? 8'd0 : win_q[pos[4:0]][lane];
      end
      if (pass_q == PASS_CH || lane < LF_LANES / 2) begin
        lane_param[lane] = lf_param(wd_a, level_a);
      end else begin
        lane_param[lane] = lf_param(wd_b, level_b);
      end
    end
  end

  for (genvar lane = 0; lane < LF_LANES; lane++) begin : g_lane
    wv_lf_lane u_lane (
        .clk_i  (clk_i),
        .en_i   (op_issue),
        .line_i (lane_in[lane]),
        .param_i(lane_param[lane]),
        .line_o (lane_out[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (fctl_lf_stop_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= op_issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_issue) begin
      s1_k_q     <= op_k;
      s1_plane_q <= op_plane;
    end
    if (s1_valid_q) begin
      s2_k_q     <= s1_k_q;
      s2_plane_q <= s1_plane_q;
      result_q   <= lane_out;
    end
  end

  // ===========================================================================
  // Filter state machine
  // ===========================================================================
  always_comb begin
    access_half = 3'sd0;
    access_word = word_q[3:0];
    case (fstate_q)
      F_LOAD_L:  access_half = -3'sd1;
      F_LOAD_R:  access_half = 3'(step_q);
      F_STORE_L: access_half = 3'(signed'({1'b0, step_q})) - 3'sd1;
      default:   access_half = 3'(last_step);
    endcase
  end

  logic wb_filter_re;
  logic wb_filter_we;
  logic load_phase;
  logic store_phase;

  assign load_phase   = (fstate_q == F_LOAD_L) || (fstate_q == F_LOAD_R);
  assign store_phase  = (fstate_q == F_STORE_L) || (fstate_q == F_STORE_LAST);
  assign wb_filter_re = (state_q == ST_FILTER) && load_phase && !word_q[4] && half_word_ok;
  assign wb_filter_we = (state_q == ST_FILTER) && store_phase && !word_q[4] && half_word_ok;

  logic [WB_ADDR_W-1:0] filter_addr;
  assign filter_addr = wb_addr(pass_chroma, half_row, ring_q, half_col);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fstate_q  <= F_LOAD_L;
      pass_q    <= PASS_YV;
      unit_q    <= '0;
      step_q    <= '0;
      word_q    <= '0;
      op_slot_q <= '0;
      op_wait_q <= '0;
      rd_pend_q <= 1'b0;
    end else if (fctl_lf_stop_i || (state_q != ST_FILTER)) begin
      fstate_q  <= F_LOAD_L;
      pass_q    <= PASS_YV;
      unit_q    <= '0;
      step_q    <= '0;
      word_q    <= '0;
      op_slot_q <= '0;
      op_wait_q <= '0;
      rd_pend_q <= 1'b0;
    end else begin
      rd_pend_q  <= wb_filter_re;
      rd_word_q  <= word_q[3:0];
      rd_right_q <= (fstate_q == F_LOAD_R);
      case (fstate_q)
        F_LOAD_L, F_LOAD_R: begin
          // Word 16 waits for the last read to land.
          if (word_q == 5'd16) begin
            word_q   <= '0;
            fstate_q <= (fstate_q == F_LOAD_L) ? F_LOAD_R : F_OPS;
          end else begin
            word_q <= word_q + 1'b1;
          end
        end
        F_OPS: begin
          if (op_wait_q != '0) begin
            op_wait_q <= op_wait_q - 1'b1;
          end else if (op_slot_q < op_count) begin
            op_slot_q <= op_slot_q + 1'b1;
            op_wait_q <= 2'd2;
          end else begin
            op_slot_q <= '0;
            fstate_q  <= F_STORE_L;
          end
        end
        F_STORE_L: begin
          if (word_q == 5'd15) begin
            word_q   <= '0;
            fstate_q <= F_SLIDE;
          end else begin
            word_q <= word_q + 1'b1;
          end
        end
        F_SLIDE: begin
          if (step_q == last_step) begin
            fstate_q <= F_STORE_LAST;
          end else begin
            step_q   <= step_q + 1'b1;
            fstate_q <= F_LOAD_R;
          end
        end
        F_STORE_LAST: begin
          if (word_q == 5'd15) begin
            word_q   <= '0;
            fstate_q <= F_NEXT;
          end else begin
            word_q <= word_q + 1'b1;
          end
        end
        default: begin
          step_q   <= '0;
          fstate_q <= F_LOAD_L;
          if (unit_q == last_unit) begin
            unit_q <= '0;
            pass_q <= wv_lf_pass_e'(pass_q + 1'b1);
          end else begin
            unit_q <= unit_q + 1'b1;
          end
        end
      endcase
    end
  end

  assign filter_done = (state_q == ST_FILTER) && (fstate_q == F_NEXT) && (pass_q == PASS_CH) &&
      (unit_q == last_unit);

  // Window writes
  always_ff @(posedge clk_i) begin
    if (rd_pend_q) begin
      for (int byte_idx = 0; byte_idx < 16; byte_idx++) begin
        if (pass_vertical) begin
          win_q[{rd_right_q, 4'(byte_idx)}][rd_word_q] <= wb_rdata[byte_idx*8+:8];
        end else begin
          win_q[{rd_right_q, rd_word_q}][byte_idx] <= wb_rdata[byte_idx*8+:8];
        end
      end
    end
    if (s2_valid_q) begin
      for (int lane = 0; lane < LF_LANES; lane++) begin
        for (int j = 0; j < LF_TAPS; j++) begin
          logic [5:0] pos;
          pos = tap_pos(pass_q == PASS_CV, s2_k_q, s2_plane_q, 4'(j));
          if (!pos[5]) win_q[pos[4:0]][lane] <= result_q[lane][j];
        end
      end
    end
    if ((state_q == ST_FILTER) && (fstate_q == F_SLIDE)) begin
      for (int pos = 0; pos < 16; pos++) begin
        win_q[pos] <= win_q[pos+16];
      end
    end
  end

  // Store data of the left half
  logic [AXI_DATA_W-1:0] store_data;
  always_comb begin
    for (int byte_idx = 0; byte_idx < 16; byte_idx++) begin
      if (pass_vertical) store_data[byte_idx*8+:8] = win_q[byte_idx][word_q[3:0]];
      else store_data[byte_idx*8+:8] = win_q[word_q[3:0]][byte_idx];
    end
  end

  // ===========================================================================
  // Output of final words and line buffer rows
  // ===========================================================================
  localparam int unsigned OUT_FIFO_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_FIFO_DEPTH + 1);

  logic                          out_plane_q;
  logic signed [            7:0] out_row_q;
  logic signed [            3:0] out_col_q;
  logic                          out_done_q;
  logic                          out_issue;
  logic                          out_to_lb;
  logic signed [            7:0] plane_rows;
  logic signed [            3:0] col_lo;
  logic signed [            3:0] col_hi;
  logic signed [            3:0] row_col_hi;
  logic                          out_room;
  logic        [OUT_LEVEL_W-1:0] out_level;
  logic                          rd_out_q;
  logic                          rd_out_lb_q;
  logic        [  LB_ADDR_W-1:0] rd_out_lb_addr_q;
  logic                          rd_out_plane_q;
  logic        [            7:0] rd_out_x16_q;
  logic        [           11:0] rd_out_row_q;
  logic        [   SB_COL_W-1:0] word_sb_col;
  logic        [            1:0] word_in_sb;
  logic        [           11:0] frame_row;

  assign plane_rows = out_plane_q ? 8'sd32 : 8'sd64;
  assign col_lo = (sb_col_q != '0) ? -4'sd1 : 4'sd0;
  assign col_hi = col_last ? 4'sd3 : 4'sd2;
  assign row_col_hi = (out_row_q < 0) ? 4'sd3 : col_hi;
  assign out_to_lb = !row_last && (out_row_q >= plane_rows - 8'sd8);
  assign out_room = out_level <= OUT_LEVEL_W'(OUT_FIFO_DEPTH - 2);
  assign out_issue = (state_q == ST_OUT) && !out_done_q && (out_to_lb || out_room);

  assign word_sb_col = (out_col_q < 0) ? sb_col_q - 1'b1 : sb_col_q;
  assign word_in_sb = (out_col_q < 0) ? 2'd3 : 2'(out_col_q);
  assign frame_row   = (out_plane_q ? 12'({sb_row_q, 5'b00000}) : 12'({sb_row_q, 6'b000000})) +
      12'(signed'(out_row_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_plane_q <= 1'b0;
      out_row_q   <= '0;
      out_col_q   <= '0;
      out_done_q  <= 1'b0;
      rd_out_q    <= 1'b0;
      rd_out_lb_q <= 1'b0;
    end else if (fctl_lf_stop_i || (state_q != ST_OUT)) begin
      out_plane_q <= 1'b0;
      out_row_q   <= (sb_row_q != '0) ? -8'sd8 : 8'sd0;
      out_col_q   <= (sb_row_q != '0) ? 4'sd0 : col_lo;
      out_done_q  <= 1'b0;
      rd_out_q    <= 1'b0;
      rd_out_lb_q <= 1'b0;
    end else begin
      rd_out_q    <= out_issue;
      rd_out_lb_q <= out_issue && out_to_lb;
      if (out_issue) begin
        rd_out_lb_addr_q <= lb_word(
            out_plane_q, 3'(out_row_q - (plane_rows - 8'sd8)), word_sb_col, word_in_sb
        );
        rd_out_plane_q <= out_plane_q;
        rd_out_x16_q <= 8'({word_sb_col, word_in_sb});
        rd_out_row_q <= frame_row;
        if (out_col_q != row_col_hi) begin
          out_col_q <= out_col_q + 1'b1;
        end else if (out_row_q != plane_rows - 8'sd1) begin
          out_row_q <= out_row_q + 1'b1;
          out_col_q <= (out_row_q + 8'sd1 < 0) ? 4'sd0 : col_lo;
        end else if (!out_plane_q) begin
          out_plane_q <= 1'b1;
          out_row_q   <= (sb_row_q != '0) ? -8'sd8 : 8'sd0;
          out_col_q   <= (sb_row_q != '0) ? 4'sd0 : col_lo;
        end else begin
          out_done_q <= 1'b1;
        end
      end
    end
  end

  wv_rec_word_t out_word;
  always_comb begin
    out_word.plane = rd_out_plane_q;
    out_word.x16   = rd_out_x16_q;
    out_word.row   = rd_out_row_q;
    out_word.data  = wb_rdata;
  end

  wv_fifo #(
      .WIDTH($bits(wv_rec_word_t)),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (fctl_lf_stop_i),
      .push_valid_i(rd_out_q && !rd_out_lb_q),
      /* verilator lint_off PINCONNECTEMPTY */  // the output credit keeps room
      .push_ready_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data_i (out_word),
      .pop_valid_o (lf_mem_rec_valid_o),
      .pop_ready_i (mem_lf_rec_ready_i),
      .pop_data_o  (lf_mem_rec_o),
      .level_o     (out_level)
  );

  // ===========================================================================
  // RAM ports
  // ===========================================================================
  always_comb begin
    wb_we    = 1'b0;
    wb_waddr = '0;
    wb_wdata = '0;
    if (load_wr_q) begin
      wb_we    = 1'b1;
      wb_waddr = load_waddr_q;
      wb_wdata = load_from_lb_q ? lb_rdata : md_lf_rec_data_i;
    end else if (wb_filter_we) begin
      wb_we    = 1'b1;
      wb_waddr = filter_addr;
      wb_wdata = store_data;
    end

    wb_re    = wb_filter_re || out_issue;
    wb_raddr = out_issue ? wb_addr(out_plane_q, out_row_q, ring_q, out_col_q) : filter_addr;

    lb_en    = 1'b0;
    lb_we    = 1'b0;
    lb_addr  = '0;
    lb_wdata = wb_rdata;
    if (load_issue && load_lb_phase_q) begin
      lb_en   = 1'b1;
      lb_addr = lb_word(load_plane, 3'(load_row + 8'sd8), sb_col_q, 2'(load_col));
    end else if (rd_out_lb_q) begin
      lb_en   = 1'b1;
      lb_we   = 1'b1;
      lb_addr = rd_out_lb_addr_q;
    end
  end

  // ===========================================================================
  // Superblock and frame sequencing
  // ===========================================================================
  assign sb_done = (state_q == ST_OUT) && out_done_q && !rd_out_q;
  assign lf_md_bank_done_o = (state_q == ST_LOAD) && load_done_q && !load_wr_q && mi_idx_q[6] &&
      !mi_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ST_IDLE;
      sb_col_q <= '0;
      sb_row_q <= '0;
      ring_q   <= '0;
      bank_q   <= '0;
    end else if (fctl_lf_stop_i) begin
      state_q  <= ST_IDLE;
      sb_col_q <= '0;
      sb_row_q <= '0;
      ring_q   <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (fctl_lf_pipe_start_i) begin
            state_q  <= ST_WAIT;
            sb_col_q <= '0;
            sb_row_q <= '0;
            ring_q   <= '0;
          end
        end
        ST_WAIT: begin
          if (md_lf_bank_valid_i) begin
            state_q <= ST_LOAD;
            bank_q  <= md_lf_bank_i;
          end
        end
        ST_LOAD: begin
          if (lf_md_bank_done_o) begin
            state_q <= frame_filter ? ST_FILTER : ST_OUT;
          end
        end
        ST_FILTER: begin
          if (filter_done) begin
            state_q <= ST_OUT;
          end
        end
        ST_OUT: begin
          if (sb_done) begin
            if (col_last) begin
              sb_col_q <= '0;
              ring_q   <= '0;
              if (row_last) begin
                state_q <= ST_DRAIN;
              end else begin
                sb_row_q <= sb_row_q + 1'b1;
                state_q  <= ST_WAIT;
              end
            end else begin
              sb_col_q <= sb_col_q + 1'b1;
              ring_q   <= (ring_q == 3'd0) ? 3'd4 : ring_q - 1'b1;
              state_q  <= ST_WAIT;
            end
          end
        end
        default: begin
          if (!lf_mem_rec_valid_o && mvf_idle) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign lf_fctl_done_o = (state_q == ST_DRAIN) && !lf_mem_rec_valid_o && mvf_idle;

endmodule : wv_lf
