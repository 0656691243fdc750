// =============================================================================
// wv_me_sel_step.sv : block-row capture and lane step of a selection
// =============================================================================

module wv_me_sel_step
  import wv_pkg::*;
  import wv_me_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    // closed block rows of the two offset rows of a pass
    input  logic                                        capture_i,
    input  logic                                        group_i,
    input  logic        [         2:0]                  block_row_i,
    input  wv_me_pass_t                                 pass_i,
    input  logic        [GROUPS/2-1:0][BLOCK_SAD_W-1:0] sad_i,
    // the buffered row that the current step reads
    output logic                                        go_o,
    output logic                                        group_o,
    output logic        [         1:0]                  part_o,
    output logic        [         2:0]                  block_row_o,
    output wv_me_pass_t                                 pass_o,
    output logic        [GROUPS/2-1:0][BLOCK_SAD_W-1:0] sad_o,
    output logic                                        pending_o
);

  // ===========================================================================
  // Buffers of the two groups
  // ===========================================================================
  logic        [1:0][GROUPS/2-1:0][BLOCK_SAD_W-1:0] buf_sad_q;
  logic        [1:0][         2:0]                  buf_row_q;
  wv_me_pass_t [1:0]                                buf_pass_q;
  logic        [1:0]                                pending_q;
  logic        [2:0]                                step_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      buf_sad_q[group_i]  <= sad_i;
      buf_row_q[group_i]  <= block_row_i;
      buf_pass_q[group_i] <= pass_i;
    end
  end

  // ===========================================================================
  // Four steps a group, group 0 first
  // ===========================================================================
  assign group_o     = step_q[2];
  assign part_o      = step_q[1:0];
  assign go_o        = pending_q[group_o];
  assign block_row_o = buf_row_q[group_o];
  assign pass_o      = buf_pass_q[group_o];
  assign sad_o       = buf_sad_q[group_o];
  assign pending_o   = (pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      step_q    <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
      step_q    <= '0;
    end else begin
      for (int group = 0; group < 2; group++) begin
        if (capture_i && (group_i == 1'(group))) begin
          pending_q[group] <= 1'b1;
        end else if (go_o && (group_o == 1'(group)) && (part_o == 2'd3)) begin
          pending_q[group] <= 1'b0;
        end
      end
      if (go_o) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

endmodule : wv_me_sel_step
