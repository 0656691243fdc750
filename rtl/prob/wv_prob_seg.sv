// =============================================================================
// wv_prob_seg.sv : segment tree probabilities from the segment counts
// =============================================================================

module wv_prob_seg
  import wv_pkg::*;
#(
    parameter  bit          ROI_EN  = 1'b1,
    parameter  int unsigned COUNT_W = 18,
    localparam int unsigned NODES   = SEGMENTS - 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             stop_i,
    input  logic                             end_i,
    input  logic [SEGMENTS-1:0][COUNT_W-1:0] count_i,
    output logic [   NODES-1:0][        7:0] tree_prob_o
);

  if (ROI_EN) begin : g_tree
    localparam int unsigned SUM_W = COUNT_W + 3;
    localparam int unsigned NUM_W = SUM_W + 8;
    localparam int unsigned DIV_TAG_W = 4;  // {empty, node}

    logic [ SEGMENTS-1:0][COUNT_W-1:0] count_q;
    logic                              run_q;
    logic [          2:0]              node_q;
    logic                              sum_valid_q;
    logic [          2:0]              sum_node_q;
    logic [    SUM_W-1:0]              zero_sum_q;
    logic [    SUM_W-1:0]              one_sum_q;
    logic                              div_valid_q;
    logic [    NUM_W-1:0]              num_q;
    logic [    SUM_W-1:0]              den_q;
    logic [DIV_TAG_W-1:0]              tag_q;
    logic                              quo_valid;
    logic [          8:0]              quo;
    logic [DIV_TAG_W-1:0]              quo_tag;
    logic [    NODES-1:0][        7:0] prob_q;
    logic [    SUM_W-1:0]              zero_sum;
    logic [    SUM_W-1:0]              one_sum;
    logic [    SUM_W-1:0]              den;

    // Node sequence
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q  <= 1'b0;
        node_q <= '0;
      end else if (stop_i) begin
        run_q <= 1'b0;
      end else if (end_i) begin
        run_q  <= 1'b1;
        node_q <= '0;
      end else if (run_q) begin
        node_q <= node_q + 1'b1;
        if (node_q == 3'(NODES - 1)) begin
          run_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (end_i) begin
        count_q <= count_i;
      end
    end

    // Leaves under each branch of the node
    function automatic logic [SUM_W-1:0] leaves(input logic [SEGMENTS-1:0][COUNT_W-1:0] count,
                                                input int unsigned first, input int unsigned n);
      logic [SUM_W-1:0] total;
      total = '0;
      for (int k = 0; k < SEGMENTS; k++) begin
        if (k >= first && k < first + n) begin
          total = total + SUM_W'(count[k]);
        end
      end
      return total;
    endfunction

    always_comb begin
      unique case (node_q)
        3'd0: begin
          zero_sum = leaves(count_q, 0, 4);
          one_sum  = leaves(count_q, 4, 4);
        end
        3'd1: begin
          zero_sum = leaves(count_q, 0, 2);
          one_sum  = leaves(count_q, 2, 2);
        end
        3'd2: begin
          zero_sum = leaves(count_q, 4, 2);
          one_sum  = leaves(count_q, 6, 2);
        end
        3'd3: begin
          zero_sum = leaves(count_q, 0, 1);
          one_sum  = leaves(count_q, 1, 1);
        end
        3'd4: begin
          zero_sum = leaves(count_q, 2, 1);
          one_sum  = leaves(count_q, 3, 1);
        end
        3'd5: begin
          zero_sum = leaves(count_q, 4, 1);
          one_sum  = leaves(count_q, 5, 1);
        end
        default: begin
          zero_sum = leaves(count_q, 6, 1);
          one_sum  = leaves(count_q, 7, 1);
        end
      endcase
    end

    // Branch sums, then numerator and divisor
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_valid_q <= 1'b0;
        div_valid_q <= 1'b0;
      end else begin
        sum_valid_q <= run_q && !stop_i;
        div_valid_q <= sum_valid_q && !stop_i;
      end
    end

    assign den = zero_sum_q + one_sum_q;

    always_ff @(posedge clk_i) begin
      if (run_q) begin
        zero_sum_q <= zero_sum;
        one_sum_q  <= one_sum;
        sum_node_q <= node_q;
      end
      if (sum_valid_q) begin
        num_q <= (NUM_W'(zero_sum_q) << 8) + NUM_W'(den >> 1);
        den_q <= den;
        tag_q <= {den == '0, sum_node_q};
      end
    end

    wv_prob_div #(
        .NUM_W(NUM_W),
        .DEN_W(SUM_W),
        .TAG_W(DIV_TAG_W)
    ) u_div (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (stop_i),
        .in_valid_i (div_valid_q),
        .in_num_i   (num_q),
        .in_den_i   (den_q),
        .in_tag_i   (tag_q),
        .out_valid_o(quo_valid),
        .out_quo_o  (quo),
        .out_tag_o  (quo_tag)
    );

    // Clamp to 1..255, and 128 for a node without counts
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prob_q <= {NODES{8'd128}};
      end else if (quo_valid) begin
        if (quo_tag[3]) begin
          prob_q[quo_tag[2:0]] <= 8'd128;
        end else if (quo == '0) begin
          prob_q[quo_tag[2:0]] <= 8'd1;
        end else if (quo[8]) begin
          prob_q[quo_tag[2:0]] <= 8'd255;
        end else begin
          prob_q[quo_tag[2:0]] <= quo[7:0];
        end
      end
    end

    assign tree_prob_o = prob_q;
  end else begin : g_no_tree
    logic unused;
    assign unused      = ^{clk_i, rst_ni, stop_i, end_i, count_i};
    assign tree_prob_o = {NODES{8'd128}};
  end

endmodule : wv_prob_seg
