// =============================================================================
// wv_me_fill.sv : window fill of one reference
// =============================================================================

module wv_me_fill
  import wv_pkg::*;
  import wv_me_pkg::*;
#(
    parameter  int unsigned SLOTS     = LAST_SLOTS,
    parameter  int unsigned ROWS      = LAST_ROWS,
    parameter  int unsigned MARGIN    = LAST_MARGIN,
    parameter  int unsigned META_ROWS = 32,
    localparam int unsigned DEC_ROW_W = SLOT_ROW_W - 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    // frame geometry, stable from start to the end of the frame
    input  logic                              start_i,
    input  logic                              enable_i,
    input  axi_addr_t                         base_i,
    input  axi_addr_t                         chroma_offset_i,
    input  logic      [          DIM_W-1:0]   ref_width_i,
    input  logic      [          DIM_W-1:0]   ref_height_i,
    input  logic      [       SB_COL_W:0]     strips_i,
    input  logic      [       SB_ROW_W:0]     sb_rows_i,
    // ring
    input  logic      [    STRIP_IDX_W-1:0]   released_i,
    output logic      [    STRIP_IDX_W-1:0]   filled_o,
    output wv_me_tag_t [         SLOTS-1:0]   tag_o,
    // memory engine client
    output logic                              fill_mem_cmd_valid_o,
    input  logic                              mem_fill_cmd_ready_i,
    output wv_dma_cmd_t                       fill_mem_cmd_o,
    input  logic                              mem_fill_rd_valid_i,
    output logic                              fill_mem_rd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the row's beat count gives its end
    input  wv_dma_rdata_t                     mem_fill_rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // window writes
    input  logic      [                1:0]   phase_i,
    output logic                              fill_win_luma_we_o,
    output logic      [         SLOT_W-1:0]   fill_win_luma_slot_o,
    output logic      [     SLOT_ROW_W-1:0]   fill_win_luma_row_o,
    output logic      [       ROW_BITS-1:0]   fill_win_luma_data_o,
    output logic                              fill_win_chroma_we_o,
    output logic      [         SLOT_W-1:0]   fill_win_chroma_slot_o,
    output logic      [     SLOT_ROW_W-1:0]   fill_win_chroma_row_o,
    output logic      [       ROW_BITS-1:0]   fill_win_chroma_data_o,
    output logic                              fill_win_dec_we_o,
    output logic      [         SLOT_W-1:0]   fill_win_dec_slot_o,
    output logic      [      DEC_ROW_W-1:0]   fill_win_dec_row_o,
    output logic      [       DEC_BITS-1:0]   fill_win_dec_data_o
);

  localparam int unsigned FIRST_LUMA_STEP = STRIP_PIX - MARGIN;
  localparam int unsigned FIRST_CHROMA_STEP = STRIP_PIX / 2 - MARGIN / 2;
  localparam int unsigned META_W = $bits(wv_me_row_meta_t);
  localparam int unsigned HSUM_W = 10;
  localparam int unsigned ACC_W = 12;

  // ===========================================================================
  // Issue walker
  // ===========================================================================
  logic                             active_q;
  logic            [SB_ROW_W-1:0]   sb_row_q;
  logic            [SB_COL_W-1:0]   strip_q;
  wv_me_plane_e                     plane_q;
  logic            [   DIM_W-1:0]   y_q;
  axi_addr_t                        addr_q;
  axi_addr_t                        luma_base_q;
  axi_addr_t                        chroma_base_q;
  logic            [  SLOT_W-1:0]   slot_q;
  logic            [STRIP_IDX_W-1:0] issued_q;

  axi_addr_t                        stride;
  axi_addr_t                        luma_row_step;
  axi_addr_t                        chroma_row_step;
  axi_addr_t                        strip_x0;
  logic            [   DIM_W+1:0]   luma_top;
  logic            [   DIM_W+1:0]   chroma_top;
  logic            [   DIM_W-1:0]   luma_first;
  logic            [   DIM_W-1:0]   luma_last;
  logic            [   DIM_W-1:0]   chroma_first;
  logic            [   DIM_W-1:0]   chroma_last;
  logic            [   DIM_W-1:0]   next_luma_first;
  logic            [   DIM_W-1:0]   remaining;
  logic            [         5:0]   edge_byte;
  logic            [         2:0]   beats;
  logic                             row_last;
  logic                             strip_end;
  logic                             slot_free;
  logic                             meta_ready;
  logic                             issue;
  wv_me_row_meta_t                  issue_meta;

  assign stride          = axi_addr_t'({strips_i, 6'b0});
  assign luma_row_step   = (sb_row_q == '0) ? axi_addr_t'(FIRST_LUMA_STEP) * stride : stride << 6;
  assign chroma_row_step = (sb_row_q == '0) ? axi_addr_t'(FIRST_CHROMA_STEP) * stride : stride << 5;
  assign strip_x0        = axi_addr_t'({strip_q, 6'b0});

  // Rows of the strip, the top one of the window possibly above the frame
  assign luma_top        = (DIM_W + 2)'({sb_row_q, 6'b0}) - (DIM_W + 2)'(MARGIN);
  assign chroma_top      = (DIM_W + 2)'({sb_row_q, 5'b0}) - (DIM_W + 2)'(MARGIN / 2);
  assign luma_first      = (sb_row_q == '0) ? '0 : DIM_W'(luma_top);
  assign chroma_first    = (sb_row_q == '0) ? '0 : DIM_W'(chroma_top);
  always_comb begin
    luma_last = DIM_W'(luma_top + (DIM_W + 2)'(ROWS - 1));
    if ({2'b0, ref_height_i} <= luma_top + (DIM_W + 2)'(ROWS - 1)) begin
      luma_last = ref_height_i - 1'b1;
    end
    chroma_last = DIM_W'(chroma_top + (DIM_W + 2)'(ROWS / 2 - 1));
    if ({3'b0, ref_height_i[DIM_W-1:1]} <= chroma_top + (DIM_W + 2)'(ROWS / 2 - 1)) begin
      chroma_last = (ref_height_i >> 1) - 1'b1;
    end
  end
  assign next_luma_first = DIM_W'({sb_row_q + 1'b1, 6'b0} - (DIM_W + 1)'(MARGIN));

  // Beats of a row, the last strip of a row of strips ending at the frame edge
  assign remaining       = ref_width_i - DIM_W'({strip_q, 6'b0}) - 1'b1;
  assign edge_byte       = (remaining > DIM_W'(STRIP_PIX - 1)) ? 6'd63 : remaining[5:0];
  assign beats           = 3'(edge_byte[5:4]) + 3'd1;

  assign row_last        = (plane_q == FILL_LUMA) ? (y_q == luma_last) : (y_q == chroma_last);
  assign strip_end       = (plane_q == FILL_CHROMA) && row_last;
  assign slot_free       = ({1'b0, issued_q} < {1'b0, released_i} + (STRIP_IDX_W + 1)'(SLOTS));
  assign fill_mem_cmd_valid_o = active_q && slot_free && meta_ready;
  assign fill_mem_cmd_o  = '{addr: addr_q, beats: DMA_BEATS_W'(beats)};
  assign issue           = fill_mem_cmd_valid_o && mem_fill_cmd_ready_i;

  always_comb begin
    issue_meta            = '0;
    issue_meta.plane      = plane_q;
    issue_meta.slot       = slot_q;
    issue_meta.row        = (plane_q == FILL_LUMA) ? SLOT_ROW_W'(y_q - DIM_W'(luma_top))
                                                   : SLOT_ROW_W'(y_q - DIM_W'(chroma_top));
    issue_meta.y          = y_q;
    issue_meta.beats      = beats;
    issue_meta.edge_byte  = edge_byte;
    issue_meta.strip_last = strip_end;
    issue_meta.strip      = strip_q;
    issue_meta.sb_row     = sb_row_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      sb_row_q      <= '0;
      strip_q       <= '0;
      plane_q       <= FILL_LUMA;
      y_q           <= '0;
      addr_q        <= '0;
      luma_base_q   <= '0;
      chroma_base_q <= '0;
      slot_q        <= '0;
      issued_q      <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q      <= enable_i;
      sb_row_q      <= '0;
      strip_q       <= '0;
      plane_q       <= FILL_LUMA;
      y_q           <= '0;
      addr_q        <= base_i;
      luma_base_q   <= base_i;
      chroma_base_q <= base_i + chroma_offset_i;
      slot_q        <= '0;
      issued_q      <= '0;
    end else if (issue) begin
      if (!row_last) begin
        y_q    <= y_q + 1'b1;
        addr_q <= addr_q + stride;
      end else if (plane_q == FILL_LUMA) begin
        plane_q <= FILL_CHROMA;
        y_q     <= chroma_first;
        addr_q  <= chroma_base_q + strip_x0;
      end else begin
        issued_q <= issued_q + 1'b1;
        slot_q   <= (slot_q == SLOT_W'(SLOTS - 1)) ? '0 : slot_q + 1'b1;
        plane_q  <= FILL_LUMA;
        if (({1'b0, strip_q} + 1'b1) < strips_i) begin
          strip_q <= strip_q + 1'b1;
          y_q     <= luma_first;
          addr_q  <= luma_base_q + strip_x0 + axi_addr_t'(STRIP_PIX);
        end else if (({1'b0, sb_row_q} + 1'b1) < sb_rows_i) begin
          sb_row_q      <= sb_row_q + 1'b1;
          strip_q       <= '0;
          y_q           <= next_luma_first;
          luma_base_q   <= luma_base_q + luma_row_step;
          chroma_base_q <= chroma_base_q + chroma_row_step;
          addr_q        <= luma_base_q + luma_row_step;
        end else begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Rows in flight
  // ===========================================================================
  wv_me_row_meta_t head_meta;
  logic            head_valid;
  logic            beat_take;
  logic            row_done;
  logic [     1:0] beat_q;

  wv_fifo #(
      .WIDTH(META_W),
      .DEPTH(META_ROWS)
  ) u_meta (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(issue),
      .push_ready_o(meta_ready),
      .push_data_i (issue_meta),
      .pop_valid_o (head_valid),
      .pop_ready_i (row_done),
      .pop_data_o  (head_meta),
      /* verilator lint_off PINCONNECTEMPTY */  // the issue side checks push_ready_o
      .level_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  // A chroma row waits in stage B during the cycle that mode decision owns, so
  // no beat is taken then.
  logic                                 b_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the beat count ends the row before stage B
  wv_me_row_meta_t                      b_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [3:0][AXI_DATA_W-1:0] b_row_q;
  logic            [3:0][AXI_DATA_W-1:0] assembly_q;
  logic                                 b_stall;

  assign b_stall             = b_valid_q && (b_meta_q.plane == FILL_CHROMA) && (phase_i == PHASE_MD);
  assign fill_mem_rd_ready_o = !b_stall;
  assign beat_take           = mem_fill_rd_valid_i && fill_mem_rd_ready_o;
  assign row_done            = beat_take && head_valid && (3'(beat_q) == head_meta.beats - 1'b1);

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      assembly_q[beat_q] <= mem_fill_rd_data_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (clear_i) begin
      beat_q <= '0;
    end else if (beat_take) begin
      beat_q <= row_done ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (clear_i) begin
      b_valid_q <= 1'b0;
    end else if (!b_stall) begin
      b_valid_q <= row_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_done) begin
      b_meta_q <= head_meta;
      for (int beat = 0; beat < 4; beat++) begin
        b_row_q[beat] <= (2'(beat) == beat_q) ? mem_fill_rd_data_i.data : assembly_q[beat];
      end
    end
  end

  // ===========================================================================
  // Chroma write, tags and the filled count
  // ===========================================================================
  logic                         chroma_write;
  logic [STRIP_IDX_W-1:0]       filled_q;
  wv_me_tag_t [SLOTS-1:0]       tag_q;

  assign chroma_write           = b_valid_q && (b_meta_q.plane == FILL_CHROMA) && !b_stall;
  assign fill_win_chroma_we_o   = chroma_write;
  assign fill_win_chroma_slot_o = b_meta_q.slot;
  assign fill_win_chroma_row_o  = b_meta_q.row;
  assign fill_win_chroma_data_o = b_row_q;
  assign filled_o               = filled_q;
  assign tag_o                  = tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      tag_q    <= '0;
    end else if (clear_i || start_i) begin
      filled_q <= '0;
      tag_q    <= '0;
    end else if (chroma_write && b_meta_q.strip_last) begin
      filled_q                     <= filled_q + 1'b1;
      tag_q[b_meta_q.slot].valid   <= 1'b1;
      tag_q[b_meta_q.slot].sb_row  <= b_meta_q.sb_row;
      tag_q[b_meta_q.slot].strip   <= b_meta_q.strip;
    end
  end

  // ===========================================================================
  // Luma edge replication (stage C)
  // ===========================================================================
  logic                                  c_valid_q;
  logic            [   DIM_W-1:0]        c_y_q;
  logic            [  SLOT_W-1:0]        c_slot_q;
  logic            [SLOT_ROW_W-1:0]      c_slot_row_q;
  logic            [STRIP_PIX-1:0][7:0]  c_row_q;
  logic            [STRIP_PIX-1:0][7:0]  b_pixels;
  logic            [            7:0]     edge_pixel;

  assign b_pixels   = b_row_q;
  assign edge_pixel = b_pixels[b_meta_q.edge_byte];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (clear_i) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q && (b_meta_q.plane == FILL_LUMA);
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q && (b_meta_q.plane == FILL_LUMA)) begin
      c_y_q    <= b_meta_q.y;
      c_slot_q <= b_meta_q.slot;
      c_slot_row_q <= b_meta_q.row;
      for (int pix = 0; pix < STRIP_PIX; pix++) begin
        c_row_q[pix] <= (6'(pix) > b_meta_q.edge_byte) ? edge_pixel : b_pixels[pix];
      end
    end
  end

  assign fill_win_luma_we_o   = c_valid_q;
  assign fill_win_luma_slot_o = c_slot_q;
  assign fill_win_luma_row_o  = c_slot_row_q;
  assign fill_win_luma_data_o = c_row_q;

  // ===========================================================================
  // Decimation (stages D and E)
  // ===========================================================================
  logic                                d_valid_q;
  logic            [   DIM_W-1:0]      d_y_q;
  logic            [  SLOT_W-1:0]      d_slot_q;
  logic            [SLOT_ROW_W-1:0]    d_row_q;
  logic            [DEC_PIX-1:0][HSUM_W-1:0] d_sum_q;
  logic            [DEC_PIX-1:0][ ACC_W-1:0] acc_q;
  logic            [DEC_PIX-1:0][ ACC_W-1:0] acc_next;
  logic                                d_first;
  logic                                d_triple;
  logic                                d_end;
  logic                                e_valid_q;
  logic            [  SLOT_W-1:0]      e_slot_q;
  logic            [DEC_ROW_W-1:0]     e_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else if (clear_i) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      d_y_q    <= c_y_q;
      d_slot_q <= c_slot_q;
      d_row_q  <= c_slot_row_q;
      for (int col = 0; col < DEC_PIX; col++) begin
        d_sum_q[col] <= HSUM_W'(c_row_q[4*col]) + HSUM_W'(c_row_q[4*col+1])
                      + HSUM_W'(c_row_q[4*col+2]) + HSUM_W'(c_row_q[4*col+3]);
      end
    end
  end

  // Rows past the bottom repeat the last frame row, which is therefore
  // counted three times when the height leaves two rows in its group
  assign d_first  = (d_y_q[1:0] == 2'd0);
  assign d_triple = (d_y_q == ref_height_i - 1'b1) && ref_height_i[1];
  assign d_end    = (d_y_q[1:0] == 2'd3) || (d_y_q == ref_height_i - 1'b1);

  always_comb begin
    for (int col = 0; col < DEC_PIX; col++) begin
      acc_next[col] = (d_first ? '0 : acc_q[col]) + ACC_W'(d_sum_q[col])
                    + (d_triple ? ACC_W'({d_sum_q[col], 1'b0}) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      acc_q <= acc_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
      e_slot_q  <= '0;
      e_row_q   <= '0;
    end else if (clear_i) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q && d_end;
      if (d_valid_q && d_end) begin
        e_slot_q <= d_slot_q;
        e_row_q  <= DEC_ROW_W'(d_row_q >> 2);
      end
    end
  end

  always_comb begin
    for (int col = 0; col < DEC_PIX; col++) begin
      fill_win_dec_data_o[8*col+:8] = 8'((acc_q[col] + ACC_W'(8)) >> 4);
    end
  end

  assign fill_win_dec_we_o   = e_valid_q;
  assign fill_win_dec_slot_o = e_slot_q;
  assign fill_win_dec_row_o  = e_row_q;

endmodule : wv_me_fill
