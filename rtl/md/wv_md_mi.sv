// =============================================================================
// wv_md_mi.sv : mode-info store of the MV reference list
// =============================================================================

module wv_md_mi
  import wv_pkg::*;
  import wv_md_pkg::*;
  import wv_md_mi_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // SB sequence
    input  logic                             sb_start_i,
    input  logic            [  SB_COL_W-1:0] sb_col_i,
    input  logic                             have_top_i,
    input  logic                             have_left_i,
    input  logic                             sb_end_i,
    output logic                             ready_o,
    // copies of the search walk
    /* verilator lint_off UNUSEDSIGNAL */  // no start copy is kept
    input  wv_md_copy_t                      copy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // block writes
    input  logic                             write_i,
    input  wv_md_shape_t                     write_shape_i,
    input  wv_md_mi_entry_t                  write_entry_i,
    // reads
    input  wv_md_mi_pos_t   [MI_READS-1:0]   read_pos_i,
    output wv_md_mi_entry_t [MI_READS-1:0]   read_entry_o
);

  // ===========================================================================
  // Areas
  // ===========================================================================
  wv_md_mi_entry_t [7:0][7:0] sb_q;
  wv_md_mi_entry_t [2:0][7:0] above_q;
  wv_md_mi_entry_t [2:0][2:0] corner_q;
  wv_md_mi_entry_t [7:0][2:0] left_q;

  wv_md_mi_entry_t [3:0][3:0] best_l1_q;
  wv_md_mi_entry_t [1:0][1:0] best_l2_q;
  wv_md_mi_entry_t            best_l3_q;

  // ===========================================================================
  // Line buffer sequence
  // ===========================================================================
  typedef enum logic [1:0] {
    LB_IDLE  = 2'd0,
    LB_WRITE = 2'd1,
    LB_READ  = 2'd2,
    LB_DRAIN = 2'd3
  } lb_state_e;

  lb_state_e               lb_state_q;
  logic      [        1:0] lb_step_q;
  logic      [SB_COL_W-1:0] sb_col_q;
  logic                    start_pend_q;
  logic      [SB_COL_W-1:0] start_col_q;
  logic                    start_top_q;
  logic                    start_left_q;
  logic                    rd_valid_q;
  logic      [        1:0] rd_row_q;

  logic                    start_now;
  logic      [SB_COL_W-1:0] start_col;
  logic                    start_top;
  logic                    start_left;
  logic                    write_now;
  logic      [        1:0] write_row;
  logic                    read_now;
  logic      [        1:0] read_row;
  logic      [SB_COL_W-1:0] read_col;

  // A start that arrives while the end writes run is kept until they finish
  assign start_now  = (lb_state_q == LB_IDLE) && !sb_end_i && (start_pend_q || sb_start_i);
  assign start_col  = start_pend_q ? start_col_q : sb_col_i;
  assign start_top  = start_pend_q ? start_top_q : have_top_i;
  assign start_left = start_pend_q ? start_left_q : have_left_i;

  assign write_now  = ((lb_state_q == LB_IDLE) && sb_end_i) || (lb_state_q == LB_WRITE);
  assign write_row  = (lb_state_q == LB_IDLE) ? 2'd0 : lb_step_q;
  assign read_now   = (start_now && start_top) || (lb_state_q == LB_READ);
  assign read_row   = (lb_state_q == LB_READ) ? lb_step_q : 2'd0;
  assign read_col   = (lb_state_q == LB_READ) ? sb_col_q : start_col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_state_q   <= LB_IDLE;
      lb_step_q    <= '0;
      sb_col_q     <= '0;
      start_pend_q <= 1'b0;
      start_col_q  <= '0;
      start_top_q  <= 1'b0;
      start_left_q <= 1'b0;
      rd_valid_q   <= 1'b0;
      rd_row_q     <= '0;
    end else begin
      rd_valid_q <= read_now;
      rd_row_q   <= read_row;

      if (sb_start_i && !start_now) begin
        start_pend_q <= 1'b1;
        start_col_q  <= sb_col_i;
        start_top_q  <= have_top_i;
        start_left_q <= have_left_i;
      end else if (start_now) begin
        start_pend_q <= 1'b0;
      end

      unique case (lb_state_q)
        LB_IDLE: begin
          if (sb_end_i) begin
            lb_state_q <= LB_WRITE;
            lb_step_q  <= 2'd1;
          end else if (start_now) begin
            sb_col_q <= start_col;
            if (start_top) begin
              lb_state_q <= LB_READ;
              lb_step_q  <= 2'd1;
            end else begin
              lb_state_q <= LB_DRAIN;
            end
          end
        end
        LB_WRITE: begin
          if (lb_step_q == 2'd2) begin
            lb_state_q <= LB_IDLE;
            lb_step_q  <= '0;
          end else begin
            lb_step_q <= lb_step_q + 2'd1;
          end
        end
        LB_READ: begin
          if (lb_step_q == 2'd2) begin
            lb_state_q <= LB_DRAIN;
            lb_step_q  <= '0;
          end else begin
            lb_step_q <= lb_step_q + 2'd1;
          end
        end
        default: begin
          lb_state_q <= LB_IDLE;
        end
      endcase
    end
  end

  assign ready_o = (lb_state_q == LB_IDLE) && !start_pend_q;

  // ===========================================================================
  // Line buffer RAM
  // ===========================================================================
  logic [SB_COL_W+1:0] lb_word_col;
  logic [MI_LB_AW-1:0] lb_addr;
  logic [ MI_LB_W-1:0] lb_wdata;
  logic [ MI_LB_W-1:0] lb_rdata;

  assign lb_word_col = write_now ? {2'b00, sb_col_q} : {2'b00, read_col};
  assign lb_addr     = MI_LB_AW'((lb_word_col << 1) + lb_word_col + {6'd0, write_now ? write_row : read_row});
  assign lb_wdata    = sb_q[3'd5+3'(write_row)];

  wv_ram_sp #(
      .WIDTH(MI_LB_W),
      .DEPTH(MI_LB_DEPTH)
  ) u_lb_mi (
      .clk_i  (clk_i),
      .en_i   (write_now || read_now),
      .we_i   (write_now),
      .addr_i (lb_addr),
      .wdata_i(lb_wdata),
      .rdata_o(lb_rdata)
  );

  // ===========================================================================
  // Above, corner and left areas
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      above_q[rd_row_q] <= lb_rdata;
    end else if (start_now && !start_top) begin
      above_q <= '0;
    end
  end

  // The SB to the right reads the columns that the end writes replace
  always_ff @(posedge clk_i) begin
    if (start_now && !start_left) begin
      corner_q <= '0;
      left_q   <= '0;
    end else if ((lb_state_q == LB_IDLE) && sb_end_i) begin
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          corner_q[row][col] <= above_q[row][5+col];
        end
      end
      for (int row = 0; row < 8; row++) begin
        for (int col = 0; col < 3; col++) begin
          left_q[row][col] <= sb_q[row][5+col];
        end
      end
    end
  end

  // ===========================================================================
  // Best copies
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (copy_i.best_save) begin
      unique case (copy_i.level)
        2'd1: begin
          for (int row = 0; row < 4; row++) begin
            for (int col = 0; col < 4; col++) begin
              best_l1_q[row][col] <= sb_q[{copy_i.row[2], 2'(row)}][{copy_i.col[2], 2'(col)}];
            end
          end
        end
        2'd2: begin
          for (int row = 0; row < 2; row++) begin
            for (int col = 0; col < 2; col++) begin
              best_l2_q[row][col] <= sb_q[{copy_i.row[2:1], 1'(row)}][{copy_i.col[2:1], 1'(col)}];
            end
          end
        end
        2'd3: begin
          best_l3_q <= sb_q[copy_i.row][copy_i.col];
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // SB area
  // ===========================================================================
  logic [3:0] span_cols;
  logic [3:0] span_rows;

  assign span_cols = 4'((5'd1 << area_log(write_shape_i.width_log)) >> 1);
  assign span_rows = 4'((5'd1 << area_log(write_shape_i.height_log)) >> 1);

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < 8; row++) begin
      for (int col = 0; col < 8; col++) begin
        if (copy_i.best_load && copy_i.level == 2'd1
            && row[2] == copy_i.row[2] && col[2] == copy_i.col[2]) begin
          sb_q[row][col] <= best_l1_q[row[1:0]][col[1:0]];
        end else if (copy_i.best_load && copy_i.level == 2'd2
                     && row[2:1] == copy_i.row[2:1] && col[2:1] == copy_i.col[2:1]) begin
          sb_q[row][col] <= best_l2_q[row[0]][col[0]];
        end else if (copy_i.best_load && copy_i.level == 2'd3
                     && 3'(row) == copy_i.row && 3'(col) == copy_i.col) begin
          sb_q[row][col] <= best_l3_q;
        end else if (write_i
                     && 4'(row) >= {1'b0, write_shape_i.row}
                     && 4'(row) < {1'b0, write_shape_i.row} + span_rows
                     && 4'(col) >= {1'b0, write_shape_i.col}
                     && 4'(col) < {1'b0, write_shape_i.col} + span_cols) begin
          sb_q[row][col] <= write_entry_i;
        end
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================
  logic [MI_READS-1:0][1:0] read_above_row;
  logic [MI_READS-1:0][1:0] read_side_col;

  always_comb begin
    for (int port = 0; port < MI_READS; port++) begin
      read_above_row[port] = 2'(read_pos_i[port].row + 4'sd3);
      read_side_col[port]  = 2'(read_pos_i[port].col + 4'sd3);
      unique case ({read_pos_i[port].row[3], read_pos_i[port].col[3]})
        2'b00: read_entry_o[port] = sb_q[read_pos_i[port].row[2:0]][read_pos_i[port].col[2:0]];
        2'b10: read_entry_o[port] = above_q[read_above_row[port]][read_pos_i[port].col[2:0]];
        2'b11: read_entry_o[port] = corner_q[read_above_row[port]][read_side_col[port]];
        default: read_entry_o[port] = left_q[read_pos_i[port].row[2:0]][read_side_col[port]];
      endcase
    end
  end

endmodule : wv_md_mi
