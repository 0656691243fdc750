// =============================================================================
// wv_prob_div.sv : pipelined divider for count-derived probabilities
// =============================================================================

// Restoring division with one quotient bit a stage. The caller keeps the
// numerator below 512 times the divisor, so nine stages give the quotient.
module wv_prob_div #(
    parameter  int unsigned NUM_W  = 33,
    parameter  int unsigned DEN_W  = 25,
    parameter  int unsigned TAG_W  = 8,
    localparam int unsigned QUO_W  = 9,
    localparam int unsigned STAGES = QUO_W
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             in_valid_i,
    input  logic [NUM_W-1:0] in_num_i,
    input  logic [DEN_W-1:0] in_den_i,
    input  logic [TAG_W-1:0] in_tag_i,
    output logic             out_valid_o,
    output logic [QUO_W-1:0] out_quo_o,
    output logic [TAG_W-1:0] out_tag_o
);

  localparam int unsigned REM_W = NUM_W + 1;

  typedef struct packed {
    logic [REM_W-1:0] rem;
    logic [DEN_W-1:0] den;
    logic [QUO_W-1:0] quo;
    logic [TAG_W-1:0] tag;
  } div_stage_t;

  logic       [STAGES:0] stage_valid;
  div_stage_t [STAGES:0] stage;

  assign stage_valid[0] = in_valid_i;
  assign stage[0] = '{rem: REM_W'(in_num_i), den: in_den_i, quo: '0, tag: in_tag_i};

  for (genvar step = 0; step < STAGES; step++) begin : g_stage
    localparam int unsigned SHIFT = STAGES - 1 - step;
    logic       [REM_W-1:0] shifted_den;
    logic       [  REM_W:0] difference;
    div_stage_t             next;
    logic                   valid_q;
    div_stage_t             stage_q;

    assign shifted_den = REM_W'(stage[step].den) << SHIFT;
    assign difference  = {1'b0, stage[step].rem} - {1'b0, shifted_den};

    always_comb begin
      next = stage[step];
      if (!difference[REM_W]) begin
        next.rem        = difference[REM_W-1:0];
        next.quo[SHIFT] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else if (flush_i) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= stage_valid[step];
      end
    end

    always_ff @(posedge clk_i) begin
      if (stage_valid[step]) begin
        stage_q <= next;
      end
    end

    assign stage_valid[step+1] = valid_q;
    assign stage[step+1]       = stage_q;
  end

  assign out_valid_o = stage_valid[STAGES];
  assign out_quo_o   = stage[STAGES].quo;
  assign out_tag_o   = stage[STAGES].tag;

endmodule : wv_prob_div
