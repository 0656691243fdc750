// =============================================================================
// wv_tq_rate_store.sv : scan-ordered token store, four blocks
// =============================================================================

module wv_tq_rate_store
  import wv_pkg::*;
  import wv_tq_rate_pkg::*;
(
    input  logic                           clk_i,
    // Raster beat
    input  logic                           wr_en_i,
    input  logic          [           1:0] wr_buf_i,
    input  wv_tx_size_e                    wr_size_i,
    input  wv_scan_kind_e                  wr_kind_i,
    input  logic          [   CHUNK_W-1:0] wr_beat_i,
    input  wv_rate_pos_t  [RATE_LANES-1:0] wr_data_i,
    // Scan chunk
    input  logic          [           1:0] rd_buf_i,
    input  logic          [   CHUNK_W-1:0] rd_chunk_i,
    output wv_rate_pos_t  [RATE_LANES-1:0] rd_data_o
);

  // Three buffers take any block, the fourth only blocks of 4x4 and 8x8
  localparam int unsigned LARGE_BUFS = 3;
  localparam int unsigned SMALL_ENTRIES = 64;

  wv_rate_pos_t [   LARGE_BUFS-1:0][STORE_ENTRIES-1:0] large_q;
  wv_rate_pos_t [SMALL_ENTRIES-1:0]                    small_q;

  // ===========================================================================
  // Writes
  // ===========================================================================
  // Scan position e of every size and scan is written from one fixed lane in
  // one fixed beat, so each entry selects among at most ten lanes.
  for (genvar entry = 0; entry < STORE_ENTRIES; entry++) begin : g_entry
    localparam int unsigned R32 = 32'(RASTER32[entry]);
    localparam int unsigned R16D = 32'(RASTER16_DEFAULT[entry]);
    localparam int unsigned R16R = 32'(RASTER16_ROW[entry]);
    localparam int unsigned R16C = 32'(RASTER16_COL[entry]);
    localparam int unsigned R8D = 32'(RASTER8_DEFAULT[entry]);
    localparam int unsigned R8R = 32'(RASTER8_ROW[entry]);
    localparam int unsigned R8C = 32'(RASTER8_COL[entry]);
    localparam int unsigned R4D = 32'(RASTER4_DEFAULT[entry]);
    localparam int unsigned R4R = 32'(RASTER4_ROW[entry]);
    localparam int unsigned R4C = 32'(RASTER4_COL[entry]);

    logic         entry_we;
    wv_rate_pos_t entry_data;

    always_comb begin
      entry_we   = 1'b0;
      entry_data = wr_data_i[R32%RATE_LANES];
      unique case (wr_size_i)
        TX_32X32: begin
          entry_we   = (wr_beat_i == CHUNK_W'(R32 / RATE_LANES));
          entry_data = wr_data_i[R32%RATE_LANES];
        end
        TX_16X16: begin
          if (entry < 256) begin
            unique case (wr_kind_i)
              SCAN_ROW: begin
                entry_we   = (wr_beat_i == CHUNK_W'(R16R / RATE_LANES));
                entry_data = wr_data_i[R16R%RATE_LANES];
              end
              SCAN_COL: begin
                entry_we   = (wr_beat_i == CHUNK_W'(R16C / RATE_LANES));
                entry_data = wr_data_i[R16C%RATE_LANES];
              end
              default: begin
                entry_we   = (wr_beat_i == CHUNK_W'(R16D / RATE_LANES));
                entry_data = wr_data_i[R16D%RATE_LANES];
              end
            endcase
          end
        end
        TX_8X8: begin
          if (entry < 64) begin
            unique case (wr_kind_i)
              SCAN_ROW: begin
                entry_we   = (wr_beat_i == CHUNK_W'(R8R / RATE_LANES));
                entry_data = wr_data_i[R8R%RATE_LANES];
              end
              SCAN_COL: begin
                entry_we   = (wr_beat_i == CHUNK_W'(R8C / RATE_LANES));
                entry_data = wr_data_i[R8C%RATE_LANES];
              end
              default: begin
                entry_we   = (wr_beat_i == CHUNK_W'(R8D / RATE_LANES));
                entry_data = wr_data_i[R8D%RATE_LANES];
              end
            endcase
          end
        end
        default: begin
          if (entry < 16) begin
            entry_we = 1'b1;
            unique case (wr_kind_i)
              SCAN_ROW: entry_data = wr_data_i[R4R];
              SCAN_COL: entry_data = wr_data_i[R4C];
              default:  entry_data = wr_data_i[R4D];
            endcase
          end
        end
      endcase
    end

    for (genvar buffer = 0; buffer < LARGE_BUFS; buffer++) begin : g_buf
      always_ff @(posedge clk_i) begin
        if (wr_en_i && (wr_buf_i == 2'(buffer)) && entry_we) begin
          large_q[buffer][entry] <= entry_data;
        end
      end
    end

    if (entry < SMALL_ENTRIES) begin : g_small
      always_ff @(posedge clk_i) begin
        if (wr_en_i && (wr_buf_i == 2'(LARGE_BUFS)) && entry_we) begin
          small_q[entry] <= entry_data;
        end
      end
    end
  end

  // ===========================================================================
  // Reads, 32 consecutive scan positions
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < RATE_LANES; lane++) begin
      unique case (rd_buf_i)
        2'd0:    rd_data_o[lane] = large_q[0][{rd_chunk_i, 5'(lane)}];
        2'd1:    rd_data_o[lane] = large_q[1][{rd_chunk_i, 5'(lane)}];
        2'd2:    rd_data_o[lane] = large_q[2][{rd_chunk_i, 5'(lane)}];
        default: rd_data_o[lane] = small_q[{rd_chunk_i[0], 5'(lane)}];
      endcase
    end
  end

endmodule : wv_tq_rate_store
