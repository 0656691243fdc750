// =============================================================================
// tb_prob_seg.sv : segment tree probabilities against the count rule
// =============================================================================

module tb_prob_seg;
  import wv_pkg::*;

  localparam int unsigned COUNT_W = 18;
  localparam int unsigned NODES = SEGMENTS - 1;
  localparam int unsigned ROUNDS = 400;
  localparam int unsigned SETTLE_CYCLES = 40;

  logic                             clk;
  logic                             rst_n;
  logic                             stop;
  logic                             frame_end;
  logic [SEGMENTS-1:0][COUNT_W-1:0] count;
  logic [   NODES-1:0][        7:0] tree_prob;
  int                               errors = 0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  wv_prob_seg #(
      .ROI_EN (1'b1),
      .COUNT_W(COUNT_W)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .stop_i     (stop),
      .end_i      (frame_end),
      .count_i    (count),
      .tree_prob_o(tree_prob)
  );

  // Leaves under the zero and one branches of each node, as the decoder's
  // segment tree places them: {first, count} of each branch
  int branch[NODES][2][2] = '{
      '{'{0, 4}, '{4, 4}},
      '{'{0, 2}, '{2, 2}},
      '{'{4, 2}, '{6, 2}},
      '{'{0, 1}, '{1, 1}},
      '{'{2, 1}, '{3, 1}},
      '{'{4, 1}, '{5, 1}},
      '{'{6, 1}, '{7, 1}}
  };

  function automatic int expected_prob(input logic [SEGMENTS-1:0][COUNT_W-1:0] counts,
                                       input int node);
    longint n [2];
    longint p;
    for (int b = 0; b < 2; b++) begin
      n[b] = 0;
      for (int k = 0; k < branch[node][b][1]; k++) begin
        n[b] += longint'(counts[branch[node][b][0]+k]);
      end
    end
    if (n[0] + n[1] == 0) return 128;
    p = (256 * n[0] + (n[0] + n[1]) / 2) / (n[0] + n[1]);
    return (p < 1) ? 1 : (p > 255) ? 255 : int'(p);
  endfunction

  task automatic run_frame(input logic [SEGMENTS-1:0][COUNT_W-1:0] counts, input bit stop_early);
    count = counts;
    frame_end = 1'b1;
    @(negedge clk);
    frame_end = 1'b0;
    count = '1;  // the counts are sampled at the end request only
    if (stop_early) begin
      repeat (5) @(negedge clk);
      stop = 1'b1;
      @(negedge clk);
      stop = 1'b0;
      repeat (SETTLE_CYCLES) @(negedge clk);
      return;
    end
    repeat (SETTLE_CYCLES) @(negedge clk);
    for (int node = 0; node < NODES; node++) begin
      if (int'(tree_prob[node]) != expected_prob(counts, node)) begin
        $error("node %0d: got %0d expected %0d, counts %p", node, tree_prob[node], expected_prob(
               counts, node), counts);
        errors++;
      end
    end
  endtask

  initial begin
    logic [SEGMENTS-1:0][COUNT_W-1:0] counts;
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n     = 1'b0;
    stop      = 1'b0;
    frame_end = 1'b0;
    count     = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Reset value, then no counts, one segment only, and every count full
    for (int node = 0; node < NODES; node++) begin
      if (tree_prob[node] != 8'd128) begin
        $error("node %0d holds %0d after reset", node, tree_prob[node]);
        errors++;
      end
    end
    run_frame('0, 1'b0);
    counts = '0;
    counts[0] = COUNT_W'(1000);
    run_frame(counts, 1'b0);
    counts = '0;
    counts[7] = COUNT_W'(3);
    run_frame(counts, 1'b0);
    run_frame('1, 1'b0);

    // Random frames, some with empty segments and some stopped part way
    for (int round = 0; round < ROUNDS; round++) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        unique case ($urandom_range(
            3
        ))
          0:       counts[s] = '0;
          1:       counts[s] = COUNT_W'($urandom_range(20));
          2:       counts[s] = COUNT_W'($urandom_range(20000));
          default: counts[s] = COUNT_W'($urandom);
        endcase
      end
      run_frame(counts, ($urandom_range(15) == 0));
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule : tb_prob_seg
