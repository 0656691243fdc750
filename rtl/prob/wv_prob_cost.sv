// =============================================================================
// wv_prob_cost.sv : bit-cost tables, their build and read ports
// =============================================================================

module wv_prob_cost
  import wv_pkg::*;
  import wv_prob_cost_pkg::*;
  import wv_bsw_rom_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   stop_i,
    // Setup and the load stream of the encode working set
    input  logic                   setup_i,
    input  logic                   frame_intra_i,
    input  logic                   load_we_i,
    input  logic [            6:0] load_word_i,
    input  logic [          127:0] load_data_i,
    input  logic                   load_done_i,
    output logic                   build_done_o,
    // Mode decision
    input  logic                   md_cost_en_i,
    input  logic [           15:0] md_cost_addr_i,
    output logic [     COST_W-1:0] md_cost_o,
    // Intra estimation
    input  logic                   ie_cost_en_i,
    input  logic [           15:0] ie_cost_addr_i,
    output logic [     COST_W-1:0] ie_cost_o,
    // Transform unit
    input  logic                   tq_cost_en_i,
    input  logic [BAND_ADDR_W-1:0] tq_cost_addr_i,
    output logic [     BAND_W-1:0] tq_cost_o
);

  localparam int unsigned COEF_WORDS = COEF_SLICES * COEF_BANDS;
  localparam logic [BYTE_OFS_W-1:0] OFS_COEF = BYTE_OFS_W'(PROB_OFS_COEF);
  localparam logic [BYTE_OFS_W-1:0] OFS_SKIP = BYTE_OFS_W'(PROB_OFS_SKIP);
  localparam logic [BYTE_OFS_W-1:0] OFS_PART = BYTE_OFS_W'(PROB_OFS_PARTITION);
  localparam logic [BYTE_OFS_W-1:0] OFS_UV = BYTE_OFS_W'(PROB_OFS_UV_MODE);
  localparam logic [BYTE_OFS_W-1:0] OFS_Y = BYTE_OFS_W'(PROB_OFS_Y_MODE);
  localparam int unsigned Y_CTXS = 100;
  localparam int unsigned INTER_Y_GROUP = 1;  // blocks of 8x8 to 16x8

  typedef logic [MODE_ENTRIES-1:0][MODE_COST_W-1:0] mode_word_t;

  function automatic logic inter_job(input wv_cost_job_e kind);
    return !(kind inside {JOB_COEF, JOB_SKIP, JOB_PART, JOB_UV, JOB_Y});
  endfunction

  // ===========================================================================
  // Copy of the working set, even and odd words
  // ===========================================================================
  // Two banks let a job read any two adjacent words, which hold its nine
  // probabilities wherever they start.
  logic [COPY_BANK_AW-1:0] even_raddr;
  logic [COPY_BANK_AW-1:0] odd_raddr;
  logic [           127:0] even_rdata;
  logic [           127:0] odd_rdata;
  logic                    job_issue;

  wv_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(COPY_WORDS / 2)
  ) u_copy_even (
      .clk_i  (clk_i),
      .we_i   (load_we_i && !load_word_i[0]),
      .waddr_i(load_word_i[6:1]),
      .wdata_i(load_data_i),
      .re_i   (job_issue),
      .raddr_i(even_raddr),
      .rdata_o(even_rdata)
  );

  wv_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(COPY_WORDS / 2)
  ) u_copy_odd (
      .clk_i  (clk_i),
      .we_i   (load_we_i && load_word_i[0]),
      .waddr_i(load_word_i[6:1]),
      .wdata_i(load_data_i),
      .re_i   (job_issue),
      .raddr_i(odd_raddr),
      .rdata_o(odd_rdata)
  );

  // ===========================================================================
  // Job sequencer
  // ===========================================================================
  logic                          run_q;
  logic                          intra_q;
  wv_cost_job_t                  job_q;
  logic         [BYTE_OFS_W-1:0] ofs_q;
  wv_cost_job_t                  job_next;
  logic         [BYTE_OFS_W-1:0] ofs_next;
  wv_cost_job_t                  job_issued;

  logic [$clog2(INTER_JOBS)-1:0] inter_next;

  assign inter_next = $clog2(INTER_JOBS)'(job_q.index + 1'b1);

  always_comb begin
    job_next = job_q;
    ofs_next = ofs_q;
    unique case (job_q.kind)
      JOB_COEF: begin
        ofs_next = ofs_q + BYTE_OFS_W'(3);
        if (job_q.coef_ctx == 3'(COEF_CTXS - 1)) begin
          job_next.coef_ctx  = '0;
          job_next.band_addr = job_q.band_addr + 1'b1;
          if (job_q.band_addr == 7'(COEF_WORDS - 1)) begin
            job_next.kind = JOB_SKIP;
            ofs_next      = OFS_SKIP;
          end
        end else begin
          job_next.coef_ctx = job_q.coef_ctx + 1'b1;
        end
      end
      JOB_SKIP: begin
        job_next.kind  = JOB_PART;
        job_next.index = '0;
        ofs_next       = OFS_PART;
      end
      JOB_PART: begin
        job_next.index = job_q.index + 1'b1;
        ofs_next       = ofs_q + BYTE_OFS_W'(3);
        if (job_q.index == 7'd15) begin
          job_next.kind  = JOB_UV;
          job_next.index = '0;
          ofs_next       = OFS_UV;
        end
      end
      JOB_UV: begin
        job_next.index = job_q.index + 1'b1;
        ofs_next       = ofs_q + BYTE_OFS_W'(9);
        if (job_q.index == 7'd9) begin
          job_next.kind  = JOB_Y;
          job_next.index = '0;
          ofs_next       = OFS_Y + BYTE_OFS_W'(9 * INTER_Y_GROUP);
        end
      end
      // Inter frames read one size group in every row, intra frames the
      // keyframe table
      JOB_Y: begin
        job_next.index = job_q.index + 1'b1;
        if (job_q.index == 7'(Y_CTXS - 1)) begin
          job_next.kind  = INTER_JOB_TABLE[0].kind;
          job_next.index = '0;
          ofs_next       = INTER_JOB_TABLE[0].offset;
        end
      end
      default: begin
        job_next.index = job_q.index + 1'b1;
        if (job_q.index != 7'(INTER_JOBS - 1)) begin
          job_next.kind = INTER_JOB_TABLE[inter_next].kind;
          ofs_next      = INTER_JOB_TABLE[inter_next].offset;
        end
      end
    endcase
  end

  always_comb begin
    job_issued      = job_q;
    job_issued.last = inter_job(job_q.kind) && (job_q.index == 7'(INTER_JOBS - 1));
  end

  assign job_issue = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      intra_q <= 1'b0;
      job_q   <= '0;
      ofs_q   <= '0;
    end else if (stop_i) begin
      run_q <= 1'b0;
    end else begin
      if (setup_i) begin
        intra_q <= frame_intra_i;
      end
      if (load_done_i) begin
        run_q <= 1'b1;
        job_q <= '0;
        ofs_q <= OFS_COEF;
      end else if (run_q) begin
        job_q <= job_next;
        ofs_q <= ofs_next;
        if (job_issued.last) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  logic [6:0] word_index;

  assign word_index = ofs_q[BYTE_OFS_W-1:4];
  assign even_raddr = word_index[6:1] + COPY_BANK_AW'(word_index[0]);
  assign odd_raddr  = word_index[6:1];

  // ===========================================================================
  // Probabilities of a job
  // ===========================================================================
  logic                               read_valid_q;
  wv_cost_job_t                       read_job_q;
  logic         [           3:0]      read_byte_q;
  logic                               read_odd_q;
  logic         [         255:0]      window;
  logic         [TREE_BYTES-1:0][7:0] job_bytes;
  logic         [TREE_BYTES-1:0][7:0] kf_bytes;
  logic                               use_kf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (stop_i) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= job_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_issue) begin
      read_job_q  <= job_issued;
      read_byte_q <= ofs_q[3:0];
      read_odd_q  <= word_index[0];
    end
  end

  assign window = read_odd_q ? {even_rdata, odd_rdata} : {odd_rdata, even_rdata};

  always_comb begin
    for (int node = 0; node < TREE_BYTES; node++) begin
      job_bytes[node] = window[(32'(read_byte_q)+node)*8+:8];
    end
  end

  // Keyframe tables by context, nine nodes each
  logic [9:0] kf_y_base;
  logic [6:0] kf_uv_base;
  logic [5:0] kf_part_base;

  assign kf_y_base    = 10'(read_job_q.index) * 10'd9;
  assign kf_uv_base   = 7'(read_job_q.index) * 7'd9;
  assign kf_part_base = 6'(read_job_q.index) * 6'd3;

  always_comb begin
    kf_bytes = '0;
    for (int node = 0; node < TREE_BYTES; node++) begin
      unique case (read_job_q.kind)
        JOB_Y: begin
          if (node < 9) begin
            kf_bytes[node] = kf_y_mode_prob(kf_y_base + 10'(node));
          end
        end
        JOB_UV: begin
          if (node < 9) begin
            kf_bytes[node] = kf_uv_mode_prob(kf_uv_base + 7'(node));
          end
        end
        JOB_PART: begin
          if (node < 3) begin
            kf_bytes[node] = kf_partition_prob(kf_part_base + 6'(node));
          end
        end
        default: kf_bytes[node] = '0;
      endcase
    end
  end

  assign use_kf = intra_q && (read_job_q.kind inside {JOB_Y, JOB_UV, JOB_PART});

  logic                               prob_valid_q;
  wv_cost_job_t                       prob_job_q;
  logic         [TREE_BYTES-1:0][7:0] prob_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prob_valid_q <= 1'b0;
    end else if (stop_i) begin
      prob_valid_q <= 1'b0;
    end else begin
      prob_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      prob_job_q <= read_job_q;
      prob_q     <= use_kf ? kf_bytes : job_bytes;
    end
  end

  // Pareto expansion of the model probabilities, nodes 3 to 10
  logic                               node_valid_q;
  wv_cost_job_t                       node_job_q;
  logic         [TREE_NODES-1:0][7:0] node_prob_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= 1'b0;
    end else if (stop_i) begin
      node_valid_q <= 1'b0;
    end else begin
      node_valid_q <= prob_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prob_valid_q) begin
      node_job_q <= prob_job_q;
      for (int node = 0; node < TREE_NODES; node++) begin
        if (prob_job_q.kind == JOB_COEF) begin
          node_prob_q[node] <= (node < 3) ? prob_q[node] : pareto_prob({prob_q[2], 3'(node - 3)});
        end else if (prob_job_q.kind == JOB_SREF) begin
          node_prob_q[node] <= (node < 5) ? prob_q[2*node] : 8'd128;
        end else begin
          node_prob_q[node] <= (node < TREE_BYTES) ? prob_q[node] : 8'd128;
        end
      end
    end
  end

  // ===========================================================================
  // Costs and sums
  // ===========================================================================
  logic                                              sum_valid;
  wv_cost_job_t                                      sum_job;
  logic          [MODE_ENTRIES-1:0][MODE_COST_W-1:0] sum_entry;
  wv_coef_cost_t                                     sum_coef;

  wv_prob_cost_tree u_tree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(stop_i),
      .valid_i(node_valid_q),
      .job_i  (node_job_q),
      .prob_i (node_prob_q),
      .valid_o(sum_valid),
      .job_o  (sum_job),
      .entry_o(sum_entry),
      .coef_o (sum_coef)
  );

  // ===========================================================================
  // Table writes
  // ===========================================================================
  logic                             mode_we;
  logic          [MODE_WADDR_W-1:0] mode_waddr;
  mode_word_t                       mode_wdata;
  logic                             coef_we;
  wv_coef_cost_t [   COEF_CTXS-2:0] band_q;
  logic          [      BAND_W-1:0] band_wdata;
  mode_word_t                       ie_y_q;
  mode_word_t                       ie_uv_q;

  always_comb begin
    unique case (sum_job.kind)
      JOB_Y:    mode_waddr = MODE_WADDR_W'(WORD_Y) + MODE_WADDR_W'(sum_job.index);
      JOB_UV:   mode_waddr = MODE_WADDR_W'(WORD_UV) + MODE_WADDR_W'(sum_job.index);
      JOB_PART: mode_waddr = MODE_WADDR_W'(WORD_PART) + MODE_WADDR_W'(sum_job.index);
      JOB_SKIP: mode_waddr = MODE_WADDR_W'(WORD_SKIP);
      default:  mode_waddr = MODE_WADDR_W'(WORD_INTER) + MODE_WADDR_W'(sum_job.index);
    endcase
  end

  // Inter entries read as zero on intra frames
  assign mode_we = sum_valid && (sum_job.kind != JOB_COEF);
  assign mode_wdata = (intra_q && inter_job(sum_job.kind)) ? '0 : sum_entry;
  assign coef_we    = sum_valid && (sum_job.kind == JOB_COEF) &&
                      (sum_job.coef_ctx == 3'(COEF_CTXS - 1));
  assign band_wdata = {sum_coef, band_q};

  always_ff @(posedge clk_i) begin
    if (sum_valid && (sum_job.kind == JOB_COEF) && (sum_job.coef_ctx != 3'(COEF_CTXS - 1))) begin
      band_q[sum_job.coef_ctx] <= sum_coef;
    end
    if (sum_valid && (sum_job.kind == JOB_Y) && (sum_job.index == '0)) begin
      ie_y_q <= sum_entry;
    end
    if (sum_valid && (sum_job.kind == JOB_UV) && (sum_job.index == '0)) begin
      ie_uv_q <= sum_entry;
    end
  end

  assign build_done_o = sum_valid && sum_job.last;

  // ===========================================================================
  // Mode decision port
  // ===========================================================================
  logic       [MODE_WADDR_W-1:0] md_word;
  logic       [             3:0] md_entry;
  logic                          md_hit;
  logic                          md_rd_q;
  logic       [             3:0] md_entry_q;
  logic                          md_hit_q;
  mode_word_t                    md_rdata;
  logic       [      COST_W-1:0] md_cost_q;
  logic       [            10:0] md_offset;

  // Word, entry and hit of an MV component entry, at offset r of component c
  function automatic logic [MODE_WADDR_W+4:0] mv_entry(input logic component,
                                                       input logic [5:0] offset);
    logic [MODE_WADDR_W-1:0] word;
    logic [3:0] entry;
    logic hit;
    word  = '0;
    entry = '0;
    hit   = 1'b1;
    if (offset < 6'd2) begin
      word  = MODE_WADDR_W'(WORD_INTER + JOB_MV_SIGN);
      entry = {2'b00, component, offset[0]};
    end else if (offset < 6'd12) begin
      word  = MODE_WADDR_W'(WORD_INTER + JOB_MV_CLASS) + MODE_WADDR_W'({component, 1'b0});
      entry = 4'(offset - 6'd2);
    end else if (offset == 6'd12) begin
      word  = MODE_WADDR_W'(WORD_INTER + JOB_MV_CLASS) + MODE_WADDR_W'({component, 1'b1});
      entry = 4'd0;
    end else if (offset < 6'd15) begin
      word  = MODE_WADDR_W'(WORD_INTER + JOB_MV_CLASS0);
      entry = {2'b00, component, (offset == 6'd14)};
    end else if ((offset >= 6'd16) && (offset < 6'd24)) begin
      word  = MODE_WADDR_W'(WORD_INTER + JOB_MV_CLASS0_FP) + MODE_WADDR_W'(component);
      entry = 4'(offset - 6'd16);
    end else if ((offset >= 6'd24) && (offset < 6'd28)) begin
      word  = MODE_WADDR_W'(WORD_INTER + JOB_MV_FP);
      entry = {1'b0, component, offset[1:0]};
    end else if ((offset >= 6'd32) && (offset < 6'd42)) begin
      word  = MODE_WADDR_W'(WORD_INTER + JOB_MV_BITS) + MODE_WADDR_W'({component, 1'b0});
      entry = 4'(offset - 6'd32);
    end else if ((offset >= 6'd42) && (offset < 6'd52)) begin
      word  = MODE_WADDR_W'(WORD_INTER + JOB_MV_BITS) + MODE_WADDR_W'({component, 1'b1});
      entry = 4'(offset - 6'd42);
    end else begin
      hit = 1'b0;
    end
    return {word, entry, hit};
  endfunction

  always_comb begin
    md_word   = '0;
    md_entry  = '0;
    md_hit    = 1'b0;
    md_offset = '0;
    if ((md_cost_addr_i >= ADDR_Y) && (md_cost_addr_i < ADDR_UV)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_Y);
      md_word   = MODE_WADDR_W'(WORD_Y) + MODE_WADDR_W'(md_offset[10:4]);
      md_entry  = md_offset[3:0];
      md_hit    = (md_offset[3:0] < 4'(MODE_ENTRIES));
    end else if ((md_cost_addr_i >= ADDR_UV) && (md_cost_addr_i < ADDR_PART)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_UV);
      md_word   = MODE_WADDR_W'(WORD_UV) + MODE_WADDR_W'(md_offset[7:4]);
      md_entry  = md_offset[3:0];
      md_hit    = (md_offset[3:0] < 4'(MODE_ENTRIES));
    end else if ((md_cost_addr_i >= ADDR_PART) && (md_cost_addr_i < ADDR_SKIP)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_PART);
      md_word   = MODE_WADDR_W'(WORD_PART) + MODE_WADDR_W'(md_offset[5:2]);
      md_entry  = {2'b00, md_offset[1:0]};
      md_hit    = 1'b1;
    end else if ((md_cost_addr_i >= ADDR_SKIP) && (md_cost_addr_i < ADDR_SKIP + 16'd6)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_SKIP);
      md_word   = MODE_WADDR_W'(WORD_SKIP);
      md_entry  = md_offset[3:0];
      md_hit    = 1'b1;
    end else if ((md_cost_addr_i >= ADDR_EDGE) && (md_cost_addr_i < ADDR_END)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_EDGE);
      md_word   = MODE_WADDR_W'(WORD_PART) + MODE_WADDR_W'(md_offset[5:2]);
      md_entry  = {2'b01, md_offset[1:0]};
      md_hit    = 1'b1;
    end else if ((md_cost_addr_i >= ADDR_INTER_MODE) && (md_cost_addr_i < ADDR_INTER_MODE + 16'd28)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_INTER_MODE);
      md_word   = MODE_WADDR_W'(WORD_INTER) + MODE_WADDR_W'(md_offset[4:2]);
      md_entry  = {2'b00, md_offset[1:0]};
      md_hit    = 1'b1;
    end else if ((md_cost_addr_i >= ADDR_MV_JOINT) && (md_cost_addr_i < ADDR_MV_JOINT + 16'd4)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_MV_JOINT);
      md_word   = MODE_WADDR_W'(WORD_INTER + JOB_MV_JOINT);
      md_entry  = {2'b00, md_offset[1:0]};
      md_hit    = 1'b1;
    end else if ((md_cost_addr_i >= ADDR_MV_COMP) && (md_cost_addr_i < ADDR_MV_COMP + 16'd128)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_MV_COMP);
      {md_word, md_entry, md_hit} = mv_entry(md_offset[6], md_offset[5:0]);
    end else if ((md_cost_addr_i >= ADDR_INTRA_INTER) && (md_cost_addr_i < ADDR_INTRA_INTER + 16'd8)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_INTRA_INTER);
      md_word   = MODE_WADDR_W'(WORD_INTER + JOB_INTRA_INTER);
      md_entry  = md_offset[3:0];
      md_hit    = 1'b1;
    end else if ((md_cost_addr_i >= ADDR_SREF_NODE0) && (md_cost_addr_i < ADDR_SREF_NODE1 + 16'd10)) begin
      md_offset = 11'(md_cost_addr_i - ADDR_SREF_NODE0);
      md_word   = MODE_WADDR_W'(WORD_INTER + JOB_SREF_NODE0) + MODE_WADDR_W'(md_offset >= 11'd10);
      md_entry  = (md_offset >= 11'd10) ? 4'(md_offset - 11'd10) : md_offset[3:0];
      md_hit    = 1'b1;
    end
  end

  wv_ram_1r1w #(
      .WIDTH($bits(mode_word_t)),
      .DEPTH(MODE_WORDS)
  ) u_mode_ram (
      .clk_i  (clk_i),
      .we_i   (mode_we),
      .waddr_i(mode_waddr),
      .wdata_i(mode_wdata),
      .re_i   (md_cost_en_i),
      .raddr_i(md_word),
      .rdata_o(md_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_rd_q <= 1'b0;
    end else begin
      md_rd_q <= md_cost_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (md_cost_en_i) begin
      md_entry_q <= md_entry;
      md_hit_q   <= md_hit;
    end
    if (md_rd_q) begin
      md_cost_q <= md_hit_q ? COST_W'(md_rdata[md_entry_q]) : '0;
    end
  end

  assign md_cost_o = md_cost_q;

  // ===========================================================================
  // Intra estimation port
  // ===========================================================================
  logic [       4:0] ie_select;
  logic              ie_hit;
  logic              ie_rd_q;
  logic [       4:0] ie_select_q;
  logic              ie_hit_q;
  logic [COST_W-1:0] ie_cost_q;
  logic [       4:0] ie_offset;

  always_comb begin
    ie_select = '0;
    ie_hit    = 1'b0;
    ie_offset = '0;
    if ((ie_cost_addr_i >= ADDR_Y) && (ie_cost_addr_i < ADDR_Y + 16'(MODE_ENTRIES))) begin
      ie_offset = 5'(ie_cost_addr_i - ADDR_Y);
      ie_select = ie_offset;
      ie_hit    = 1'b1;
    end else if ((ie_cost_addr_i >= ADDR_UV) && (ie_cost_addr_i < ADDR_UV + 16'(MODE_ENTRIES))) begin
      ie_offset = 5'(ie_cost_addr_i - ADDR_UV);
      ie_select = ie_offset + 5'(MODE_ENTRIES);
      ie_hit    = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ie_rd_q <= 1'b0;
    end else begin
      ie_rd_q <= ie_cost_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ie_cost_en_i) begin
      ie_select_q <= ie_select;
      ie_hit_q    <= ie_hit;
    end
    if (ie_rd_q) begin
      if (!ie_hit_q) begin
        ie_cost_q <= '0;
      end else if (ie_select_q < 5'(MODE_ENTRIES)) begin
        ie_cost_q <= COST_W'(ie_y_q[ie_select_q]);
      end else begin
        ie_cost_q <= COST_W'(ie_uv_q[ie_select_q-5'(MODE_ENTRIES)]);
      end
    end
  end

  assign ie_cost_o = ie_cost_q;

  // ===========================================================================
  // Transform unit port
  // ===========================================================================
  logic              tq_rd_q;
  logic [BAND_W-1:0] tq_rdata;
  logic [BAND_W-1:0] tq_cost_q;

  wv_ram_1r1w #(
      .WIDTH(BAND_W),
      .DEPTH(COEF_WORDS)
  ) u_coef_ram (
      .clk_i  (clk_i),
      .we_i   (coef_we),
      .waddr_i(sum_job.band_addr),
      .wdata_i(band_wdata),
      .re_i   (tq_cost_en_i),
      .raddr_i(tq_cost_addr_i),
      .rdata_o(tq_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tq_rd_q <= 1'b0;
    end else begin
      tq_rd_q <= tq_cost_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tq_rd_q) begin
      tq_cost_q <= tq_rdata;
    end
  end

  assign tq_cost_o = tq_cost_q;

endmodule : wv_prob_cost
