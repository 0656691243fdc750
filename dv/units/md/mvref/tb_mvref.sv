// =============================================================================
// tb_mvref.sv : mode-info store and MV reference list testbench
// =============================================================================

module tb_mvref;
  import wv_pkg::*;
  import wv_md_pkg::*;
  import wv_md_mi_pkg::*;

  // ===========================================================================
  // Model
  // ===========================================================================
  import "DPI-C" function void wv_model_mvref_frame(
    input int mi_rows,
    input int mi_cols,
    input int use_prev_mvs
  );
  import "DPI-C" function int wv_model_mvref_set_mi(
    input int mi_row,
    input int mi_col,
    input int ref_frame,
    input int inter_mode,
    input int mv_row,
    input int mv_col
  );
  import "DPI-C" function int wv_model_mvref_set_prev(
    input int mi_row,
    input int mi_col,
    input int ref_frame,
    input int mv_row,
    input int mv_col
  );
  import "DPI-C" function int wv_model_mvref_list(
    input  int tile_start,
    input  int tile_end,
    input  int mi_row,
    input  int mi_col,
    input  int width,
    input  int height,
    input  int ref_frame,
    output int nearest_row,
    output int nearest_col,
    output int near_row,
    output int near_col,
    output int mode_ctx
  );
  import "DPI-C" function int wv_model_mvref_ref_ctx(
    input  int tile_start,
    input  int mi_row,
    input  int mi_col,
    output int p1_ctx,
    output int p2_ctx
  );

  localparam int MAX_MI_ROWS = 64;
  localparam int MAX_MI_COLS = 512;
  localparam longint WATCHDOG_CYCLES = 64'd20_000_000;

  localparam int TILE_LOG2_MAX = 3;

  localparam int OPT_NONE = 0;
  localparam int OPT_HORZ = 1;
  localparam int OPT_VERT = 2;
  localparam int OPT_SPLIT = 3;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycles = 0;
  int     errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at %0d cycles", cycles);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic                            stop;
  logic                            intra_load;
  logic                            sb_start;
  logic             [SB_COL_W-1:0] sb_col;
  logic                            have_top;
  logic                            have_left;
  logic                            sb_end;
  logic                            mi_ready;
  wv_md_copy_t                     copy;
  logic                            mi_write;
  wv_md_shape_t                    mi_write_shape;
  wv_md_mi_entry_t                 mi_write_entry;
  wv_md_mi_pos_t    [MI_READS-1:0] mi_pos;
  wv_md_mi_entry_t  [MI_READS-1:0] mi_entry;

  logic             [MI_ROW_W-1:0] mi_rows;
  logic             [MI_COL_W-1:0] mi_cols;
  logic                            use_prev;
  logic                            req_valid;
  wv_md_mvref_req_t                req;
  logic                            pmv_en;
  logic             [         6:0] pmv_addr;
  logic             [        63:0] pmv_data;
  logic                            res_valid;
  wv_md_mvref_res_t                res;

  wv_md_mi u_mi (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stop_i       (stop),
      .sb_start_i   (sb_start),
      .sb_col_i     (sb_col),
      .have_top_i   (have_top),
      .have_left_i  (have_left),
      .sb_end_i     (sb_end),
      .ready_o      (mi_ready),
      .copy_i       (copy),
      .intra_load_i (intra_load),
      .write_i      (mi_write),
      .write_shape_i(mi_write_shape),
      .write_entry_i(mi_write_entry),
      .read_pos_i   (mi_pos),
      .read_entry_o (mi_entry)
  );

  wv_md_mvref u_mvref (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .stop_i          (stop),
      .mi_rows_i       (mi_rows),
      .mi_cols_i       (mi_cols),
      .use_prev_mvs_i  (use_prev),
      .req_valid_i     (req_valid),
      .req_i           (req),
      .mi_pos_o        (mi_pos),
      .mi_entry_i      (mi_entry),
      .md_me_pmv_en_o  (pmv_en),
      .md_me_pmv_addr_o(pmv_addr),
      .me_md_pmv_data_i(pmv_data),
      .res_valid_o     (res_valid),
      .res_o           (res)
  );

  // ===========================================================================
  // Previous frame's field, two banks as motion estimation hands them over
  // ===========================================================================
  logic [63:0] pmv_store[2][64];

  always @(posedge clk) begin
    if (pmv_en) begin
      pmv_data <= pmv_store[pmv_addr[6]][pmv_addr[5:0]];
    end else begin
      pmv_data <= 64'hDEAD_BEEF_DEAD_BEEF;
    end
  end

  // ===========================================================================
  // Frame state seen by the decoder
  // ===========================================================================
  wv_md_mi_entry_t cur              [MAX_MI_ROWS][MAX_MI_COLS];
  wv_md_mi_entry_t prev_field       [MAX_MI_ROWS][MAX_MI_COLS];

  int              frame_rows;
  int              frame_cols;
  int              intra_percent;
  int              frame_prev;
  int              tile_start;
  int              tile_end;
  int              sb_row;
  int              sb_column;
  int              sb_count;
  int              stop_sb = -1;
  int              stops_seen = 0;
  bit              frame_stopped;
  bit              stop_test;
  bit              big_blocks;
  bit              few_mvs;
  int              fixed_intra = -1;
  int              frame_index = 0;
  int              bank;
  bit              review;

  // Decisions of the search walk, by level and node origin in the SB
  int              decision_option  [int];
  wv_md_mi_entry_t decision_entry   [int]        [          2];

  function automatic int node_key(int level, int row, int col);
    return (level << 6) | (row << 3) | col;
  endfunction

  function automatic int size_log(int units4);
    int result;
    result = 0;
    while ((1 << result) < units4) result++;
    return result;
  endfunction

  function automatic wv_bsize_e bsize_of(int width, int height);
    unique case ({
      width, height
    })
      {32'd64, 32'd64} : return BLOCK_64X64;
      {32'd64, 32'd32} : return BLOCK_64X32;
      {32'd32, 32'd64} : return BLOCK_32X64;
      {32'd32, 32'd32} : return BLOCK_32X32;
      {32'd32, 32'd16} : return BLOCK_32X16;
      {32'd16, 32'd32} : return BLOCK_16X32;
      {32'd16, 32'd16} : return BLOCK_16X16;
      {32'd16, 32'd8} :  return BLOCK_16X8;
      {32'd8, 32'd16} :  return BLOCK_8X16;
      {32'd8, 32'd8} :   return BLOCK_8X8;
      {32'd8, 32'd4} :   return BLOCK_8X4;
      {32'd4, 32'd8} :   return BLOCK_4X8;
      default:           return BLOCK_4X4;
    endcase
  endfunction

  function automatic void model_set(int row, int col, wv_md_mi_entry_t entry);
    if (row < frame_rows && col < frame_cols) begin
      cur[row][col] = entry;
      void'(wv_model_mvref_set_mi(
          row, col, int'(entry.ref_frame), int'(entry.inter_mode), int'(entry.mv.row), int'(entry.mv.col)
      ));
    end
  endfunction

  // ===========================================================================
  // Stimulus values
  // ===========================================================================
  function automatic logic signed [MV_COMP_W-1:0] random_component();
    int pick;
    int value;
    pick = $urandom_range(99);
    if (pick < 50) value = 2 * ($signed($urandom_range(64)) - 32);
    else if (pick < 65) value = $signed($urandom_range(128)) - 64;
    else if (pick < 85) value = 2 * ($signed($urandom_range(8190)) - 4095);
    else value = $signed($urandom_range(16382)) - 8191;
    return MV_COMP_W'(value);
  endfunction

  function automatic wv_md_mi_entry_t random_entry(int row, int col);
    wv_md_mi_entry_t entry;
    int              pick;
    entry = '0;
    if ($urandom_range(99) < intra_percent) return entry;
    pick = $urandom_range(99);
    entry.ref_frame = wv_ref_frame_e'($urandom_range(3, 1));
    entry.inter_mode = wv_inter_mode_e'($urandom_range(3));
    if (entry.inter_mode == IMODE_ZERO) return entry;

    // Three vectors only, so that a list looks far for its second entry
    if (few_mvs) begin
      unique case ($urandom_range(
          2
      ))
        0: entry.mv = '{row: 14'sd8, col: -14'sd8};
        1: entry.mv = '{row: -14'sd16, col: 14'sd24};
        default: entry.mv = '{row: 14'sd40, col: 14'sd0};
      endcase
      return entry;
    end

    // Reuse a decided neighbour's vector often, so that lists meet duplicates
    if (pick < 60 && row > 0 && col > 0) begin
      entry.mv = cur[row-$urandom_range(1)][col-$urandom_range(1)].mv;
    end else begin
      entry.mv.row = random_component();
      entry.mv.col = random_component();
    end
    return entry;
  endfunction

  // ===========================================================================
  // Expected results
  // ===========================================================================
  typedef struct {
    int        tag;
    int        mi_row;
    int        mi_col;
    wv_bsize_e bsize;
    int        nearest_row[3];
    int        nearest_col[3];
    int        near_row[3];
    int        near_col[3];
    int        mode_ctx;
    int        p1_ctx;
    int        p2_ctx;
    bit        above_inter;
    bit        left_inter;
  } expect_t;

  expect_t expected          [$];
  int      lists_checked = 0;
  int      found_count       [3];
  int      review_seen = 0;

  function automatic expect_t model_expect(int row, int col, int width, int height, int tag);
    expect_t e;
    int      found;
    int      ctx;
    e.tag    = tag;
    e.mi_row = row;
    e.mi_col = col;
    e.bsize  = bsize_of(width, height);
    for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
      found = wv_model_mvref_list(
          tile_start,
          tile_end,
          row,
          col,
          width,
          height,
          ref_idx + 1,
          e.nearest_row[ref_idx],
          e.nearest_col[ref_idx],
          e.near_row[ref_idx],
          e.near_col[ref_idx],
          ctx
      );
      if (found < 0) begin
        $display("ERROR: model refused the list at (%0d,%0d) %0dx%0d", row, col, width, height);
        errors++;
        found = 0;
      end
      found_count[found]++;
      if (ref_idx == 0) e.mode_ctx = ctx;
      else if (ctx != e.mode_ctx) begin
        $display("ERROR: model mode context differs between references at (%0d,%0d)", row, col);
        errors++;
      end
    end
    if (wv_model_mvref_ref_ctx(tile_start, row, col, e.p1_ctx, e.p2_ctx) != 0) begin
      $display("ERROR: model refused the reference contexts at (%0d,%0d)", row, col);
      errors++;
    end

    // The neighbour flags are not part of the model's interface
    e.above_inter = (row > 0) && (cur[row-1][col].ref_frame != REF_INTRA);
    e.left_inter  = (col > tile_start) && (cur[row][col-1].ref_frame != REF_INTRA);
    return e;
  endfunction

  function automatic bit mv_matches(wv_mv_t mv, int row, int col);
    return int'(mv.row) === row && int'(mv.col) === col;
  endfunction

  // Clamps met on the way, read inside the list as a measure of the stimulus
  int clamps_seen = 0;

  always @(posedge clk) begin
    if (rst_n && u_mvref.s4_valid_q) begin
      for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
        if (int'(u_mvref.s4_mv0_q[ref_idx].row) < int'(u_mvref.s4_bounds_q.row_min)
            || int'(u_mvref.s4_mv0_q[ref_idx].row) > int'(u_mvref.s4_bounds_q.row_max)
            || int'(u_mvref.s4_mv0_q[ref_idx].col) < int'(u_mvref.s4_bounds_q.col_min)
            || int'(u_mvref.s4_mv0_q[ref_idx].col) > int'(u_mvref.s4_bounds_q.col_max)) begin
          clamps_seen++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      expect_t e;
      bit      bad;
      if (expected.size() == 0) begin
        $display("ERROR: result with no request in flight");
        errors++;
      end else begin
        e   = expected.pop_front();
        bad = 0;
        if ($isunknown(res) || int'(res.tag) !== e.tag) bad = 1;
        for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
          if (!mv_matches(res.nearest_mv[ref_idx], e.nearest_row[ref_idx], e.nearest_col[ref_idx])) bad = 1;
          if (!mv_matches(res.best_mv[ref_idx], e.nearest_row[ref_idx], e.nearest_col[ref_idx])) bad = 1;
          if (!mv_matches(res.near_mv[ref_idx], e.near_row[ref_idx], e.near_col[ref_idx])) bad = 1;
        end
        if (int'(res.mode_ctx) !== e.mode_ctx || int'(res.ref_p1_ctx) !== e.p1_ctx
            || int'(res.ref_p2_ctx) !== e.p2_ctx || res.above_inter !== e.above_inter
            || res.left_inter !== e.left_inter) begin
          bad = 1;
        end
        lists_checked++;
        if (bad) begin
          errors++;
          if (errors <= 20) begin
            $display("ERROR: list at mi (%0d,%0d) %s tag %0d", e.mi_row, e.mi_col, e.bsize.name(), e.tag);
            for (int ref_idx = 0; ref_idx < 3; ref_idx++) begin
              $display("  ref %0d nearest (%0d,%0d) expected (%0d,%0d), near (%0d,%0d) expected (%0d,%0d)",
                       ref_idx + 1, res.nearest_mv[ref_idx].row, res.nearest_mv[ref_idx].col, e.nearest_row[ref_idx],
                       e.nearest_col[ref_idx], res.near_mv[ref_idx].row, res.near_mv[ref_idx].col, e.near_row[ref_idx],
                       e.near_col[ref_idx]);
            end
            $display("  mode_ctx %0d/%0d p1 %0d/%0d p2 %0d/%0d above %0d/%0d left %0d/%0d tag %0d", res.mode_ctx,
                     e.mode_ctx, res.ref_p1_ctx, e.p1_ctx, res.ref_p2_ctx, e.p2_ctx, res.above_inter, e.above_inter,
                     res.left_inter, e.left_inter, res.tag);
          end
        end
      end
    end
  end

  // The review block must take its LAST NEARESTMV from mi row 5 on the model
  function automatic void check_review(expect_t e);
    if (e.nearest_row[0] != 24 || e.nearest_col[0] != -40) begin
      $display("ERROR: review case not set up, the model gives LAST nearest (%0d,%0d)", e.nearest_row[0],
               e.nearest_col[0]);
      errors++;
    end
    review_seen++;
  endfunction

  // ===========================================================================
  // Drive
  // ===========================================================================
  bit              pend_write = 0;
  wv_md_shape_t    pend_shape;
  wv_md_mi_entry_t pend_entry;
  int              tag_count = 0;

  task automatic idle_inputs();
    intra_load = 1'b0;
    sb_start   = 1'b0;
    sb_end     = 1'b0;
    copy       = '0;
    mi_write   = 1'b0;
    req_valid  = 1'b0;
  endtask

  // One cycle, carrying the pending write when asked. Inputs change at the
  // falling edge with blocking assignments, because simulators differ in how
  // they order nonblocking assignments made inside tasks that wait.
  task automatic cycle(bit with_write);
    if (with_write && pend_write) begin
      mi_write       = 1'b1;
      mi_write_shape = pend_shape;
      mi_write_entry = pend_entry;
      pend_write     = 0;
    end
    @(posedge clk);
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic flush();
    if (pend_write) cycle(1);
  endtask

  task automatic copy_op(int level, int row, int col, bit start_save, bit start_load, bit best_save, bit best_load);
    flush();
    // Field by field, so that fields added to the copy type stay 0
    copy            = '0;
    copy.start_save = start_save;
    copy.start_load = start_load;
    copy.best_save  = best_save;
    copy.best_load  = best_load;
    copy.level      = 2'(level);
    copy.row        = 3'(row);
    copy.col        = 3'(col);
    cycle(0);
  endtask

  // A list request, then the block's write. The request may share its cycle
  // with the previous block's write, and its repeats fill the pipeline.
  task automatic do_block(int row, int col, int width, int height, wv_md_mi_entry_t entry);
    int frame_row;
    int frame_col;
    int repeats;
    frame_row = sb_row * 8 + row;
    frame_col = sb_column * 8 + col;
    if (frame_row >= frame_rows || frame_col >= frame_cols) return;

    if (width >= 8 && height >= 8) begin
      if ($urandom_range(3) == 0) flush();
      repeats = ($urandom_range(7) == 0) ? $urandom_range(5, 1) : 0;
      for (int copy_idx = 0; copy_idx <= repeats; copy_idx++) begin
        expected.push_back(model_expect(frame_row, frame_col, width, height, tag_count));
        if (review && frame_row == 8 && frame_col == 16 && width == 32 && height == 32) begin
          check_review(expected[expected.size()-1]);
        end
        req_valid = 1'b1;
        req = '{
            tag: MVREF_TAG_W'(tag_count),
            bank: 1'(bank),
            tile_col_start: MI_COL_W'(tile_start),
            bsize: bsize_of(width, height),
            mi_col: MI_COL_W'(frame_col),
            mi_row: MI_ROW_W'(frame_row)
        };
        tag_count = (tag_count + 1) % (1 << MVREF_TAG_W);
        cycle(1);
      end
    end
    flush();

    // Write
    if (width < 8 || height < 8) entry = '0;
    for (int unit_row = 0; unit_row < (height + 7) / 8; unit_row++) begin
      for (int unit_col = 0; unit_col < (width + 7) / 8; unit_col++) begin
        model_set(frame_row + unit_row, frame_col + unit_col, entry);
      end
    end
    pend_write = 1;
    pend_shape = '{
        row: 3'(row),
        col: 3'(col),
        width_log: 3'(size_log(width / 4)),
        height_log: 3'(size_log(height / 4))
    };
    pend_entry = entry;
    if ($urandom_range(1) == 0) flush();
  endtask

  // ===========================================================================
  // Search walk
  // ===========================================================================
  function automatic bit unit_inside(int row, int col);
    return (sb_row * 8 + row < frame_rows) && (sb_column * 8 + col < frame_cols);
  endfunction

  task automatic save_square(int row, int col, int span, output wv_md_mi_entry_t square[8][8]);
    for (int y = 0; y < span; y++) begin
      for (int x = 0; x < span; x++) begin
        square[y][x] = cur[sb_row*8+row+y][sb_column*8+col+x];
      end
    end
  endtask

  task automatic load_square(int row, int col, int span, input wv_md_mi_entry_t square[8][8]);
    for (int y = 0; y < span; y++) begin
      for (int x = 0; x < span; x++) begin
        model_set(sb_row * 8 + row + y, sb_column * 8 + col + x, square[y][x]);
      end
    end
  endtask

  // Review case: one inter unit at mi (5,16), every other block intra, and
  // SB (1,2) split so that its first 32x32 block asks for the list
  function automatic wv_md_mi_entry_t pick_entry(int row, int col);
    wv_md_mi_entry_t entry;
    if (!review) return random_entry(sb_row * 8 + row, sb_column * 8 + col);
    entry = '0;
    if (sb_row * 8 + row == 5 && sb_column * 8 + col == 16) begin
      entry.ref_frame  = REF_LAST;
      entry.inter_mode = IMODE_NEW;
      entry.mv         = '{row: 14'sd24, col: -14'sd40};
    end
    return entry;
  endfunction

  task automatic pick_options(int level, int row, int col, output int options[$]);
    int span;
    int half;
    bit has_rows;
    bit has_cols;
    int pool[$];
    span     = 8 >> level;
    half     = span / 2;
    has_rows = (level == 3) || unit_inside(row + half, 0);
    has_cols = (level == 3) || unit_inside(0, col + half);
    options  = {};
    if (review) begin
      if (sb_row == 0 && sb_column == 2) options = {(level < 3) ? OPT_SPLIT : OPT_NONE};
      else if (sb_row == 1 && sb_column == 2 && level == 0) options = {OPT_SPLIT};
      else if (has_rows && has_cols) options = {OPT_NONE};
      else options = {OPT_SPLIT};
      return;
    end
    if (has_rows && has_cols) pool = {OPT_NONE, OPT_HORZ, OPT_VERT, OPT_SPLIT};
    else if (has_cols) pool = {OPT_HORZ, OPT_SPLIT};
    else if (has_rows) pool = {OPT_VERT, OPT_SPLIT};
    else pool = {OPT_SPLIT};

    // A random order of a random subset, keeping SPLIT when it is the only way
    for (int idx = pool.size() - 1; idx > 0; idx--) begin
      int other;
      int held;
      other = $urandom_range(idx);
      held = pool[idx];
      pool[idx] = pool[other];
      pool[other] = held;
    end
    foreach (pool[idx]) begin
      if (pool.size() == 1 || $urandom_range(3) != 0 || options.size() == 0 && idx == pool.size() - 1)
        options.push_back(pool[idx]);
    end

    // Large blocks ask for most of the lists when they are always tried
    if (big_blocks && level < 2 && has_rows && has_cols && !(OPT_NONE inside {options})) begin
      options.push_back(OPT_NONE);
    end
  endtask

  // An 8x8 node whose sub-8x8 options run in lanes of their own: only NONE
  // writes, and a sub-8x8 winner is loaded as an intra unit at the end
  task automatic lane_node(int row, int col, output longint cost);
    int              options     [$];
    int              winner;
    longint          best_cost;
    longint          option_cost;
    wv_md_mi_entry_t entries     [2];
    int              key;

    key = node_key(3, row, col);
    pick_options(3, row, col, options);
    copy_op(3, row, col, 1, 0, 0, 0);
    best_cost = 64'h7FFF_FFFF_FFFF_FFFF;
    winner    = -1;
    foreach (options[idx]) begin
      option_cost = $urandom_range(1000);
      entries[0]  = pick_entry(row, col);
      entries[1]  = entries[0];
      if (options[idx] == OPT_NONE) do_block(row, col, 8, 8, entries[0]);
      if (option_cost < best_cost) begin
        best_cost = option_cost;
        winner    = options[idx];
        decision_option[key] = winner;
        decision_entry[key]  = entries;
      end
    end
    if (winner != OPT_NONE) begin
      model_set(sb_row * 8 + row, sb_column * 8 + col, '0);
      flush();
      intra_load = 1'b1;
      copy       = '0;
      copy.level = 2'd3;
      copy.row   = 3'(row);
      copy.col   = 3'(col);
      cycle(0);
    end
    cost = best_cost;
  endtask

  // Blocks of an option that does not recurse, sub-8x8 shapes at 8x8
  task automatic option_blocks(int level, int row, int col, int option, wv_md_mi_entry_t entries[2]);
    int span;
    int half;
    span = 8 >> level;
    half = span / 2;
    unique case (option)
      OPT_NONE: do_block(row, col, 8 * span, 8 * span, entries[0]);
      OPT_HORZ: begin
        if (level == 3) begin
          do_block(row, col, 8, 4, entries[0]);
        end else begin
          do_block(row, col, 8 * span, 4 * span, entries[0]);
          do_block(row + half, col, 8 * span, 4 * span, entries[1]);
        end
      end
      OPT_VERT: begin
        if (level == 3) begin
          do_block(row, col, 4, 8, entries[0]);
        end else begin
          do_block(row, col, 4 * span, 8 * span, entries[0]);
          do_block(row, col + half, 4 * span, 8 * span, entries[1]);
        end
      end
      default: do_block(row, col, 4, 4, entries[0]);
    endcase
  endtask

  task automatic search_node(int level, int row, int col, output longint cost);
    int              span;
    int              half;
    int              options     [$];
    int              winner;
    longint          best_cost;
    longint          option_cost;
    longint          child_cost;
    wv_md_mi_entry_t start_copy  [8] [8];
    wv_md_mi_entry_t best_copy   [8] [8];
    wv_md_mi_entry_t entries     [2];
    int              key;

    cost = 0;
    if (!unit_inside(row, col)) return;
    if (level == 3 && !review && $urandom_range(1) == 0) begin
      lane_node(row, col, cost);
      return;
    end
    span = 8 >> level;
    half = span / 2;
    key  = node_key(level, row, col);
    pick_options(level, row, col, options);
    save_square(row, col, span, start_copy);
    copy_op(level, row, col, 1, 0, 0, 0);
    best_cost = 64'h7FFF_FFFF_FFFF_FFFF;
    winner    = -1;

    foreach (options[idx]) begin
      if (idx > 0) begin
        load_square(row, col, span, start_copy);
        copy_op(level, row, col, 0, 1, 0, 0);
      end

      option_cost = $urandom_range(1000);
      entries[0]  = pick_entry(row, col);
      entries[1]  = pick_entry(row, col);
      if (options[idx] == OPT_NONE || options[idx] == OPT_HORZ || options[idx] == OPT_VERT
          || level == 3) begin
        option_blocks(level, row, col, options[idx], entries);
      end else begin
        // Scaled to the range of a leaf option, so that every depth wins at times
        option_cost = 0;
        for (int child = 0; child < 4; child++) begin
          search_node(level + 1, row + half * (child / 2), col + half * (child % 2), child_cost);
          option_cost += child_cost;
        end
        option_cost = option_cost / 4;
      end

      if (option_cost < best_cost) begin
        best_cost = option_cost;
        winner    = options[idx];
        decision_option[key] = winner;
        decision_entry[key]  = entries;
        save_square(row, col, span, best_copy);
        copy_op(level, row, col, 0, 0, 1, 0);
      end
    end

    if (winner != options[options.size()-1]) begin
      load_square(row, col, span, best_copy);
      copy_op(level, row, col, 0, 0, 0, 1);
    end
    cost = best_cost;
  endtask

  task automatic code_node(int level, int row, int col);
    int              span;
    int              half;
    int              key;
    wv_md_mi_entry_t entries[2];
    if (!unit_inside(row, col)) return;
    span    = 8 >> level;
    half    = span / 2;
    key     = node_key(level, row, col);
    entries = decision_entry[key];
    if (decision_option[key] == OPT_NONE || decision_option[key] == OPT_HORZ
        || decision_option[key] == OPT_VERT || level == 3) begin
      option_blocks(level, row, col, decision_option[key], entries);
    end else begin
      for (int child = 0; child < 4; child++) begin
        code_node(level + 1, row + half * (child / 2), col + half * (child % 2));
      end
    end
  endtask

  // ===========================================================================
  // SBs and frames
  // ===========================================================================
  task automatic wait_ready();
    int guard;
    guard = 0;
    while (!mi_ready) begin
      @(negedge clk);
      guard++;
      if (guard > 100) begin
        $display("ERROR: store not ready 100 cycles after an SB start");
        errors++;
        break;
      end
    end
  endtask

  task automatic run_sb(int tile_first_sb);
    wv_md_mi_entry_t sb_start_copy[8][8];
    longint          cost;

    // Previous frame's field of the SB
    bank = 1 - bank;
    for (int unit = 0; unit < 64; unit++) begin
      int row;
      int col;
      row = sb_row * 8 + unit / 8;
      col = sb_column * 8 + unit % 8;
      pmv_store[bank][unit] = '0;
      if (row < frame_rows && col < frame_cols && frame_prev != 0) begin
        pmv_store[bank][unit][15:0]  = 16'($signed(prev_field[row][col].mv.row));
        pmv_store[bank][unit][31:16] = 16'($signed(prev_field[row][col].mv.col));
        pmv_store[bank][unit][39:32] = 8'(prev_field[row][col].ref_frame);
      end
    end

    flush();
    sb_start  = 1'b1;
    sb_col    = SB_COL_W'(sb_column);
    have_top  = (sb_row > 0);
    have_left = (sb_column > tile_first_sb);
    cycle(0);
    wait_ready();

    // Search walk, then the coding walk from the SB's start
    decision_option.delete();
    decision_entry.delete();
    save_square(0, 0, 8, sb_start_copy);
    search_node(0, 0, 0, cost);
    load_square(0, 0, 8, sb_start_copy);
    code_node(0, 0, 0);

    // Results drain before the end writes
    flush();
    if (sb_count == stop_sb) begin
      stop_in_flight();
    end else begin
      repeat (8) cycle(0);
      sb_end = 1'b1;
      cycle(0);
    end
    sb_count++;
  endtask

  // Two lists in flight, the end writes running and a start held when the
  // stop comes: nothing may come out, and the store is ready at once
  task automatic stop_in_flight();
    for (int idx = 0; idx < 2; idx++) begin
      req_valid = 1'b1;
      req = '{
          tag: MVREF_TAG_W'(tag_count),
          bank: 1'(bank),
          tile_col_start: MI_COL_W'(tile_start),
          bsize: BLOCK_8X8,
          mi_col: MI_COL_W'(sb_column * 8),
          mi_row: MI_ROW_W'(sb_row * 8)
      };
      cycle(0);
    end
    sb_end = 1'b1;
    cycle(0);
    sb_start = 1'b1;
    sb_col   = SB_COL_W'(sb_column);
    cycle(0);
    stop = 1'b1;
    cycle(0);
    stop = 1'b0;
    if (!mi_ready) begin
      $display("ERROR: store not ready after the stop");
      errors++;
    end
    repeat (10) cycle(0);
    frame_stopped = 1;
    stops_seen++;
  endtask

  task automatic run_frame(int width, int height, int tile_log2, bit prev_on, bit raster);
    int sb_cols;
    int sb_rows;
    int tiles;
    int tile_sb [9];

    frame_cols    = (width + 7) / 8;
    frame_rows    = (height + 7) / 8;
    frame_prev    = prev_on;

    // Many intra neighbours push the list out to its later positions
    intra_percent = review ? 0 : (fixed_intra >= 0) ? fixed_intra : 15 + 25 * $urandom_range(3);
    sb_cols       = (frame_cols + 7) / 8;
    sb_rows       = (frame_rows + 7) / 8;
    tiles         = 1 << tile_log2;
    for (int tile = 0; tile <= tiles; tile++) begin
      tile_sb[tile] = (tile * sb_cols) >> tile_log2;
    end
    $display("frame %0dx%0d mi %0dx%0d tiles %0d prev %0d intra %0d%% %s order", width, height, frame_cols, frame_rows,
             tiles, prev_on, intra_percent, raster ? "raster" : "tile");

    wv_model_mvref_frame(frame_rows, frame_cols, prev_on);
    for (int row = 0; row < frame_rows; row++) begin
      for (int col = 0; col < frame_cols; col++) begin
        cur[row][col] = '0;
        prev_field[row][col] = review ? '0 : random_entry(0, 0);
        if (prev_field[row][col].ref_frame != REF_INTRA) begin
          void'(wv_model_mvref_set_prev(
              row,
              col,
              int'(prev_field[row][col].ref_frame),
              int'(prev_field[row][col].mv.row),
              int'(prev_field[row][col].mv.col)
          ));
        end
      end
    end

    frame_stopped = 0;
    sb_count      = 0;
    stop_sb       = (stop_test && frame_index % 2 == 0) ? $urandom_range(sb_rows * sb_cols - 1) : -1;
    frame_index++;
    mi_rows  = MI_ROW_W'(frame_rows);
    mi_cols  = MI_COL_W'(frame_cols);
    use_prev = prev_on;
    cycle(0);

    if (raster) begin
      for (sb_row = 0; sb_row < sb_rows; sb_row++) begin
        for (int tile = 0; tile < tiles; tile++) begin
          tile_start = tile_sb[tile] * 8;
          tile_end   = (tile_sb[tile+1] * 8 < frame_cols) ? tile_sb[tile+1] * 8 : frame_cols;
          for (sb_column = tile_sb[tile]; sb_column < tile_sb[tile+1] && !frame_stopped; sb_column++) begin
            run_sb(tile_sb[tile]);
          end
        end
      end
    end else begin
      for (int tile = 0; tile < tiles; tile++) begin
        tile_start = tile_sb[tile] * 8;
        tile_end   = (tile_sb[tile+1] * 8 < frame_cols) ? tile_sb[tile+1] * 8 : frame_cols;
        for (sb_row = 0; sb_row < sb_rows; sb_row++) begin
          for (sb_column = tile_sb[tile]; sb_column < tile_sb[tile+1] && !frame_stopped; sb_column++) begin
            run_sb(tile_sb[tile]);
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test_case;
    int    frames;
    int    max_width;
    int    max_height;
    int    width;
    int    height;
    int    max_log2;
    int    tile_log2;
    bit    most_tiles;

    idle_inputs();
    stop           = 1'b0;
    mi_write_shape = '0;
    mi_write_entry = '0;
    req            = '0;
    mi_rows        = '0;
    mi_cols        = '0;
    use_prev       = 1'b0;
    sb_col         = '0;
    have_top       = 1'b0;
    have_left      = 1'b0;
    bank           = 0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "rand";
    if (!$value$plusargs("frames=%d", frames)) frames = 4;
    if (!$value$plusargs("max_width=%d", max_width)) max_width = 512;
    if (!$value$plusargs("max_height=%d", max_height)) max_height = 256;
    most_tiles = $test$plusargs("most_tiles");
    stop_test  = $test$plusargs("stop");
    big_blocks = $test$plusargs("big_blocks");
    few_mvs    = $test$plusargs("few_mvs");
    if (!$value$plusargs("intra=%d", fixed_intra)) fixed_intra = -1;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test_case == "review") begin
      review = 1;
      run_frame(256, 128, 0, 0, 1);
      if (review_seen == 0) begin
        $display("ERROR: the review block never asked for its list");
        errors++;
      end
    end else begin
      review = 0;
      for (int frame = 0; frame < frames; frame++) begin
        if (test_case == "wide") begin
          width  = 4096;
          height = 8 * $urandom_range(max_height / 8, 1);
        end else if (most_tiles) begin
          width  = 2 * $urandom_range(max_width / 2, 256);
          height = 2 * $urandom_range(max_height / 2, 8);
        end else begin
          width  = 2 * $urandom_range(max_width / 2, 8);
          height = 2 * $urandom_range(max_height / 2, 8);
        end
        max_log2 = 0;
        while ((((width + 63) / 64) >> (max_log2 + 1)) >= 4 && max_log2 < TILE_LOG2_MAX) max_log2++;
        tile_log2 = most_tiles ? max_log2 : $urandom_range(max_log2);
        run_frame(width, height, tile_log2, (test_case == "noprev") ? 0 : $urandom_range(3) != 0, $urandom_range(1));
      end
      if (stop_test && stops_seen == 0) begin
        $display("ERROR: no stop was made");
        errors++;
      end
      if (clamps_seen == 0) begin
        $display("ERROR: no list met the frame borders");
        errors++;
      end
      for (int found = 0; found < 3; found++) begin
        if (found_count[found] == 0) begin
          $display("ERROR: no list with %0d candidates was met", found);
          errors++;
        end
      end
    end

    flush();
    repeat (10) cycle(0);
    if (expected.size() != 0) begin
      $display("ERROR: %0d results never came", expected.size());
      errors++;
    end
    $display("clamped first entries %0d", clamps_seen);
    $display("lists checked %0d, candidates found 0/1/2: %0d/%0d/%0d", lists_checked, found_count[0], found_count[1],
             found_count[2]);
    if (lists_checked == 0) begin
      $display("ERROR: no list was checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule : tb_mvref
