// =============================================================================
// wv_ie_satd.sv : Hadamard SATD of one transform block stream
// =============================================================================

module wv_ie_satd
  import wv_pkg::*;
  import wv_ie_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic                                  valid_i,
    input  wv_tx_size_e                           tx_size_i,
    input  logic                                  last_i,
    input  wv_ie_tag_t                            tag_i,
    input  logic        [IE_LANES-1:0][RES_W-1:0] res_i,
    output logic                                  valid_o,
    output logic        [  SATD_W-1:0]            satd_o,
    output wv_ie_tag_t                            tag_o
);

  localparam int unsigned H_W = 16;  // Hadamard values, |x| <= 16320
  localparam int unsigned PART_W = 18;
  localparam int unsigned BLOCK_W = 21;

  typedef logic signed [H_W-1:0] hval_t;

  // ===========================================================================
  // Butterflies in natural (Sylvester) order
  // ===========================================================================
  function automatic hval_t [7:0] hadamard8(input hval_t [7:0] values);
    hval_t [7:0] result;
    result = values;
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      for (int pos = 0; pos < 8; pos++) begin
        if (((pos >> bit_index) & 1) == 0) begin
          hval_t low;
          hval_t high;
          low                        = result[pos];
          high                       = result[pos+(1<<bit_index)];
          result[pos]                = low + high;
          result[pos+(1<<bit_index)] = low - high;
        end
      end
    end
    return result;
  endfunction

  function automatic hval_t [3:0] hadamard4(input hval_t [3:0] values);
    hval_t [3:0] result;
    result = values;
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      for (int pos = 0; pos < 4; pos++) begin
        if (((pos >> bit_index) & 1) == 0) begin
          hval_t low;
          hval_t high;
          low                        = result[pos];
          high                       = result[pos+(1<<bit_index)];
          result[pos]                = low + high;
          result[pos+(1<<bit_index)] = low - high;
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Stage 1: input and group position
  // ===========================================================================
  logic                                  valid_1_q;
  wv_tx_size_e                           tx_1_q;
  logic                                  last_1_q;
  wv_ie_tag_t                            tag_1_q;
  logic        [IE_LANES-1:0][RES_W-1:0] res_1_q;
  logic        [         2:0]            group_row_1_q;
  logic                                  group_end_1_q;
  logic        [         4:0]            beat_q;
  logic        [         2:0]            group_mask;
  logic        [         2:0]            group_pos;

  always_comb begin
    unique case (tx_size_i)
      TX_8X8:   group_mask = 3'd1;
      TX_16X16: group_mask = 3'd3;
      default:  group_mask = 3'd7;
    endcase
  end
  assign group_pos = beat_q[2:0] & group_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
      beat_q    <= '0;
    end else if (clear_i) begin
      valid_1_q <= 1'b0;
      beat_q    <= '0;
    end else begin
      valid_1_q <= valid_i;
      if (valid_i) begin
        beat_q <= last_i ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tx_1_q        <= tx_size_i;
      last_1_q      <= last_i;
      tag_1_q       <= tag_i;
      res_1_q       <= res_i;
      group_row_1_q <= group_pos;
      group_end_1_q <= (group_pos == group_mask);
    end
  end

  // ===========================================================================
  // Stage 2: row transforms
  // ===========================================================================
  logic                   valid_2_q;
  wv_tx_size_e            tx_2_q;
  logic                   last_2_q;
  wv_ie_tag_t             tag_2_q;
  logic        [2:0]      group_row_2_q;
  logic                   group_end_2_q;
  hval_t       [3:0][7:0] row8_2_q;
  hval_t       [3:0][3:0] row4_2_q;
  hval_t       [3:0][7:0] row8_d;
  hval_t       [3:0][3:0] row4_d;

  always_comb begin
    for (int seg = 0; seg < 4; seg++) begin
      hval_t [7:0] segment;
      hval_t [3:0] quad;
      for (int pos = 0; pos < 8; pos++) begin
        segment[pos] = H_W'($signed(res_1_q[seg*8+pos]));
      end
      for (int pos = 0; pos < 4; pos++) begin
        quad[pos] = H_W'($signed(res_1_q[seg*4+pos]));
      end
      row8_d[seg] = hadamard8(segment);
      row4_d[seg] = hadamard4(quad);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_2_q <= 1'b0;
    end else if (clear_i) begin
      valid_2_q <= 1'b0;
    end else begin
      valid_2_q <= valid_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_1_q) begin
      tx_2_q        <= tx_1_q;
      last_2_q      <= last_1_q;
      tag_2_q       <= tag_1_q;
      group_row_2_q <= group_row_1_q;
      group_end_2_q <= group_end_1_q;
      row8_2_q      <= row8_d;
      row4_2_q      <= row4_d;
    end
  end

  // ===========================================================================
  // Stage 3: column transforms
  // ===========================================================================
  // Every 8-pixel row segment accumulates into its own set of 64 sums, which
  // keeps one adder per sum whatever the beat shape.
  hval_t       [3:0][7:0][7:0] acc_q;
  hval_t       [3:0][7:0][7:0] acc_d;
  hval_t       [3:0][7:0][7:0] snap_3_q;
  hval_t       [3:0][3:0]      col4_d;
  hval_t       [3:0][3:0]      col4_3_q;
  logic                        valid_3_q;
  wv_tx_size_e                 tx_3_q;
  logic                        last_3_q;
  wv_ie_tag_t                  tag_3_q;
  logic        [3:0][2:0]      seg_row;
  logic                        wide_2;

  assign wide_2 = (tx_2_q != TX_4X4);

  always_comb begin
    for (int seg = 0; seg < 4; seg++) begin
      unique case (tx_2_q)
        TX_8X8:   seg_row[seg] = {group_row_2_q[0], 2'(seg)};
        TX_16X16: seg_row[seg] = {group_row_2_q[1:0], 1'(seg >> 1)};
        default:  seg_row[seg] = group_row_2_q;
      endcase
    end
    for (int seg = 0; seg < 4; seg++) begin
      for (int freq = 0; freq < 8; freq++) begin
        for (int col = 0; col < 8; col++) begin
          if (^(3'(freq) & seg_row[seg])) begin
            acc_d[seg][freq][col] = acc_q[seg][freq][col] - row8_2_q[seg][col];
          end else begin
            acc_d[seg][freq][col] = acc_q[seg][freq][col] + row8_2_q[seg][col];
          end
        end
      end
    end
    for (int col = 0; col < 4; col++) begin
      hval_t [3:0] column;
      hval_t [3:0] result;
      for (int row = 0; row < 4; row++) begin
        column[row] = row4_2_q[row][col];
      end
      result = hadamard4(column);
      for (int row = 0; row < 4; row++) begin
        col4_d[row][col] = result[row];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_3_q <= 1'b0;
      acc_q     <= '0;
    end else if (clear_i) begin
      valid_3_q <= 1'b0;
      acc_q     <= '0;
    end else begin
      valid_3_q <= valid_2_q && (!wide_2 || group_end_2_q);
      if (valid_2_q && wide_2) begin
        acc_q <= group_end_2_q ? '0 : acc_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_2_q && (!wide_2 || group_end_2_q)) begin
      tx_3_q   <= tx_2_q;
      last_3_q <= last_2_q;
      tag_3_q  <= tag_2_q;
      snap_3_q <= acc_d;
      col4_3_q <= col4_d;
    end
  end

  // ===========================================================================
  // Stage 4: sub-block merge
  // ===========================================================================
  // The column sums of one 8x8 sub-block are added here, one stage after
  // their last update, so that the update and the merge do not share a cycle.
  logic                        valid_4_q;
  wv_tx_size_e                 tx_4_q;
  logic                        last_4_q;
  wv_ie_tag_t                  tag_4_q;
  hval_t       [3:0][7:0][7:0] merged_d;
  hval_t       [3:0][7:0][7:0] merge_4_q;
  hval_t       [3:0][3:0]      col4_4_q;

  always_comb begin
    for (int blk = 0; blk < 4; blk++) begin
      for (int freq = 0; freq < 8; freq++) begin
        for (int col = 0; col < 8; col++) begin
          unique case (tx_3_q)
            TX_8X8: begin
              merged_d[blk][freq][col] = (blk == 0) ? snap_3_q[0][freq][col] +
                  snap_3_q[1][freq][col] + snap_3_q[2][freq][col] + snap_3_q[3][freq][col] : '0;
            end
            TX_16X16: begin
              merged_d[blk][freq][col] = (blk < 2) ? snap_3_q[blk][freq][col] +
                  snap_3_q[blk+2][freq][col] : '0;
            end
            default: begin
              merged_d[blk][freq][col] = snap_3_q[blk][freq][col];
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_4_q <= 1'b0;
    end else if (clear_i) begin
      valid_4_q <= 1'b0;
    end else begin
      valid_4_q <= valid_3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_3_q) begin
      tx_4_q    <= tx_3_q;
      last_4_q  <= last_3_q;
      tag_4_q   <= tag_3_q;
      merge_4_q <= merged_d;
      col4_4_q  <= col4_3_q;
    end
  end

  // ===========================================================================
  // Stage 5: magnitudes and sums of four
  // ===========================================================================
  // A magnitude is taken as the value XOR its sign, and the signs are counted
  // into the same sum, so that no negation sits ahead of the adders.
  logic                                           valid_5_q;
  wv_tx_size_e                                    tx_5_q;
  logic                                           last_5_q;
  wv_ie_tag_t                                     tag_5_q;
  logic        [3:0][       7:0][1:0][PART_W-1:0] quad_d;
  logic        [3:0][       7:0][1:0][PART_W-1:0] quad_5_q;
  logic        [3:0][PART_W-1:0]                  row_sum_d;
  logic        [3:0][PART_W-1:0]                  row_sum_5_q;

  function automatic logic [PART_W-1:0] magnitude_sum4(input hval_t [3:0] values);
    logic [PART_W-1:0] sum;
    logic [       2:0] signs;
    sum   = '0;
    signs = '0;
    for (int pos = 0; pos < 4; pos++) begin
      sum   = sum + PART_W'(values[pos] ^ {H_W{values[pos][H_W-1]}});
      signs = signs + 3'(values[pos][H_W-1]);
    end
    return sum + PART_W'(signs);
  endfunction

  always_comb begin
    for (int blk = 0; blk < 4; blk++) begin
      for (int freq = 0; freq < 8; freq++) begin
        for (int half = 0; half < 2; half++) begin
          quad_d[blk][freq][half] = magnitude_sum4(merge_4_q[blk][freq][half*4+:4]);
        end
      end
    end
    for (int row = 0; row < 4; row++) begin
      row_sum_d[row] = magnitude_sum4(col4_4_q[row]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_5_q <= 1'b0;
    end else if (clear_i) begin
      valid_5_q <= 1'b0;
    end else begin
      valid_5_q <= valid_4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_4_q) begin
      tx_5_q <= tx_4_q;
      last_5_q <= last_4_q;
      tag_5_q <= tag_4_q;
      quad_5_q <= quad_d;
      row_sum_5_q <= row_sum_d;
    end
  end

  // ===========================================================================
  // Stage 6: sums of two frequencies
  // ===========================================================================
  logic                                       valid_6_q;
  wv_tx_size_e                                tx_6_q;
  logic                                       last_6_q;
  wv_ie_tag_t                                 tag_6_q;
  logic        [       3:0][3:0][BLOCK_W-1:0] pair_d;
  logic        [       3:0][3:0][BLOCK_W-1:0] pair_6_q;
  logic        [PART_W-1:0]                   sum4_d;
  logic        [PART_W-1:0]                   sum4_6_q;

  always_comb begin
    for (int blk = 0; blk < 4; blk++) begin
      for (int pair = 0; pair < 4; pair++) begin
        pair_d[blk][pair] = BLOCK_W'(quad_5_q[blk][2*pair][0]) +
            BLOCK_W'(quad_5_q[blk][2*pair][1]) + BLOCK_W'(quad_5_q[blk][2*pair+1][0]) +
            BLOCK_W'(quad_5_q[blk][2*pair+1][1]);
      end
    end
    sum4_d = row_sum_5_q[0] + row_sum_5_q[1] + row_sum_5_q[2] + row_sum_5_q[3];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_6_q <= 1'b0;
    end else if (clear_i) begin
      valid_6_q <= 1'b0;
    end else begin
      valid_6_q <= valid_5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_5_q) begin
      tx_6_q   <= tx_5_q;
      last_6_q <= last_5_q;
      tag_6_q  <= tag_5_q;
      pair_6_q <= pair_d;
      sum4_6_q <= sum4_d;
    end
  end

  // ===========================================================================
  // Stage 7: sub-block sums
  // ===========================================================================
  logic                                   valid_7_q;
  wv_tx_size_e                            tx_7_q;
  logic                                   last_7_q;
  wv_ie_tag_t                             tag_7_q;
  logic        [        3:0][BLOCK_W-1:0] block_d;
  logic        [        3:0][BLOCK_W-1:0] block_7_q;
  logic        [BLOCK_W-1:0]              satd4_7_q;

  always_comb begin
    for (int blk = 0; blk < 4; blk++) begin
      block_d[blk] = pair_6_q[blk][0] + pair_6_q[blk][1] + pair_6_q[blk][2] + pair_6_q[blk][3];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_7_q <= 1'b0;
    end else if (clear_i) begin
      valid_7_q <= 1'b0;
    end else begin
      valid_7_q <= valid_6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_6_q) begin
      tx_7_q    <= tx_6_q;
      last_7_q  <= last_6_q;
      tag_7_q   <= tag_6_q;
      block_7_q <= block_d;
      satd4_7_q <= BLOCK_W'((BLOCK_W'(sum4_6_q) + 1'b1) >> 1);
    end
  end

  // ===========================================================================
  // Stage 8: normalize and sum over the transform block
  // ===========================================================================
  logic [SATD_W-1:0] group_satd;
  logic [SATD_W-1:0] block_total_q;
  logic [SATD_W-1:0] total;

  always_comb begin
    group_satd = '0;
    for (int blk = 0; blk < 4; blk++) begin
      group_satd = group_satd + SATD_W'((SATD_W'(block_7_q[blk]) + SATD_W'(2)) >> 2);
    end
    total = (tx_7_q == TX_4X4) ? SATD_W'(satd4_7_q) : block_total_q + group_satd;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o       <= 1'b0;
      block_total_q <= '0;
    end else if (clear_i) begin
      valid_o       <= 1'b0;
      block_total_q <= '0;
    end else begin
      valid_o <= valid_7_q && last_7_q;
      if (valid_7_q) begin
        block_total_q <= last_7_q ? '0 : total;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_7_q && last_7_q) begin
      satd_o <= total;
      tag_o  <= tag_7_q;
    end
  end

endmodule : wv_ie_satd
