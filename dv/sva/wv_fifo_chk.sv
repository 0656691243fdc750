// =============================================================================
// wv_fifo_chk.sv : FIFO handshake and level assertions
// =============================================================================

module wv_fifo_chk #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               push_valid_i,
    input logic               push_ready_o,
    input logic [  WIDTH-1:0] push_data_i,
    input logic               pop_valid_o,
    input logic               pop_ready_i,
    input logic [  WIDTH-1:0] pop_data_o,
    input logic [LEVEL_W-1:0] level_o,
    input logic [  PTR_W-1:0] wr_ptr_q,
    input logic [  PTR_W-1:0] rd_ptr_q
);

  // Pointers stay inside the storage, which need not be a power of two
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(wr_ptr_q) < DEPTH && 32'(rd_ptr_q) < DEPTH);

  // Level bound
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_o <= LEVEL_W'(DEPTH));

  // Stable head while it waits
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_valid_o && !pop_ready_i && !clear_i |=> pop_valid_o && $stable(
      pop_data_o
  ));

  // Level follows the handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> level_o == $past(
      level_o
  ) + LEVEL_W'($past(
      push_valid_i && push_ready_o
  )) - LEVEL_W'($past(
      pop_valid_o && pop_ready_i
  )));

endmodule : wv_fifo_chk

bind wv_fifo wv_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wv_fifo_chk (.*);
