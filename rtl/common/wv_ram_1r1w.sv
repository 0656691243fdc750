// =============================================================================
// wv_ram_1r1w.sv : one read, one write port RAM wrapper
// =============================================================================

// A read of the address written in the same cycle returns the old word.
module wv_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam bit USE_FLOPS = (BITS <= 4096);
  localparam int unsigned MACRO_WIDTH = 64;

  // Deep arrays stack 64-word register files. The 128-word register file of
  // the platform has its power stripes 24 nm from its signal pins, and the
  // router left shorts and end-of-line faults at those pins.
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    logic [      (1<<ROW_W)-1:0][COLS*MACRO_WIDTH-1:0] tile_rdata;
    logic [COLS*MACRO_WIDTH-1:0]                       wdata_wide;
    logic [           ROW_W-1:0]                       wrow_sel;
    logic [           ROW_W-1:0]                       rrow_sel;
    logic [           ROW_W-1:0]                       rrow_sel_q;

    assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata_i);
    if (ROWS > 1) begin : g_row_sel
      assign wrow_sel = ROW_W'(waddr_i >> MACRO_AW);
      assign rrow_sel = ROW_W'(raddr_i >> MACRO_AW);
    end else begin : g_row_one
      assign wrow_sel = '0;
      assign rrow_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_sel_q <= rrow_sel;
      end
    end

    // Rows past the last macro read as zero, so the select never leaves the array
    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_pad
      assign tile_rdata[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic tile_wen;
        logic tile_ren;
        assign tile_wen = we_i && (wrow_sel == ROW_W'(row));
        assign tile_ren = re_i && (rrow_sel == ROW_W'(row));
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (tile_wen),
            .waddr_in (MACRO_AW'(waddr_i)),
            .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (tile_ren),
            .raddr_in (MACRO_AW'(raddr_i)),
            .rdata_out(tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata_o = WIDTH'(tile_rdata[rrow_sel_q]);

  end

endmodule : wv_ram_1r1w
