// =============================================================================
// wv_md_tier.sv : first-tier ranking of a merged candidate list
// =============================================================================

module wv_md_tier
  import wv_pkg::*;
  import wv_md_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    // list of one or two entries
    input  logic                   start_i,
    input  logic [     CAND_W-1:0] entry_a_i,
    input  logic [     CAND_W-1:0] entry_b_i,
    input  logic                   two_i,
    input  logic [COST_ADDR_W-1:0] rate_base_i,
    input  logic [            4:0] satd_lambda_i,
    // cost table
    output logic                   cost_en_o,
    output logic [COST_ADDR_W-1:0] cost_addr_o,
    input  logic [     COST_W-1:0] cost_i,
    // winner
    output logic                   done_o,
    output logic [            3:0] mode_o,
    output logic [     COST_W-1:0] rate_o
);

  localparam int unsigned SLOTS = 6;
  localparam int unsigned IE_COST_W = CAND_STRIDE - 4;

  // ===========================================================================
  // Merged list
  // ===========================================================================
  logic [     CAND_W-1:0]                           entry_a_q;
  logic [     CAND_W-1:0]                           entry_b_q;
  logic                                             two_q;
  logic [COST_ADDR_W-1:0]                           rate_base_q;
  logic [      SLOTS-1:0][      3:0]                slot_mode;
  logic [      SLOTS-1:0]                           slot_valid;
  logic [      SLOTS-1:0][EST_W-1:0]                slot_estimate;
  logic [            1:0][      2:0][          3:0] entry_mode;
  logic [            1:0][      2:0][IE_COST_W-1:0] entry_cost;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      entry_mode[0][k] = entry_a_q[k*CAND_STRIDE+:4];
      entry_cost[0][k] = entry_a_q[k*CAND_STRIDE+4+:IE_COST_W];
      entry_mode[1][k] = entry_b_q[k*CAND_STRIDE+:4];
      entry_cost[1][k] = entry_b_q[k*CAND_STRIDE+4+:IE_COST_W];
    end
  end

  // A mode seen at an earlier place is dropped
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_mode[slot]  = entry_mode[slot/3][slot%3];
      slot_valid[slot] = (slot < 3) || two_q;
      for (int earlier = 0; earlier < slot; earlier++) begin
        if (entry_mode[earlier/3][earlier%3] == slot_mode[slot]) begin
          slot_valid[slot] = 1'b0;
        end
      end
    end
  end

  // Estimate: each entry's cost of the mode, or its third cost
  function automatic logic [IE_COST_W-1:0] entry_estimate(
      input logic [1:0][3:0] modes, input logic [2:0][IE_COST_W-1:0] costs, input logic [3:0] mode);
    if (modes[0] == mode) begin
      return costs[0];
    end else if (modes[1] == mode) begin
      return costs[1];
    end
    return costs[2];
  endfunction

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_estimate[slot] =
          EST_W'(entry_estimate(entry_mode[0][1:0], entry_cost[0], slot_mode[slot]));
      if (two_q) begin
        slot_estimate[slot] = slot_estimate[slot] +
            EST_W'(entry_estimate(entry_mode[1][1:0], entry_cost[1], slot_mode[slot]));
      end
    end
  end

  // ===========================================================================
  // Rate reads and ranking
  // ===========================================================================
  // One read a cycle over the slots left after merging, in slot order; the
  // cost returns two cycles later.
  logic                   active_q;
  logic [       2:0]      issue_q;
  logic [       1:0]      ret_valid_q;
  logic [       1:0][2:0] ret_slot_q;
  logic                   best_valid_q;
  logic [  C1_W-1:0]      best_q;
  logic [       3:0]      best_mode_q;
  logic [COST_W-1:0]      best_rate_q;
  logic [SLOTS-1:0][EST_W-1:0] estimate_q;
  logic                   c1_valid_q;
  logic [  C1_W-1:0]      c1_q;
  logic [       3:0]      c1_mode_q;
  logic [COST_W-1:0]      c1_rate_q;
  logic                   issue;
  logic [  C1_W-1:0]      c1;
  logic [       2:0]      ret_slot;
  logic [       2:0]      next_slot;

  always_comb begin
    next_slot = 3'(SLOTS);
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (3'(slot) >= issue_q && slot_valid[slot]) begin
        next_slot = 3'(slot);
      end
    end
  end

  assign issue       = active_q && (next_slot < 3'(SLOTS));
  assign cost_en_o   = issue;
  assign cost_addr_o = rate_base_q + COST_ADDR_W'(slot_mode[next_slot]);
  assign ret_slot    = ret_slot_q[1];
  // The estimates are registered a cycle after the start, before the first
  // rate returns, and each C1 is compared in the cycle after it is formed.
  assign c1          = (C1_W'(estimate_q[ret_slot]) << 8) + C1_W'(satd_lambda_i) * C1_W'(cost_i);
  assign done_o      = active_q && !issue && (ret_valid_q == '0) && !c1_valid_q;
  assign mode_o      = best_mode_q;
  assign rate_o      = best_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      issue_q      <= '0;
      ret_valid_q  <= '0;
      ret_slot_q   <= '0;
      best_valid_q <= 1'b0;
      best_q       <= '0;
      best_mode_q  <= '0;
      best_rate_q  <= '0;
      c1_valid_q   <= 1'b0;
      entry_a_q    <= '0;
      entry_b_q    <= '0;
      two_q        <= 1'b0;
      rate_base_q  <= '0;
    end else if (clear_i) begin
      active_q    <= 1'b0;
      ret_valid_q <= '0;
      c1_valid_q  <= 1'b0;
    end else begin
      if (start_i) begin
        active_q     <= 1'b1;
        issue_q      <= '0;
        best_valid_q <= 1'b0;
        entry_a_q    <= entry_a_i;
        entry_b_q    <= entry_b_i;
        two_q        <= two_i;
        rate_base_q  <= rate_base_i;
      end else if (done_o) begin
        active_q <= 1'b0;
      end else if (issue) begin
        issue_q <= next_slot + 3'd1;
      end
      ret_valid_q <= {ret_valid_q[0], cost_en_o};
      ret_slot_q  <= {ret_slot_q[0], next_slot};
      c1_valid_q  <= ret_valid_q[1];
      // Least C1 wins, a tie keeping the earlier slot
      if (c1_valid_q && (!best_valid_q || c1_q < best_q)) begin
        best_valid_q <= 1'b1;
        best_q       <= c1_q;
        best_mode_q  <= c1_mode_q;
        best_rate_q  <= c1_rate_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    estimate_q <= slot_estimate;
    if (ret_valid_q[1]) begin
      c1_q      <= c1;
      c1_mode_q <= slot_mode[ret_slot];
      c1_rate_q <= cost_i;
    end
  end

endmodule : wv_md_tier
