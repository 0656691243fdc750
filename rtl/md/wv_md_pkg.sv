// =============================================================================
// wv_md_pkg.sv : mode decision types and helpers
// =============================================================================

package wv_md_pkg;

  import wv_pkg::*;

  // ===========================================================================
  // Candidate bank read port
  // ===========================================================================
  // Entries as the intra estimation unit writes them: three candidates of
  // a 4-bit mode and a 24-bit cost, best first.
  localparam int unsigned CAND_W = 84;
  localparam int unsigned CAND_ADDR_W = 9;
  localparam int unsigned CAND_BANK_W = 1;
  localparam int unsigned CAND_STRIDE = 28;

  // First luma entry of each level, 64x64 down to 4x4
  function automatic logic [CAND_ADDR_W-1:0] cand_luma_base(input logic [2:0] level);
    unique case (level)
      3'd0: return CAND_ADDR_W'(340);
      3'd1: return CAND_ADDR_W'(336);
      3'd2: return CAND_ADDR_W'(320);
      3'd3: return CAND_ADDR_W'(256);
      default: return CAND_ADDR_W'(0);
    endcase
  endfunction

  // First chroma entry for each luma level, 64x64 down to 8x8
  function automatic logic [CAND_ADDR_W-1:0] cand_chroma_base(input logic [2:0] level);
    unique case (level)
      3'd0: return CAND_ADDR_W'(428);
      3'd1: return CAND_ADDR_W'(424);
      3'd2: return CAND_ADDR_W'(408);
      default: return CAND_ADDR_W'(344);
    endcase
  endfunction

  // Entry of read number count of a block: luma entries, then its chroma
  // entry (a BLOCK_4X4 reads its four 4x4 entries and the chroma of its 8x8)
  function automatic logic [CAND_ADDR_W-1:0] cand_read_addr(
      input logic [2:0] level, input logic is4x4, input logic [2:0] node_r,
      input logic [2:0] node_c, input logic [2:0] count);
    logic [7:0] index;
    logic       chroma;
    unique case (level)
      3'd0: index = '0;
      3'd1: index = 8'({node_r[2], node_c[2]});
      3'd2: index = 8'({node_r[2:1], node_c[2:1]});
      default: index = 8'({node_r, node_c});
    endcase
    chroma = is4x4 ? (count == 3'd4) : (count == 3'd1);
    if (chroma) begin
      return cand_chroma_base(level) + CAND_ADDR_W'(index);
    end else if (is4x4) begin
      return cand_luma_base(3'd4) + CAND_ADDR_W'({node_r, count[1], node_c, count[0]});
    end
    return cand_luma_base(level) + CAND_ADDR_W'(index);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the estimation costs are not used
  function automatic logic [11:0] cand_modes(input logic [CAND_W-1:0] entry);
    return {entry[2*CAND_STRIDE+:4], entry[CAND_STRIDE+:4], entry[3:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Geometry inside the SB
  // ===========================================================================
  localparam int unsigned PIX_W = 6;  // pixel position inside an SB plane
  localparam int unsigned SUB_W = 2;  // sub-access of a beat
  localparam int unsigned TXB_BEAT_W = 5;
  localparam int unsigned SSE_W = 32;
  localparam int unsigned EOB_W = 11;

  // ===========================================================================
  // Rate and distortion
  // ===========================================================================
  localparam int unsigned COST_ADDR_W = 16;
  localparam int unsigned COST_W = 16;  // 1/256 bit
  localparam int unsigned COST_Y_MODE = 18432;  // + (above * 10 + left) * 16 + mode
  localparam int unsigned COST_UV_MODE = 20032;  // + y mode * 16 + uv mode
  localparam int unsigned TQ_RATE_W = 20;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned DIST_W = SSE_W + 2;
  localparam int unsigned RDMULT_W = 23;
  localparam int unsigned COST_J_W = 48;

  // One transform block as the engine sees it
  typedef struct packed {
    wv_plane_e           plane;
    wv_tx_size_e         tx_size;
    wv_tx_type_e         tx_type;
    wv_pred_mode_e       mode;
    logic [PIX_W-1:0]    x;
    logic [PIX_W-1:0]    y;
    logic                above_right;  // 4x4 left column of a BLOCK_4X4
    logic                edge_update;  // recon feeds the working edges
    logic                src_reuse;    // same source beats as the command before
    logic                keep;         // results are kept in slot
    logic                replay;       // results come from slot, not the transform
    logic [3:0]          slot;
    logic                final_pass;
    logic [1:0]          nz_ctx;
    logic [QINDEX_W-1:0] qindex;
  } wv_md_txb_t;

  // Beats of a transform block
  function automatic logic [TXB_BEAT_W-1:0] txb_last_beat(input wv_tx_size_e tx);
    unique case (tx)
      TX_4X4:   return TXB_BEAT_W'(0);
      TX_8X8:   return TXB_BEAT_W'(1);
      TX_16X16: return TXB_BEAT_W'(7);
      default:  return TXB_BEAT_W'(31);
    endcase
  endfunction

  // Sub-accesses of a beat: luma 16x16 and 32x32 rows are one source word
  // each, every other beat takes four.
  function automatic logic [SUB_W-1:0] txb_last_sub(input wv_plane_e plane, input wv_tx_size_e tx);
    return (plane == PLANE_Y && (tx == TX_16X16 || tx == TX_32X32)) ? 2'd1 : 2'd3;
  endfunction

  // Row, column, first lane and byte count of one sub-access
  typedef struct packed {
    logic [PIX_W-1:0] row;
    logic [PIX_W-1:0] col;
    logic [4:0]       lane;
    logic [4:0]       bytes;  // 4, 8 or 16
  } wv_md_sub_t;

  function automatic wv_md_sub_t txb_sub(
      input wv_plane_e plane, input wv_tx_size_e tx, input logic [PIX_W-1:0] x,
      input logic [PIX_W-1:0] y, input logic [TXB_BEAT_W-1:0] beat, input logic [SUB_W-1:0] sub);
    wv_md_sub_t access;
    access.col = x;
    if (plane == PLANE_Y) begin
      unique case (tx)
        TX_4X4: begin
          access.row   = y + PIX_W'(sub);
          access.lane  = 5'(sub) << 2;
          access.bytes = 5'd4;
        end
        TX_8X8: begin
          access.row   = y + (PIX_W'(beat) << 2) + PIX_W'(sub);
          access.lane  = 5'(sub) << 3;
          access.bytes = 5'd8;
        end
        TX_16X16: begin
          access.row   = y + (PIX_W'(beat) << 1) + PIX_W'(sub[0]);
          access.lane  = 5'(sub[0]) << 4;
          access.bytes = 5'd16;
        end
        default: begin
          access.row   = y + PIX_W'(beat);
          access.col   = x + (PIX_W'(sub[0]) << 4);
          access.lane  = 5'(sub[0]) << 4;
          access.bytes = 5'd16;
        end
      endcase
    end else begin
      unique case (tx)
        TX_4X4: begin
          access.row   = y + PIX_W'(sub);
          access.lane  = 5'(sub) << 2;
          access.bytes = 5'd4;
        end
        TX_8X8: begin
          access.row   = y + (PIX_W'(beat) << 2) + PIX_W'(sub);
          access.lane  = 5'(sub) << 3;
          access.bytes = 5'd8;
        end
        TX_16X16: begin
          access.row   = y + (PIX_W'(beat) << 1) + PIX_W'(sub[1]);
          access.col   = x + (PIX_W'(sub[0]) << 3);
          access.lane  = 5'(sub) << 3;
          access.bytes = 5'd8;
        end
        default: begin
          access.row   = y + PIX_W'(beat);
          access.col   = x + (PIX_W'(sub) << 3);
          access.lane  = 5'(sub) << 3;
          access.bytes = 5'd8;
        end
      endcase
    end
    return access;
  endfunction

  // ===========================================================================
  // Decoder tables
  // ===========================================================================
  function automatic wv_tx_type_e intra_tx_type(input wv_pred_mode_e mode);
    unique case (mode)
      V_PRED, D117_PRED, D63_PRED:  return TX_ADST_DCT;
      H_PRED, D153_PRED, D207_PRED: return TX_DCT_ADST;
      D135_PRED, TM_PRED:           return TX_ADST_ADST;
      default:                      return TX_DCT_DCT;
    endcase
  endfunction

  // Partition context value left by a block of each level (4 is BLOCK_4X4)
  function automatic logic [3:0] part_ctx_value(input logic [2:0] level);
    unique case (level)
      3'd0: return 4'h0;
      3'd1: return 4'h8;
      3'd2: return 4'hC;
      3'd3: return 4'hE;
      default: return 4'hF;
    endcase
  endfunction

  // Morton index of a 4x4 unit
  function automatic logic [7:0] morton4(input logic [3:0] row4, input logic [3:0] col4);
    return {row4[3], col4[3], row4[2], col4[2], row4[1], col4[1], row4[0], col4[0]};
  endfunction

  // ===========================================================================
  // Line buffer words
  // ===========================================================================
  localparam int unsigned LB_PIX_ADDR_W = 9;

  typedef struct packed {
    logic [7:0]       nz_v;
    logic [7:0]       nz_u;
    logic [15:0]      nz_y;
    logic [15:0][3:0] mode;
    logic [7:0]       skip;
    logic [7:0][3:0]  part;
  } wv_md_ctx_row_t;

endpackage : wv_md_pkg
