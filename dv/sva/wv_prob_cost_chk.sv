// =============================================================================
// wv_prob_cost_chk.sv : cost table build and read rules
// =============================================================================

module wv_prob_cost_chk
  import wv_prob_cost_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         stop_i,
    input logic         load_done_i,
    input logic         build_done_o,
    input logic         run_q,
    input logic         job_issue,
    input wv_cost_job_t job_issued,
    input logic         md_cost_en_i,
    input logic         ie_cost_en_i,
    input logic         tq_cost_en_i
);

  localparam int unsigned JOBS = COEF_SLICES * COEF_BANDS * COEF_CTXS + 1 + 16 + 10 + 100 + INTER_JOBS;

  // Build in progress from the load's end to the last write
  logic        building_q;
  int unsigned issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
      issued_q   <= 0;
    end else if (stop_i || build_done_o) begin
      building_q <= 1'b0;
      issued_q   <= 0;
    end else begin
      if (load_done_i) begin
        building_q <= 1'b1;
        issued_q   <= 0;
      end else if (job_issue) begin
        issued_q <= issued_q + 1;
      end
    end
  end

  // No unit reads while the tables are built
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   building_q |-> !(md_cost_en_i || ie_cost_en_i || tq_cost_en_i));

  // A new build starts only once the last one has ended
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_done_i |-> !building_q);

  // Every job runs once, and the last one closes the build
  assert property (@(posedge clk_i) disable iff (!rst_ni) build_done_o |-> building_q && issued_q == JOBS);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_issue && job_issued.last |-> issued_q == JOBS - 1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> building_q);

endmodule : wv_prob_cost_chk

bind wv_prob_cost wv_prob_cost_chk u_wv_prob_cost_chk (.*);
