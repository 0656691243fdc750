// =============================================================================
// wv_prob_cost_tree.sv : node costs and tree path sums
// =============================================================================

module wv_prob_cost_tree
  import wv_prob_cost_pkg::*;
  import wv_prob_bitcost_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              clear_i,
    input  logic                                              valid_i,
    input  wv_cost_job_t                                      job_i,
    input  logic          [  TREE_NODES-1:0][            7:0] prob_i,
    output logic                                              valid_o,
    output wv_cost_job_t                                      job_o,
    output logic          [MODE_ENTRIES-1:0][MODE_COST_W-1:0] entry_o,
    output wv_coef_cost_t                                     coef_o
);

  typedef logic [NODE_COST_W-1:0] node_cost_t;
  typedef logic [MODE_COST_W-1:0] sum_t;

  // ===========================================================================
  // Stage 1: cost of a zero and of a one at every node
  // ===========================================================================
  logic                          cost_valid_q;
  wv_cost_job_t                  cost_job_q;
  node_cost_t   [TREE_NODES-1:0] zero_q;
  node_cost_t   [TREE_NODES-1:0] one_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_valid_q <= 1'b0;
    end else if (clear_i) begin
      cost_valid_q <= 1'b0;
    end else begin
      cost_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      cost_job_q <= job_i;
      for (int node = 0; node < TREE_NODES; node++) begin
        zero_q[node] <= bit_cost(prob_i[node]);
        one_q[node]  <= bit_cost(8'(9'd256 - 9'(prob_i[node])));
      end
    end
  end

  // ===========================================================================
  // Stage 2: pairs along the paths
  // ===========================================================================
  typedef struct packed {
    sum_t prefix01;    // n0=1 n1=1
    sum_t mode_low;    // n2=1 n3=0
    sum_t mode_high;   // n2=1 n3=1
    sum_t mode_d135;   // n4=1 n5=0
    sum_t mode_d117;   // n4=1 n5=1
    sum_t mode_d63;    // n6=1 n7=0
    sum_t mode_d153;   // n6=1 n7=1
    sum_t mode_tm;     // n0=1 n1=0
    sum_t part_horz;   // n0=1 n1=0
    sum_t coef_two;    // n3=0 n4=0
    sum_t coef_low;    // n3=0 n4=1
    sum_t coef_cat12;  // n3=1 n6=0
    sum_t coef_cat36;  // n3=1 n6=1
    sum_t coef_cat3;   // n8=0 n9=0
    sum_t coef_cat4;   // n8=0 n9=1
    sum_t coef_cat5;   // n8=1 n10=0
    sum_t coef_cat6;   // n8=1 n10=1
    sum_t chain_low;   // n3=1 n4=0, second chain of a job
    sum_t chain_high;  // n3=1 n4=1
    sum_t class_2;     // n2=0 n3=0
    sum_t class_3;     // n2=0 n3=1
    sum_t class_45;    // n2=1 n4=0
    sum_t class_high;  // n2=1 n4=1
    sum_t class_78;    // n6=1 n7=0
    sum_t class_910;   // n6=1 n7=1
  } pair_t;

  logic                          pair_valid_q;
  wv_cost_job_t                  pair_job_q;
  pair_t                         pair_q;
  node_cost_t   [TREE_NODES-1:0] pair_zero_q;
  node_cost_t   [TREE_NODES-1:0] pair_one_q;

  function automatic sum_t add2(input node_cost_t left, input node_cost_t right);
    return sum_t'(left) + sum_t'(right);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else if (clear_i) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= cost_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cost_valid_q) begin
      pair_job_q        <= cost_job_q;
      pair_zero_q       <= zero_q;
      pair_one_q        <= one_q;
      pair_q.prefix01   <= add2(one_q[0], one_q[1]);
      pair_q.mode_low   <= add2(one_q[2], zero_q[3]);
      pair_q.mode_high  <= add2(one_q[2], one_q[3]);
      pair_q.mode_d135  <= add2(one_q[4], zero_q[5]);
      pair_q.mode_d117  <= add2(one_q[4], one_q[5]);
      pair_q.mode_d63   <= add2(one_q[6], zero_q[7]);
      pair_q.mode_d153  <= add2(one_q[6], one_q[7]);
      pair_q.mode_tm    <= add2(one_q[0], zero_q[1]);
      pair_q.part_horz  <= add2(one_q[0], zero_q[1]);
      pair_q.coef_two   <= add2(zero_q[3], zero_q[4]);
      pair_q.coef_low   <= add2(zero_q[3], one_q[4]);
      pair_q.coef_cat12 <= add2(one_q[3], zero_q[6]);
      pair_q.coef_cat36 <= add2(one_q[3], one_q[6]);
      pair_q.coef_cat3  <= add2(zero_q[8], zero_q[9]);
      pair_q.coef_cat4  <= add2(zero_q[8], one_q[9]);
      pair_q.coef_cat5  <= add2(one_q[8], zero_q[10]);
      pair_q.coef_cat6  <= add2(one_q[8], one_q[10]);
      pair_q.chain_low  <= add2(one_q[3], zero_q[4]);
      pair_q.chain_high <= add2(one_q[3], one_q[4]);
      pair_q.class_2    <= add2(zero_q[2], zero_q[3]);
      pair_q.class_3    <= add2(zero_q[2], one_q[3]);
      pair_q.class_45   <= add2(one_q[2], zero_q[4]);
      pair_q.class_high <= add2(one_q[2], one_q[4]);
      pair_q.class_78   <= add2(one_q[6], zero_q[7]);
      pair_q.class_910  <= add2(one_q[6], one_q[7]);
    end
  end

  // ===========================================================================
  // Stage 3: leaf sums
  // ===========================================================================
  logic          [MODE_ENTRIES-1:0][MODE_COST_W-1:0] entry_d;
  wv_coef_cost_t                                     coef_d;
  sum_t                                              mode_prefix;

  assign mode_prefix = pair_q.prefix01;

  always_comb begin
    entry_d = '0;
    unique case (pair_job_q.kind)
      JOB_Y, JOB_UV: begin
        entry_d[0] = sum_t'(pair_zero_q[0]);
        entry_d[1] = mode_prefix + sum_t'(pair_zero_q[2]);
        entry_d[2] = mode_prefix + pair_q.mode_low + sum_t'(pair_zero_q[4]);
        entry_d[3] = mode_prefix + pair_q.mode_high + sum_t'(pair_zero_q[6]);
        entry_d[4] = mode_prefix + pair_q.mode_low + pair_q.mode_d135;
        entry_d[5] = mode_prefix + pair_q.mode_low + pair_q.mode_d117;
        entry_d[6] = mode_prefix + pair_q.mode_high + pair_q.mode_d153 + sum_t'(pair_zero_q[8]);
        entry_d[7] = mode_prefix + pair_q.mode_high + pair_q.mode_d153 + sum_t'(pair_one_q[8]);
        entry_d[8] = mode_prefix + pair_q.mode_high + pair_q.mode_d63;
        entry_d[9] = pair_q.mode_tm;
      end
      JOB_PART: begin
        entry_d[0] = sum_t'(pair_zero_q[0]);
        entry_d[1] = pair_q.part_horz;
        entry_d[2] = mode_prefix + sum_t'(pair_zero_q[2]);
        entry_d[3] = mode_prefix + sum_t'(pair_one_q[2]);
        entry_d[4] = sum_t'(pair_zero_q[1]);
        entry_d[5] = sum_t'(pair_one_q[1]);
        entry_d[6] = sum_t'(pair_zero_q[2]);
        entry_d[7] = sum_t'(pair_one_q[2]);
      end
      JOB_SKIP: begin
        for (int ctx = 0; ctx < 3; ctx++) begin
          entry_d[2*ctx]   = sum_t'(pair_zero_q[ctx]);
          entry_d[2*ctx+1] = sum_t'(pair_one_q[ctx]);
        end
      end
      JOB_BINARY, JOB_SREF: begin
        for (int node = 0; node < 5; node++) begin
          entry_d[2*node]   = sum_t'(pair_zero_q[node]);
          entry_d[2*node+1] = sum_t'(pair_one_q[node]);
        end
      end
      // NEARESTMV, NEARMV, ZEROMV, NEWMV
      JOB_INTER_MODE: begin
        entry_d[0] = pair_q.part_horz;
        entry_d[1] = mode_prefix + sum_t'(pair_zero_q[2]);
        entry_d[2] = sum_t'(pair_zero_q[0]);
        entry_d[3] = mode_prefix + sum_t'(pair_one_q[2]);
      end
      JOB_CHAIN: begin
        entry_d[0] = sum_t'(pair_zero_q[0]);
        entry_d[1] = pair_q.part_horz;
        entry_d[2] = mode_prefix + sum_t'(pair_zero_q[2]);
        entry_d[3] = mode_prefix + sum_t'(pair_one_q[2]);
        entry_d[4] = sum_t'(pair_zero_q[3]);
        entry_d[5] = pair_q.chain_low;
        entry_d[6] = pair_q.chain_high + sum_t'(pair_zero_q[5]);
        entry_d[7] = pair_q.chain_high + sum_t'(pair_one_q[5]);
      end
      JOB_CLASS: begin
        entry_d[0] = sum_t'(pair_zero_q[0]);
        entry_d[1] = pair_q.part_horz;
        entry_d[2] = mode_prefix + pair_q.class_2;
        entry_d[3] = mode_prefix + pair_q.class_3;
        entry_d[4] = mode_prefix + pair_q.class_45 + sum_t'(pair_zero_q[5]);
        entry_d[5] = mode_prefix + pair_q.class_45 + sum_t'(pair_one_q[5]);
        entry_d[6] = mode_prefix + pair_q.class_high + sum_t'(pair_zero_q[6]);
        entry_d[7] = mode_prefix + pair_q.class_high + pair_q.class_78 + sum_t'(pair_zero_q[8]);
        entry_d[8] = mode_prefix + pair_q.class_high + pair_q.class_78 + sum_t'(pair_one_q[8]);
        entry_d[9] = mode_prefix + pair_q.class_high + pair_q.class_910 + sum_t'(pair_zero_q[9]);
      end
      JOB_CLASS_TOP: begin
        entry_d[0] = mode_prefix + pair_q.class_high + pair_q.class_910 + sum_t'(pair_one_q[9]);
      end
      default: begin
        entry_d = '0;
      end
    endcase
  end

  always_comb begin
    coef_d.eob       = pair_zero_q[0];
    coef_d.more      = pair_one_q[0];
    coef_d.zero      = pair_zero_q[1];
    coef_d.nonzero   = pair_one_q[1];
    coef_d.one       = pair_zero_q[2];
    coef_d.above_one = pair_one_q[2];
    coef_d.tail[0]   = TAIL_COST_W'(pair_q.coef_two);
    coef_d.tail[1]   = TAIL_COST_W'(pair_q.coef_low + sum_t'(pair_zero_q[5]));
    coef_d.tail[2]   = TAIL_COST_W'(pair_q.coef_low + sum_t'(pair_one_q[5]));
    coef_d.tail[3]   = TAIL_COST_W'(pair_q.coef_cat12 + sum_t'(pair_zero_q[7]));
    coef_d.tail[4]   = TAIL_COST_W'(pair_q.coef_cat12 + sum_t'(pair_one_q[7]));
    coef_d.tail[5]   = TAIL_COST_W'(pair_q.coef_cat36 + pair_q.coef_cat3);
    coef_d.tail[6]   = TAIL_COST_W'(pair_q.coef_cat36 + pair_q.coef_cat4);
    coef_d.tail[7]   = TAIL_COST_W'(pair_q.coef_cat36 + pair_q.coef_cat5);
    coef_d.tail[8]   = TAIL_COST_W'(pair_q.coef_cat36 + pair_q.coef_cat6);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else if (clear_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      job_o   <= pair_job_q;
      entry_o <= entry_d;
      coef_o  <= coef_d;
    end
  end

endmodule : wv_prob_cost_tree
