// =============================================================================
// wv_tq_fwd_pass.sv : forward 1-D transform of a beat
// =============================================================================

module wv_tq_fwd_pass
  import wv_pkg::*;
  import wv_tq_pkg::*;
#(
    parameter bit          COLUMN = 1'b0,
    parameter int unsigned IN_W   = 16
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  wv_tq_meta_t  in_meta_i,
    input  wv_tq_lanes_t in_data_i,
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output wv_tq_meta_t  out_meta_o,
    output wv_tq_lanes_t out_data_o
);

  // Blocks of 4x4 and 8x8 take the short path and never reach this pass. A
  // beat holds two rows of a 16x16 block or one row of a 32x32 block.
  localparam int unsigned STAGES = 13;
  localparam int unsigned HALF = LANES / 2;
  localparam int unsigned VALUE_W = COLUMN ? 20 : 18;
  localparam int unsigned ROW_GAIN = 2;

  typedef logic signed [VALUE_W-1:0] value_t;
  typedef logic [HALF-1:0][VALUE_W-1:0] half_t;

  logic                     advance;
  logic        [STAGES-1:0] valid_q;
  wv_tq_meta_t [STAGES-1:0] meta_q;

  assign advance = !valid_q[STAGES-1] || out_ready_i;
  assign in_ready_o = advance;

  // ===========================================================================
  // Stage 1, input scale and the fold of the 32-point DCT
  // ===========================================================================
  value_t [LANES-1:0] sample;
  half_t              low1_q;
  half_t              high1_q;
  half_t              diff1_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (COLUMN) begin
        sample[lane] = VALUE_W'($signed(in_data_i[lane][IN_W-1:0]));
      end else begin
        sample[lane] = VALUE_W'($signed(in_data_i[lane][IN_W-1:0])) <<< ROW_GAIN;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int n = 0; n < HALF; n++) begin
        if (in_meta_i.tx_size == TX_32X32) begin
          low1_q[n] <= sample[n] + sample[LANES-1-n];
        end else begin
          low1_q[n] <= sample[n];
        end
        high1_q[n]        <= sample[HALF+n];
        diff1_q[HALF-1-n] <= sample[n] - sample[LANES-1-n];
      end
    end
  end

  // ===========================================================================
  // Stages 2 to 12, transforms
  // ===========================================================================
  // The low DCT is the even half of the 32-point DCT as well
  half_t dct_low10;
  half_t dct_high10;
  half_t adst_low9;
  half_t adst_high9;
  half_t odd12;
  half_t dct_low_q  [2];
  half_t dct_high_q [2];
  half_t adst_low_q [3];
  half_t adst_high_q[3];

  wv_tq_fdct16 #(
      .VALUE_W(VALUE_W)
  ) u_dct_low (
      .clk_i     (clk_i),
      .advance_i (advance),
      .in_data_i (low1_q),
      .out_data_o(dct_low10)
  );

  wv_tq_fdct16 #(
      .VALUE_W(VALUE_W)
  ) u_dct_high (
      .clk_i     (clk_i),
      .advance_i (advance),
      .in_data_i (high1_q),
      .out_data_o(dct_high10)
  );

  wv_tq_fadst16 #(
      .VALUE_W(VALUE_W)
  ) u_adst_low (
      .clk_i     (clk_i),
      .advance_i (advance),
      .in_data_i (low1_q),
      .out_data_o(adst_low9)
  );

  wv_tq_fadst16 #(
      .VALUE_W(VALUE_W)
  ) u_adst_high (
      .clk_i     (clk_i),
      .advance_i (advance),
      .in_data_i (high1_q),
      .out_data_o(adst_high9)
  );

  wv_tq_fdct32_odd #(
      .VALUE_W(VALUE_W)
  ) u_odd32 (
      .clk_i     (clk_i),
      .advance_i (advance),
      .in_data_i (diff1_q),
      .out_data_o(odd12)
  );

  // Delays to stage 12
  always_ff @(posedge clk_i) begin
    if (advance) begin
      dct_low_q[0]   <= dct_low10;
      dct_low_q[1]   <= dct_low_q[0];
      dct_high_q[0]  <= dct_high10;
      dct_high_q[1]  <= dct_high_q[0];
      adst_low_q[0]  <= adst_low9;
      adst_low_q[1]  <= adst_low_q[0];
      adst_low_q[2]  <= adst_low_q[1];
      adst_high_q[0] <= adst_high9;
      adst_high_q[1] <= adst_high_q[0];
      adst_high_q[2] <= adst_high_q[1];
    end
  end

  // ===========================================================================
  // Stage 13, kind select, scale and saturation
  // ===========================================================================
  wv_tx_size_e  last_size;
  wv_tx_type_e  last_type;
  logic         last_adst;
  wv_tq_lanes_t result;
  wv_tq_lanes_t result_q;

  assign last_size = meta_q[STAGES-2].tx_size;
  assign last_type = meta_q[STAGES-2].tx_type;
  assign last_adst = COLUMN ? vert_adst(last_size, last_type) : horz_adst(last_size, last_type);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      value_t value;
      value_t scaled;
      if (last_size == TX_32X32) begin
        value = (lane % 2 == 0) ? $signed(dct_low_q[1][lane/2]) : $signed(odd12[lane/2]);
      end else if (last_adst) begin
        value = (lane < HALF) ? $signed(adst_low_q[2][lane]) : $signed(adst_high_q[2][lane-HALF]);
      end else begin
        value = (lane < HALF) ? $signed(dct_low_q[1][lane]) : $signed(dct_high_q[1][lane-HALF]);
      end

      if (last_size == TX_32X32) begin
        if (COLUMN) begin
          scaled = (value + value_t'(1) + value_t'(value < 0)) >>> 2;
        end else begin
          scaled = (value + value_t'(1) + value_t'(value > 0)) >>> 2;
        end
      end else if (COLUMN) begin
        scaled = value;
      end else begin
        scaled = (value + value_t'(1)) >>> 2;
      end

      if (scaled > 32767) begin
        result[lane] = 16'sd32767;
      end else if (scaled < -32767) begin
        result[lane] = -16'sd32767;
      end else begin
        result[lane] = ELEM_W'(scaled);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      result_q <= result;
    end
  end

  // ===========================================================================
  // Valid and block fields
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      meta_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[STAGES-2:0], in_valid_i};
      meta_q  <= {meta_q[STAGES-2:0], in_meta_i};
    end
  end

  assign out_valid_o = valid_q[STAGES-1];
  assign out_meta_o  = meta_q[STAGES-1];
  assign out_data_o  = result_q;

endmodule : wv_tq_fwd_pass
