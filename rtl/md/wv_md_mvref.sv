// =============================================================================
// wv_md_mvref.sv : reference MV list and inter contexts
// =============================================================================

module wv_md_mvref
  import wv_pkg::*;
  import wv_md_mi_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // frame
    input  logic            [  MI_ROW_W-1:0] mi_rows_i,
    input  logic            [  MI_COL_W-1:0] mi_cols_i,
    input  logic                             use_prev_mvs_i,
    // request
    input  logic                             req_valid_i,
    input  wv_md_mvref_req_t                 req_i,
    // mode-info store
    output wv_md_mi_pos_t   [  MI_READS-1:0] mi_pos_o,
    input  wv_md_mi_entry_t [  MI_READS-1:0] mi_entry_i,
    // previous frame's MV field
    output logic                             md_me_pmv_en_o,
    output logic            [           6:0] md_me_pmv_addr_o,
    /* verilator lint_off UNUSEDSIGNAL */  // reserved bytes and the high bits of each component
    input  logic            [          63:0] me_md_pmv_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // result
    output logic                             res_valid_o,
    output wv_md_mvref_res_t                 res_o
);

  localparam int unsigned CANDS = MI_CANDS + 1;  // neighbours and the previous frame
  localparam int unsigned SEQ = 2 * CANDS;  // same reference pass, then other references
  localparam int unsigned BOUND_W = 19;
  localparam int unsigned COORD_W = 12;
  localparam logic signed [MV_COMP_W-1:0] MV_ONE = 1;

  typedef logic signed [BOUND_W-1:0] bound_t;

  typedef struct packed {
    bound_t col_min;
    bound_t col_max;
    bound_t row_min;
    bound_t row_max;
  } bounds_t;

  typedef struct packed {
    logic signed [3:0] col;
    logic signed [3:0] row;
  } offset_t;

  // ===========================================================================
  // Candidate positions, (column, row) in mi units, in search order
  // ===========================================================================
  function automatic offset_t [MI_CANDS-1:0] positions(input wv_bsize_e bsize);
    offset_t [MI_CANDS-1:0] offsets;
    unique case (bsize)
      BLOCK_64X64:
      offsets = {8'sh6F, 8'sh0F, 8'shF0, 8'shFF, 8'shF4, 8'sh4F, 8'shF3, 8'sh3F};
      BLOCK_64X32:
      offsets = {8'sh2F, 8'shD0, 8'sh0D, 8'shFF, 8'shF2, 8'sh4F, 8'shF0, 8'sh0F};
      BLOCK_32X64:
      offsets = {8'shF2, 8'sh0D, 8'shD0, 8'shFF, 8'sh2F, 8'shF4, 8'sh0F, 8'shF0};
      BLOCK_32X32:
      offsets = {8'shDD, 8'shD0, 8'sh0D, 8'shFF, 8'shF2, 8'sh2F, 8'shF1, 8'sh1F};
      BLOCK_32X16:
      offsets = {8'shDD, 8'shD0, 8'sh0D, 8'shF1, 8'shFF, 8'sh2F, 8'shF0, 8'sh0F};
      BLOCK_16X32:
      offsets = {8'shDD, 8'sh0D, 8'shD0, 8'sh1F, 8'shFF, 8'shF2, 8'sh0F, 8'shF0};
      BLOCK_16X16:
      offsets = {8'shDD, 8'shD0, 8'sh0D, 8'shFF, 8'shF1, 8'sh1F, 8'shF0, 8'sh0F};
      BLOCK_16X8:
      offsets = {8'shFE, 8'shEF, 8'shE0, 8'sh0E, 8'shFF, 8'sh1F, 8'shF0, 8'sh0F};
      BLOCK_8X16:
      offsets = {8'shEF, 8'shFE, 8'sh0E, 8'shE0, 8'shFF, 8'shF1, 8'sh0F, 8'shF0};
      default:
      offsets = {8'shEE, 8'shEF, 8'shFE, 8'shE0, 8'sh0E, 8'shFF, 8'shF0, 8'sh0F};
    endcase
    return offsets;
  endfunction

  // Width and height in mi units, one below 8x8
  function automatic logic [3:0] width_mi(input wv_bsize_e bsize);
    unique case (bsize)
      BLOCK_64X64, BLOCK_64X32: return 4'd8;
      BLOCK_32X64, BLOCK_32X32, BLOCK_32X16: return 4'd4;
      BLOCK_16X32, BLOCK_16X16, BLOCK_16X8: return 4'd2;
      default: return 4'd1;
    endcase
  endfunction

  function automatic logic [3:0] height_mi(input wv_bsize_e bsize);
    unique case (bsize)
      BLOCK_64X64, BLOCK_32X64: return 4'd8;
      BLOCK_64X32, BLOCK_32X32, BLOCK_16X32: return 4'd4;
      BLOCK_32X16, BLOCK_16X16, BLOCK_8X16: return 4'd2;
      default: return 4'd1;
    endcase
  endfunction

  // ===========================================================================
  // Stage 0: positions, frame and tile edges, clamp borders
  // ===========================================================================
  offset_t [MI_READS-1:0] s0_offset;
  logic    [MI_READS-1:0] s0_inside;
  bounds_t                s0_bounds;

  logic signed [MI_READS-1:0][COORD_W-1:0] s0_frame_row;
  logic signed [MI_READS-1:0][COORD_W-1:0] s0_frame_col;

  always_comb begin
    s0_offset[MI_CANDS-1:0] = positions(req_i.bsize);
    s0_offset[MI_ABOVE]     = '{col: 4'sd0, row: -4'sd1};
    s0_offset[MI_LEFT]      = '{col: -4'sd1, row: 4'sd0};
    for (int port = 0; port < MI_READS; port++) begin
      s0_frame_row[port] = $signed({3'b000, req_i.mi_row}) + COORD_W'(s0_offset[port].row);
      s0_frame_col[port] = $signed({2'b00, req_i.mi_col}) + COORD_W'(s0_offset[port].col);
      s0_inside[port] = ($signed(s0_frame_row[port]) >= 0)
                        && ($signed(s0_frame_row[port]) < $signed({3'b000, mi_rows_i}))
                        && ($signed(s0_frame_col[port]) >= $signed({2'b00, req_i.tile_col_start}))
                        && ($signed(s0_frame_col[port]) < $signed({2'b00, mi_cols_i}));
    end
  end

  always_comb begin
    s0_bounds.col_min = -(bound_t'(128) + (bound_t'(req_i.mi_col) <<< 6));
    s0_bounds.row_min = -(bound_t'(128) + (bound_t'(req_i.mi_row) <<< 6));
    s0_bounds.col_max = bound_t'(128)
                        + ((bound_t'(mi_cols_i) - bound_t'(req_i.mi_col) - bound_t'(width_mi(req_i.bsize))) <<< 6);
    s0_bounds.row_max = bound_t'(128)
                        + ((bound_t'(mi_rows_i) - bound_t'(req_i.mi_row) - bound_t'(height_mi(req_i.bsize))) <<< 6);
  end

  // ===========================================================================
  // Stage 1: store read and previous-frame read
  // ===========================================================================
  logic                   s1_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the edges were taken from the request itself
  wv_md_mvref_req_t       s1_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  offset_t [MI_READS-1:0] s1_offset_q;
  logic    [MI_READS-1:0] s1_inside_q;
  bounds_t                s1_bounds_q;
  logic                   s1_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      s1_req_q    <= req_i;
      s1_offset_q <= s0_offset;
      s1_inside_q <= s0_inside;
      s1_bounds_q <= s0_bounds;
      s1_prev_q   <= use_prev_mvs_i;
    end
  end

  always_comb begin
    for (int port = 0; port < MI_READS; port++) begin
      mi_pos_o[port].row = $signed({1'b0, s1_req_q.mi_row[2:0]}) + s1_offset_q[port].row;
      mi_pos_o[port].col = $signed({1'b0, s1_req_q.mi_col[2:0]}) + s1_offset_q[port].col;
    end
  end

  assign md_me_pmv_en_o   = s1_valid_q && s1_prev_q;
  assign md_me_pmv_addr_o = {s1_req_q.bank, s1_req_q.mi_row[2:0], s1_req_q.mi_col[2:0]};

  // ===========================================================================
  // Stage 2: first candidate of each reference, mode and reference contexts
  // ===========================================================================
  logic                                     s2_valid_q;
  logic            [   MVREF_TAG_W-1:0]     s2_tag_q;
  wv_md_mi_entry_t [      MI_READS-1:0]     s2_entry_q;
  logic            [      MI_READS-1:0]     s2_inside_q;
  bounds_t                                  s2_bounds_q;
  logic                                     s2_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q    <= s1_req_q.tag;
      s2_entry_q  <= mi_entry_i;
      s2_inside_q <= s1_inside_q;
      s2_bounds_q <= s1_bounds_q;
      s2_prev_q   <= s1_prev_q;
    end
  end

  // Previous frame's entry: the field holds 16-bit components of vectors
  // that fit MV_COMP_W bits
  wv_ref_frame_e                 prev_ref;
  wv_mv_t                        prev_mv;
  wv_mv_t        [CANDS-1:0]     s2_mv;
  wv_ref_frame_e [CANDS-1:0]     s2_ref;
  logic          [CANDS-1:0]     s2_cand_inside;

  assign prev_ref = s2_prev_q ? wv_ref_frame_e'(me_md_pmv_data_i[33:32]) : REF_INTRA;
  assign prev_mv  = '{row: me_md_pmv_data_i[MV_COMP_W-1:0], col: me_md_pmv_data_i[16+:MV_COMP_W]};

  always_comb begin
    for (int cand = 0; cand < MI_CANDS; cand++) begin
      s2_mv[cand]          = s2_entry_q[cand].mv;
      s2_ref[cand]         = s2_entry_q[cand].ref_frame;
      s2_cand_inside[cand] = s2_inside_q[cand];
    end
    s2_mv[MI_CANDS]          = prev_mv;
    s2_ref[MI_CANDS]         = prev_ref;
    s2_cand_inside[MI_CANDS] = 1'b1;
  end

  logic   [MV_REFS-1:0][SEQ-1:0] s2_seq;
  logic   [MV_REFS-1:0][SEQ-1:0] s2_first;
  wv_mv_t [MV_REFS-1:0]          s2_mv0;

  always_comb begin
    for (int ref_idx = 0; ref_idx < MV_REFS; ref_idx++) begin
      for (int cand = 0; cand < CANDS; cand++) begin
        s2_seq[ref_idx][cand] = s2_cand_inside[cand] && (s2_ref[cand] == wv_ref_frame_e'(ref_idx + 1));
        s2_seq[ref_idx][CANDS+cand] = s2_cand_inside[cand] && (s2_ref[cand] != REF_INTRA)
                                      && (s2_ref[cand] != wv_ref_frame_e'(ref_idx + 1));
      end
      s2_first[ref_idx] = s2_seq[ref_idx] & (~s2_seq[ref_idx] + SEQ'(1));
      s2_mv0[ref_idx]   = '0;
      for (int pos = 0; pos < SEQ; pos++) begin
        if (s2_first[ref_idx][pos]) begin
          s2_mv0[ref_idx] = s2_mv[pos%CANDS];
        end
      end
    end
  end

  // Inter mode context from candidates 0 and 1
  function automatic logic [4:0] mode_count(input wv_ref_frame_e ref_frame, input wv_inter_mode_e mode);
    if (ref_frame == REF_INTRA) begin
      return 5'd9;
    end
    unique case (mode)
      IMODE_NEW:  return 5'd1;
      IMODE_ZERO: return 5'd3;
      default:    return 5'd0;
    endcase
  endfunction

  logic [4:0] s2_count;
  logic [2:0] s2_mode_ctx;

  always_comb begin
    s2_count = 5'd0;
    for (int cand = 0; cand < 2; cand++) begin
      if (s2_inside_q[cand]) begin
        s2_count = s2_count + mode_count(s2_entry_q[cand].ref_frame, s2_entry_q[cand].inter_mode);
      end
    end
    unique case (s2_count)
      5'd0:                 s2_mode_ctx = 3'd2;
      5'd1, 5'd4:           s2_mode_ctx = 3'd3;
      5'd2:                 s2_mode_ctx = 3'd4;
      5'd3:                 s2_mode_ctx = 3'd1;
      5'd6:                 s2_mode_ctx = 3'd0;
      5'd9, 5'd10, 5'd12:   s2_mode_ctx = 3'd5;
      default:              s2_mode_ctx = 3'd6;
    endcase
  end

  // single_ref contexts of nodes 0 and 1
  wv_ref_frame_e above_ref;
  wv_ref_frame_e left_ref;
  logic          have_above;
  logic          have_left;
  logic          above_inter;
  logic          left_inter;
  logic [2:0]    s2_p1_ctx;
  logic [2:0]    s2_p2_ctx;

  assign above_ref   = s2_entry_q[MI_ABOVE].ref_frame;
  assign left_ref    = s2_entry_q[MI_LEFT].ref_frame;
  assign have_above  = s2_inside_q[MI_ABOVE];
  assign have_left   = s2_inside_q[MI_LEFT];
  assign above_inter = have_above && (above_ref != REF_INTRA);
  assign left_inter  = have_left && (left_ref != REF_INTRA);

  always_comb begin
    wv_ref_frame_e edge_ref;
    edge_ref = above_inter ? above_ref : left_ref;
    if (above_inter && left_inter) begin
      s2_p1_ctx = 3'(2 * (above_ref == REF_LAST)) + 3'(2 * (left_ref == REF_LAST));
      if (above_ref == REF_LAST && left_ref == REF_LAST) begin
        s2_p2_ctx = 3'd3;
      end else if (above_ref == REF_LAST) begin
        s2_p2_ctx = (left_ref == REF_GOLDEN) ? 3'd4 : 3'd0;
      end else if (left_ref == REF_LAST) begin
        s2_p2_ctx = (above_ref == REF_GOLDEN) ? 3'd4 : 3'd0;
      end else begin
        s2_p2_ctx = 3'(2 * (above_ref == REF_GOLDEN)) + 3'(2 * (left_ref == REF_GOLDEN));
      end
    end else if (above_inter || left_inter) begin
      s2_p1_ctx = (edge_ref == REF_LAST) ? 3'd4 : 3'd0;
      // With both neighbours present the intra one pulls a LAST edge to 3
      if (edge_ref == REF_LAST) begin
        s2_p2_ctx = (have_above && have_left) ? 3'd3 : 3'd2;
      end else begin
        s2_p2_ctx = (edge_ref == REF_GOLDEN) ? 3'd4 : 3'd0;
      end
    end else begin
      s2_p1_ctx = 3'd2;
      s2_p2_ctx = 3'd2;
    end
  end

  // ===========================================================================
  // Stage 3: second candidate
  // ===========================================================================
  logic                                 s3_valid_q;
  logic   [   MVREF_TAG_W-1:0]          s3_tag_q;
  bounds_t                              s3_bounds_q;
  wv_mv_t [         CANDS-1:0]          s3_mv_q;
  logic   [       MV_REFS-1:0][SEQ-1:0] s3_seq_q;
  wv_mv_t [       MV_REFS-1:0]          s3_mv0_q;
  logic   [               2:0]          s3_mode_ctx_q;
  logic   [               2:0]          s3_p1_ctx_q;
  logic   [               2:0]          s3_p2_ctx_q;
  logic                                 s3_above_inter_q;
  logic                                 s3_left_inter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_tag_q         <= s2_tag_q;
      s3_bounds_q      <= s2_bounds_q;
      s3_mv_q          <= s2_mv;
      s3_seq_q         <= s2_seq;
      s3_mv0_q         <= s2_mv0;
      s3_mode_ctx_q    <= s2_mode_ctx;
      s3_p1_ctx_q      <= s2_p1_ctx;
      s3_p2_ctx_q      <= s2_p2_ctx;
      s3_above_inter_q <= above_inter;
      s3_left_inter_q  <= left_inter;
    end
  end

  // Candidates before the first are absent and the first equals itself, so
  // the earliest candidate that differs from it is entry 1 without a mask
  logic   [MV_REFS-1:0]          s3_found0;
  logic   [MV_REFS-1:0]          s3_found1;
  logic   [MV_REFS-1:0][SEQ-1:0] s3_other;
  logic   [MV_REFS-1:0][SEQ-1:0] s3_second;
  wv_mv_t [MV_REFS-1:0]          s3_mv1;

  logic [MV_REFS-1:0][CANDS-1:0] s3_differs;

  always_comb begin
    for (int ref_idx = 0; ref_idx < MV_REFS; ref_idx++) begin
      for (int cand = 0; cand < CANDS; cand++) begin
        s3_differs[ref_idx][cand] = (s3_mv_q[cand] != s3_mv0_q[ref_idx]);
      end
      s3_found0[ref_idx] = |s3_seq_q[ref_idx];
      s3_other[ref_idx]  = s3_seq_q[ref_idx] & {s3_differs[ref_idx], s3_differs[ref_idx]};
      s3_second[ref_idx] = s3_other[ref_idx] & (~s3_other[ref_idx] + SEQ'(1));
      s3_found1[ref_idx] = |s3_other[ref_idx];
      s3_mv1[ref_idx]    = '0;
      for (int pos = 0; pos < SEQ; pos++) begin
        if (s3_second[ref_idx][pos]) begin
          s3_mv1[ref_idx] = s3_mv_q[pos%CANDS];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 4: clamp to the block's borders and lower to quarter pel
  // ===========================================================================
  logic                                 s4_valid_q;
  logic   [   MVREF_TAG_W-1:0]          s4_tag_q;
  bounds_t                              s4_bounds_q;
  wv_mv_t [       MV_REFS-1:0]          s4_mv0_q;
  wv_mv_t [       MV_REFS-1:0]          s4_mv1_q;
  logic   [               2:0]          s4_mode_ctx_q;
  logic   [               2:0]          s4_p1_ctx_q;
  logic   [               2:0]          s4_p2_ctx_q;
  logic                                 s4_above_inter_q;
  logic                                 s4_left_inter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_tag_q         <= s3_tag_q;
      s4_bounds_q      <= s3_bounds_q;
      for (int ref_idx = 0; ref_idx < MV_REFS; ref_idx++) begin
        s4_mv0_q[ref_idx] <= s3_found0[ref_idx] ? s3_mv0_q[ref_idx] : '0;
        s4_mv1_q[ref_idx] <= s3_found1[ref_idx] ? s3_mv1[ref_idx] : '0;
      end
      s4_mode_ctx_q    <= s3_mode_ctx_q;
      s4_p1_ctx_q      <= s3_p1_ctx_q;
      s4_p2_ctx_q      <= s3_p2_ctx_q;
      s4_above_inter_q <= s3_above_inter_q;
      s4_left_inter_q  <= s3_left_inter_q;
    end
  end

  // The borders are even, so an odd component is lowered only when it is
  // not clamped, and the lowering can run beside the compare
  function automatic logic signed [MV_COMP_W-1:0] fit(input logic signed [MV_COMP_W-1:0] value,
                                                      input bound_t low, input bound_t high);
    bound_t wide;
    wide = bound_t'(value);
    if (wide < low) begin
      return MV_COMP_W'(low);
    end
    if (wide > high) begin
      return MV_COMP_W'(high);
    end
    if (value[0]) begin
      return value[MV_COMP_W-1] ? value + MV_ONE : value - MV_ONE;
    end
    return value;
  endfunction

  function automatic wv_mv_t fit_mv(input wv_mv_t mv, input bounds_t bounds);
    wv_mv_t result;
    result.row = fit(mv.row, bounds.row_min, bounds.row_max);
    result.col = fit(mv.col, bounds.col_min, bounds.col_max);
    return result;
  endfunction

  // ===========================================================================
  // Result
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= 1'b0;
    end else begin
      res_valid_o <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      res_o.tag <= s4_tag_q;
      for (int ref_idx = 0; ref_idx < MV_REFS; ref_idx++) begin
        res_o.nearest_mv[ref_idx] <= fit_mv(s4_mv0_q[ref_idx], s4_bounds_q);
        res_o.best_mv[ref_idx] <= fit_mv(s4_mv0_q[ref_idx], s4_bounds_q);
        res_o.near_mv[ref_idx] <= fit_mv(s4_mv1_q[ref_idx], s4_bounds_q);
      end
      res_o.mode_ctx    <= s4_mode_ctx_q;
      res_o.ref_p1_ctx  <= s4_p1_ctx_q;
      res_o.ref_p2_ctx  <= s4_p2_ctx_q;
      res_o.above_inter <= s4_above_inter_q;
      res_o.left_inter  <= s4_left_inter_q;
    end
  end

endmodule : wv_md_mvref
