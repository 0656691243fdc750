// =============================================================================
// wv_me_subpel_filter.sv : 8-tap filters of the eight neighbours
// =============================================================================

module wv_me_subpel_filter
  import wv_pkg::*;
  import wv_me_pkg::*;
  import wv_me_subpel_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    clear_i,
    // stream rows from the span
    input  logic                                                    span_valid_i,
    input  logic                                                    span_parity_i,
    input  logic             [   PASS_ROW_W-1:0]                    span_t_i,
    input  logic             [SP_STREAM_PIX-1:0][         7:0]      span_i,
    input  wv_me_sp_stream_t [              1:0]                    stream_i,
    // source rows, one cycle after the enable
    output logic                                                    sp_src_en_o,
    output logic             [              5:0]                    sp_src_row_o,
    input  logic             [    STRIP_PIX-1:0][         7:0]      src_sp_row_i,
    // predicted rows of the block with their source row
    output logic                                                    pred_valid_o,
    output logic                                                    pred_parity_o,
    output logic                                                    pred_first_o,
    output logic                                                    pred_last_o,
    output logic             [     SP_CANDS-1:0][SP_LANES-1:0][7:0] pred_o,
    output logic             [     SP_LANES-1:0][         7:0]      src_o
);

  // ===========================================================================
  // Horizontal pass: two half sums, then round, clip and shift into history
  // ===========================================================================
  logic                                                                       h_valid_q;
  logic                                                                       h_parity_q;
  logic        [ PASS_ROW_W-1:0]                                              h_t_q;
  logic signed [SP_VARIANTS-1:0][  SP_LANES-1:0][         1:0][SP_PART_W-1:0] h_part_q;
  logic                                                                       hist_valid_q;
  logic                                                                       hist_parity_q;
  logic        [ PASS_ROW_W-1:0]                                              hist_t_q;
  logic        [SP_VARIANTS-1:0][SP_HISTORY-1:0][SP_LANES-1:0][          7:0] hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q    <= 1'b0;
      hist_valid_q <= 1'b0;
    end else if (clear_i) begin
      h_valid_q    <= 1'b0;
      hist_valid_q <= 1'b0;
    end else begin
      h_valid_q    <= span_valid_i;
      hist_valid_q <= h_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (span_valid_i) begin
      h_parity_q <= span_parity_i;
      h_t_q      <= span_t_i;
      for (int variant = 0; variant < SP_VARIANTS; variant++) begin
        for (int lane = 0; lane < SP_LANES; lane++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [SP_PART_W-1:0] sum;
            sum = '0;
            for (
                int tap = part * SP_HALF_TAPS; tap < part * SP_HALF_TAPS + SP_HALF_TAPS; tap++
            ) begin
              int unsigned index;
              index = lane + (stream_i[span_parity_i].col_early[variant] ? 0 : 1) + tap;
              sum = sum + $signed(stream_i[span_parity_i].col_taps[variant][tap]) *
                  $signed({1'b0, span_i[index]});
            end
            h_part_q[variant][lane][part] <= sum;
          end
        end
      end
    end

    if (h_valid_q) begin
      hist_parity_q <= h_parity_q;
      hist_t_q      <= h_t_q;
      for (int variant = 0; variant < SP_VARIANTS; variant++) begin
        for (int lane = 0; lane < SP_LANES; lane++) begin
          hist_q[variant][0][lane] <=
              sp_clip_pixel(h_part_q[variant][lane][0] + h_part_q[variant][lane][1]);
        end
        for (int row = 1; row < SP_HISTORY; row++) begin
          hist_q[variant][row] <= hist_q[variant][row-1];
        end
      end
    end
  end

  // ===========================================================================
  // Vertical pass of the eight neighbours
  // ===========================================================================
  // History row 0 is the newest. Output row m of the block is formed when
  // row m + 8 of the stream arrives.
  /* verilator lint_off UNUSEDSIGNAL */  // the row filters and the source fields only
  wv_me_sp_stream_t                                                    out_stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                out_valid;
  logic             [PASS_ROW_W-1:0]                                   out_row;
  logic                                                                v_valid_q;
  logic                                                                v_parity_q;
  logic                                                                v_first_q;
  logic                                                                v_last_q;
  logic signed      [  SP_CANDS-1:0][SP_LANES-1:0][1:0][SP_PART_W-1:0] v_part_q;

  assign out_stream = stream_i[hist_parity_q];
  assign out_valid  = hist_valid_q && (hist_t_q >= PASS_ROW_W'(SP_TAPS));
  assign out_row    = hist_t_q - PASS_ROW_W'(SP_TAPS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_valid_q <= 1'b0;
    end else if (clear_i) begin
      v_valid_q <= 1'b0;
    end else begin
      v_valid_q <= out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      v_parity_q <= hist_parity_q;
      v_first_q  <= out_row == '0;
      v_last_q   <= hist_t_q == PASS_ROW_W'(out_stream.size + 7'd7);
      for (int cand = 0; cand < SP_CANDS; cand++) begin
        int unsigned row_variant;
        int unsigned col_variant;
        row_variant = 32'(SP_STEP_ROW[cand] + 1);
        col_variant = 32'(SP_STEP_COL[cand] + 1);
        for (int lane = 0; lane < SP_LANES; lane++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [SP_PART_W-1:0] sum;
            sum = '0;
            for (
                int tap = part * SP_HALF_TAPS; tap < part * SP_HALF_TAPS + SP_HALF_TAPS; tap++
            ) begin
              int unsigned row;
              row = (out_stream.row_early[row_variant] ? 8 : 7) - tap;
              sum = sum + $signed(out_stream.row_taps[row_variant][tap]) *
                  $signed({1'b0, hist_q[col_variant][row][lane]});
            end
            v_part_q[cand][lane][part] <= sum;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Prediction and source
  // ===========================================================================
  assign sp_src_en_o  = out_valid;
  assign sp_src_row_o = out_stream.src_y + 6'(out_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_valid_o <= 1'b0;
    end else if (clear_i) begin
      pred_valid_o <= 1'b0;
    end else begin
      pred_valid_o <= v_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v_valid_q) begin
      pred_parity_o <= v_parity_q;
      pred_first_o  <= v_first_q;
      pred_last_o   <= v_last_q;
      for (int cand = 0; cand < SP_CANDS; cand++) begin
        for (int lane = 0; lane < SP_LANES; lane++) begin
          pred_o[cand][lane] <= sp_clip_pixel(v_part_q[cand][lane][0] + v_part_q[cand][lane][1]);
        end
      end
      for (int lane = 0; lane < SP_LANES; lane++) begin
        src_o[lane] <= src_sp_row_i[6'(lane)+stream_i[v_parity_q].src_x];
      end
    end
  end

endmodule : wv_me_subpel_filter
