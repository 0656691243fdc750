// =============================================================================
// wv_rc_mul.sv : sequential shift-add multiplier
// =============================================================================

module wv_rc_mul
  import wv_rc_pkg::*;
#(
    parameter int unsigned MULTIPLICAND_W = 21,
    parameter int unsigned MULTIPLIER_W   = 26
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic                        step_i,
    input  logic   [MULTIPLICAND_W-1:0] multiplicand_i,
    input  logic   [  MULTIPLIER_W-1:0] multiplier_i,
    output level_t                      product_o
);

  localparam int unsigned HIGH_W = MULTIPLICAND_W + 1;

  // Shift-add from the low multiplier bit, so each step adds a multiplicand width only
  logic [MULTIPLICAND_W-1:0] multiplicand_q;
  logic [  MULTIPLIER_W-1:0] multiplier_q;
  logic [        HIGH_W-1:0] high_q;
  logic [  MULTIPLIER_W-1:0] low_q;
  logic [        HIGH_W-1:0] sum;

  assign sum = high_q + (multiplier_q[0] ? HIGH_W'(multiplicand_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiplicand_q <= '0;
      multiplier_q   <= '0;
      high_q         <= '0;
      low_q          <= '0;
    end else if (start_i) begin
      multiplicand_q <= multiplicand_i;
      multiplier_q   <= multiplier_i;
      high_q         <= '0;
      low_q          <= '0;
    end else if (step_i) begin
      multiplier_q <= multiplier_q >> 1;
      high_q       <= sum >> 1;
      low_q        <= {sum[0], low_q[MULTIPLIER_W-1:1]};
    end
  end

  assign product_o = LEVEL_W'({high_q, low_q});

endmodule : wv_rc_mul
