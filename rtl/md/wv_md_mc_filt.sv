// =============================================================================
// wv_md_mc_filt.sv : sixteen lanes of the 8-tap interpolation filter
// =============================================================================

module wv_md_mc_filt
  import wv_md_mc_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        en_i,
    input  wv_md_mc_taps_t                              taps_i,
    input  logic           [MC_LANES-1:0][MC_TAPS-1:0][7:0] pix_i,
    output logic           [MC_LANES-1:0][        7:0] pix_o
);

  // ===========================================================================
  // Products and half sums, registered
  // ===========================================================================
  logic signed [MC_HALF_W-1:0] half_d[MC_LANES][2];
  logic signed [MC_HALF_W-1:0] half_q[MC_LANES][2];

  always_comb begin
    for (int lane = 0; lane < MC_LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        half_d[lane][part] = '0;
        for (int t = 4 * part; t < 4 * part + 4; t++) begin
          half_d[lane][part] = half_d[lane][part]
                             + MC_HALF_W'($signed(taps_i[t]) * $signed({1'b0, pix_i[lane][t]}));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      half_q <= half_d;
    end
  end

  // ===========================================================================
  // Sum, round and clip
  // ===========================================================================
  logic signed [MC_SUM_W-1:0] sum[MC_LANES];

  always_comb begin
    for (int lane = 0; lane < MC_LANES; lane++) begin
      sum[lane] = (MC_SUM_W'(half_q[lane][0]) + MC_SUM_W'(half_q[lane][1]) + MC_SUM_W'(64)) >>> 7;
      if (sum[lane][MC_SUM_W-1]) begin
        pix_o[lane] = 8'd0;
      end else if (sum[lane][MC_SUM_W-2:8] != '0) begin
        pix_o[lane] = 8'd255;
      end else begin
        pix_o[lane] = sum[lane][7:0];
      end
    end
  end

endmodule : wv_md_mc_filt
