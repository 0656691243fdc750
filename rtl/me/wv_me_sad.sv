// =============================================================================
// wv_me_sad.sv : absolute difference array and 8x8 block sums
// =============================================================================

module wv_me_sad
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    // one reference row span and the two source rows it meets
    input  logic                                     srch_sad_valid_i,
    input  logic                                     srch_sad_coarse_i,
    input  logic        [PASS_ROW_W-1:0]             srch_sad_row_i,
    input  wv_me_pass_t                              srch_sad_pass_i,
    input  logic        [  SPAN_PIX-1:0][7:0]        srch_sad_span_i,
    input  logic        [STRIP_PIX-1:0][7:0]         srch_sad_src_a_i,
    input  logic        [STRIP_PIX-1:0][7:0]         srch_sad_src_b_i,
    // a finished row of 8x8 blocks of one offset row
    output logic                                     sad_sel_valid_o,
    output logic                                     sad_sel_coarse_o,
    output logic                                     sad_sel_group_o,
    output logic        [           2:0]             sad_sel_block_row_o,
    output wv_me_pass_t                              sad_sel_pass_o,
    output logic        [GROUPS/2-1:0][BLOCK_SAD_W-1:0] sad_sel_sad_o
);

  localparam int unsigned DIFFS = 1024;
  localparam int unsigned PAIRS = DIFFS / 2;
  localparam int unsigned PAIR_W = 9;
  localparam int unsigned GROUP_W = 11;

  // ===========================================================================
  // Stage 1: differences in pairs
  // ===========================================================================
  // In fine passes difference k belongs to lane k / 64 at column k mod 64, and
  // in coarse passes to lane k / 16 at column k mod 16. Lanes of the lower
  // half take source row A, the others row B.
  logic                         s1_valid_q;
  logic                         s1_coarse_q;
  logic        [PASS_ROW_W-1:0] s1_row_q;
  wv_me_pass_t                  s1_pass_q;
  logic        [PAIRS-1:0][PAIR_W-1:0] s1_pair_q;
  logic        [DIFFS-1:0][7:0] diff;

  for (genvar k = 0; k < DIFFS; k++) begin : g_diff
    localparam int unsigned FINE_LANE = k / 64;
    localparam int unsigned FINE_COL = k % 64;
    localparam int unsigned COARSE_LANE = k / 16;
    localparam int unsigned COARSE_COL = k % 16;
    logic [7:0] src_pix;
    logic [7:0] ref_pix;

    always_comb begin
      if (srch_sad_coarse_i) begin
        src_pix = (COARSE_LANE < COARSE_LANES) ? srch_sad_src_a_i[COARSE_COL]
                                                : srch_sad_src_b_i[COARSE_COL];
        ref_pix = srch_sad_span_i[(COARSE_LANE%COARSE_LANES)+COARSE_COL];
      end else begin
        src_pix = (FINE_LANE < FINE_LANES) ? srch_sad_src_a_i[FINE_COL] : srch_sad_src_b_i[FINE_COL];
        ref_pix = srch_sad_span_i[(FINE_LANE%FINE_LANES)+FINE_COL];
      end
    end

    assign diff[k] = (src_pix > ref_pix) ? src_pix - ref_pix : ref_pix - src_pix;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= srch_sad_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (srch_sad_valid_i) begin
      s1_coarse_q <= srch_sad_coarse_i;
      s1_row_q    <= srch_sad_row_i;
      s1_pass_q   <= srch_sad_pass_i;
      for (int pair = 0; pair < PAIRS; pair++) begin
        s1_pair_q[pair] <= PAIR_W'(diff[2*pair]) + PAIR_W'(diff[2*pair+1]);
      end
    end
  end

  // ===========================================================================
  // Stage 2: sums of eight and the block accumulators
  // ===========================================================================
  // Group g is block g mod 8 of fine lane g / 8, or half g mod 2 of coarse lane
  // g / 2. Either way it gathers eight rows of eight differences, so the block
  // rows of both kinds close every eight rows. Row B trails row A by one.
  logic [PASS_ROW_W-1:0] last_row;
  logic [PASS_ROW_W-1:0] row_b;
  logic                  take_a;
  logic                  take_b;
  logic                  first_a;
  logic                  first_b;
  logic                  close_a;
  logic                  close_b;
  logic [GROUPS-1:0][BLOCK_SAD_W-1:0] acc_q;
  logic                  ev_valid_q;
  logic                  ev_coarse_q;
  logic                  ev_group_q;
  logic [2:0]            ev_block_row_q;
  wv_me_pass_t           ev_pass_q;

  assign last_row = s1_coarse_q ? PASS_ROW_W'(15) : PASS_ROW_W'(63);
  assign row_b    = s1_row_q - 1'b1;
  assign take_a   = s1_valid_q && (s1_row_q <= last_row);
  assign take_b   = s1_valid_q && (s1_row_q != '0) && (row_b <= last_row);
  assign first_a  = (s1_row_q[2:0] == 3'd0);
  assign first_b  = (row_b[2:0] == 3'd0);
  assign close_a  = take_a && (s1_row_q[2:0] == 3'd7);
  assign close_b  = take_b && (row_b[2:0] == 3'd7);

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_W-1:0] sum;
      sum = GROUP_W'(s1_pair_q[4*group]) + GROUP_W'(s1_pair_q[4*group+1])
          + GROUP_W'(s1_pair_q[4*group+2]) + GROUP_W'(s1_pair_q[4*group+3]);
      if (group < GROUPS / 2) begin
        if (take_a) begin
          acc_q[group] <= (first_a ? '0 : acc_q[group]) + BLOCK_SAD_W'(sum);
        end
      end else begin
        if (take_b) begin
          acc_q[group] <= (first_b ? '0 : acc_q[group]) + BLOCK_SAD_W'(sum);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q     <= 1'b0;
      ev_coarse_q    <= 1'b0;
      ev_group_q     <= 1'b0;
      ev_block_row_q <= '0;
      ev_pass_q      <= '0;
    end else if (clear_i) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= close_a || close_b;
      if (close_a || close_b) begin
        ev_coarse_q    <= s1_coarse_q;
        ev_group_q     <= close_b;
        ev_block_row_q <= close_b ? row_b[5:3] : s1_row_q[5:3];
        ev_pass_q      <= s1_pass_q;
      end
    end
  end

  // The accumulators hold a closed block row for exactly one cycle, so the
  // selection copies them in the cycle of the event
  assign sad_sel_valid_o     = ev_valid_q;
  assign sad_sel_coarse_o    = ev_coarse_q;
  assign sad_sel_group_o     = ev_group_q;
  assign sad_sel_block_row_o = ev_block_row_q;
  assign sad_sel_pass_o      = ev_pass_q;
  assign sad_sel_sad_o       = ev_group_q ? acc_q[GROUPS-1:GROUPS/2] : acc_q[GROUPS/2-1:0];

endmodule : wv_me_sad
