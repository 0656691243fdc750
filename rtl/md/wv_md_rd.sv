// =============================================================================
// wv_md_rd.sv : mode rate lookups and rate-distortion choice
// =============================================================================

module wv_md_rd
  import wv_pkg::*;
  import wv_quant_pkg::*;
  import wv_md_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic [   RDMULT_W-1:0]             rdmult_i,
    // mode cost fetch
    input  logic                               fetch_i,
    input  logic [COST_ADDR_W-1:0]             fetch_ybase_i,
    input  logic [            2:0][       3:0] fetch_ymodes_i,
    input  logic                               fetch_uv_i,
    input  logic [            2:0][       3:0] fetch_uvmodes_i,
    output logic                               fetch_busy_o,
    // cost table
    output logic                               cost_en_o,
    output logic [COST_ADDR_W-1:0]             cost_addr_o,
    input  logic [     COST_W-1:0]             cost_i,
    // decision among three candidates
    input  logic                               decide_i,
    input  logic                               decide_chroma_i,
    input  logic [            1:0]             decide_row_i,
    input  logic [            2:0][DIST_W-1:0] dist_i,
    input  logic [            2:0][RATE_W-1:0] rate_i,
    output logic                               done_o,
    output logic [            1:0]             best_o
);

  // ===========================================================================
  // Cost fetch
  // ===========================================================================
  // Three Y mode costs, then, when asked, the UV mode cost of each UV
  // candidate after each Y candidate ([row = Y candidate][UV candidate]).
  localparam int unsigned FETCH_STEPS = 12;

  logic [            3:0]                         step_q;
  logic                                           active_q;
  logic                                           with_uv_q;
  logic [COST_ADDR_W-1:0]                         ybase_q;
  logic [            2:0][       3:0]             ymodes_q;
  logic [            2:0][       3:0]             uvmodes_q;
  logic [            1:0][       3:0]             ret_step_q;
  logic [            1:0]                         ret_valid_q;
  logic [            2:0][COST_W-1:0]             ycost_q;
  logic [            2:0][       2:0][COST_W-1:0] uvcost_q;
  logic [            1:0]                         row;
  logic [            1:0]                         column;
  logic [            3:0]                         last_step;

  assign last_step = with_uv_q ? 4'(FETCH_STEPS - 1) : 4'd2;
  assign row = (step_q < 4'd6) ? 2'd0 : (step_q < 4'd9) ? 2'd1 : 2'd2;
  assign column    = 2'((step_q < 4'd6) ? step_q - 4'd3 : (step_q < 4'd9) ? step_q - 4'd6 : step_q - 4'd9);

  assign cost_en_o = active_q;
  always_comb begin
    if (step_q < 4'd3) begin
      cost_addr_o = ybase_q + COST_ADDR_W'(ymodes_q[2'(step_q)]);
    end else begin
      cost_addr_o = COST_ADDR_W'(COST_UV_MODE) + COST_ADDR_W'({ymodes_q[row], uvmodes_q[column]});
    end
  end

  assign fetch_busy_o = active_q || (|ret_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= '0;
      active_q    <= 1'b0;
      with_uv_q   <= 1'b0;
      ybase_q     <= '0;
      ymodes_q    <= '0;
      uvmodes_q   <= '0;
      ret_step_q  <= '0;
      ret_valid_q <= '0;
    end else if (clear_i) begin
      active_q    <= 1'b0;
      ret_valid_q <= '0;
    end else begin
      ret_valid_q <= {ret_valid_q[0], active_q};
      ret_step_q  <= {ret_step_q[0], step_q};
      if (fetch_i) begin
        step_q    <= '0;
        active_q  <= 1'b1;
        with_uv_q <= fetch_uv_i;
        ybase_q   <= fetch_ybase_i;
        ymodes_q  <= fetch_ymodes_i;
        uvmodes_q <= fetch_uvmodes_i;
      end else if (active_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == last_step) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Costs return two cycles after their read
  logic [1:0] ret_row;
  logic [1:0] ret_column;

  assign ret_row = (ret_step_q[1] < 4'd6) ? 2'd0 : (ret_step_q[1] < 4'd9) ? 2'd1 : 2'd2;
  assign ret_column = 2'((ret_step_q[1] < 4'd6) ? ret_step_q[1] - 4'd3
                       : (ret_step_q[1] < 4'd9) ? ret_step_q[1] - 4'd6 : ret_step_q[1] - 4'd9);

  always_ff @(posedge clk_i) begin
    if (ret_valid_q[1]) begin
      if (ret_step_q[1] < 4'd3) begin
        ycost_q[2'(ret_step_q[1])] <= cost_i;
      end else begin
        uvcost_q[ret_row][ret_column] <= cost_i;
      end
    end
  end

  // ===========================================================================
  // Cost of each candidate and the least of three
  // ===========================================================================
  // J = ((R * rdmult + 128) >> 8) + (D << 7). The product is split in three
  // 8-bit slices of rdmult to keep each stage to one narrow multiply.
  localparam int unsigned SLICE_W = 8;
  localparam int unsigned SLICES = 3;
  localparam int unsigned PART_W = RATE_W + SLICE_W;
  localparam int unsigned PRODUCT_W = RATE_W + RDMULT_W;

  logic [4:0]                                  valid_q;
  logic [2:0][                     RATE_W-1:0] rate_q;
  logic [2:0][                     DIST_W-1:0] dist_s0_q;
  logic [2:0][                     DIST_W-1:0] dist_s1_q;
  logic [2:0][                     DIST_W-1:0] dist_s2_q;
  logic [2:0][SLICES-1:0][PART_W-1:0]          part_q;
  logic [SLICES*SLICE_W-1:0]                   multiplier;
  logic [2:0][                  PRODUCT_W-1:0] product_q;
  logic [2:0][                   COST_J_W-1:0] j_q;
  logic                                        j1_below_j0_q;
  logic                                        j2_below_j0_q;
  logic                                        j2_below_j1_q;
  logic [2:0][                     COST_W-1:0] mode_cost;

  assign multiplier = (SLICES * SLICE_W)'(rdmult_i);

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      mode_cost[k] = decide_chroma_i ? uvcost_q[decide_row_i][k] : ycost_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], decide_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide_i) begin
      for (int k = 0; k < 3; k++) begin
        rate_q[k]    <= rate_i[k] + RATE_W'(mode_cost[k]);
        dist_s0_q[k] <= dist_i[k];
      end
    end
    if (valid_q[0]) begin
      for (int k = 0; k < 3; k++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          part_q[k][slice] <= PART_W'(rate_q[k]) * PART_W'(multiplier[slice*SLICE_W+:SLICE_W]);
        end
        dist_s1_q[k] <= dist_s0_q[k];
      end
    end
    if (valid_q[1]) begin
      for (int k = 0; k < 3; k++) begin
        product_q[k] <= PRODUCT_W'(part_q[k][0]) + (PRODUCT_W'(part_q[k][1]) << SLICE_W)
                        + (PRODUCT_W'(part_q[k][2]) << (2 * SLICE_W));
        dist_s2_q[k] <= dist_s1_q[k];
      end
    end
    if (valid_q[2]) begin
      for (int k = 0; k < 3; k++) begin
        j_q[k] <= COST_J_W'((PRODUCT_W'(128) + product_q[k]) >> 8) + (COST_J_W'(dist_s2_q[k]) << 7);
      end
    end
    if (valid_q[3]) begin
      j1_below_j0_q <= j_q[1] < j_q[0];
      j2_below_j0_q <= j_q[2] < j_q[0];
      j2_below_j1_q <= j_q[2] < j_q[1];
    end
  end

  // Ties go to the earlier candidate
  assign done_o = valid_q[4];
  assign best_o = j1_below_j0_q ? (j2_below_j1_q ? 2'd2 : 2'd1) : (j2_below_j0_q ? 2'd2 : 2'd0);

endmodule : wv_md_rd
