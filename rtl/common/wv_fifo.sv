// =============================================================================
// wv_fifo.sv : flop FIFO with valid and ready on both sides
// =============================================================================

module wv_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output logic [  WIDTH-1:0] pop_data_o,
    output logic [LEVEL_W-1:0] level_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned POW2_SLOTS = 1 << PTR_W;

  // Storage is rounded up to a power of two, so that the read select has no
  // word past its end, unless that takes it over the flop storage limit of
  // synthesis. The pointers wrap at DEPTH - 1 either way.
  localparam int unsigned SLOTS = (POW2_SLOTS * WIDTH <= FLOP_LIMIT_BITS) ? POW2_SLOTS : DEPTH;

  logic [  WIDTH-1:0] mem_q    [SLOTS];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic               push;
  logic               pop;

  assign push_ready_o = (level_q != LEVEL_W'(DEPTH));
  assign pop_valid_o  = (level_q != '0);
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign pop_data_o   = mem_q[rd_ptr_q];
  assign level_o      = level_q;

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // Pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push != pop) begin
        level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
      end
    end
  end

endmodule : wv_fifo
