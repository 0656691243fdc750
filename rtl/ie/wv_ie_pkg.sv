// =============================================================================
// wv_ie_pkg.sv : intra estimation types and constants
// =============================================================================

package wv_ie_pkg;
  import wv_pkg::*;

  // ===========================================================================
  // Candidate table
  // ===========================================================================
  localparam int unsigned IE_COST_W = 24;
  localparam int unsigned IE_CANDS = 3;
  localparam int unsigned CAND_BANKS = 2;
  localparam int unsigned CAND_ENTRY_W = 9;
  localparam int unsigned CAND_ADDR_W = 10;
  localparam int unsigned CAND_ENTRIES = 426;

  typedef struct packed {
    logic [IE_COST_W-1:0] cost;
    wv_pred_mode_e        mode;
  } wv_ie_cand_entry_t;

  typedef wv_ie_cand_entry_t [IE_CANDS-1:0] wv_ie_cand_t;

  // Entry bases inside a bank
  localparam int unsigned ENTRY_Y4 = 0;
  localparam int unsigned ENTRY_Y8 = 256;
  localparam int unsigned ENTRY_Y16 = 320;
  localparam int unsigned ENTRY_Y32 = 336;
  localparam int unsigned ENTRY_Y64 = 340;
  localparam int unsigned ENTRY_UV4 = 344;
  localparam int unsigned ENTRY_UV8 = 408;
  localparam int unsigned ENTRY_UV16 = 424;
  localparam int unsigned ENTRY_UV32 = 428;

  // ===========================================================================
  // Estimation lanes
  // ===========================================================================
  localparam int unsigned IE_PRED_UNITS = 5;  // modes per pass
  localparam int unsigned IE_LANES = 32;
  localparam int unsigned RES_W = 9;
  localparam int unsigned SATD_W = 24;

  // Mode rates from the frame's cost tables
  localparam int unsigned IE_RATE_W = 8;  // quarter bits
  localparam int unsigned IE_RATE_SHIFT = 6;  // 1/256 bit to quarter bits
  localparam int unsigned IE_RATE_READS = 2 * INTRA_MODES;
  localparam logic [15:0] IE_COST_ADDR_Y = 16'd18432;  // y mode context 0
  localparam logic [15:0] IE_COST_ADDR_UV = 16'd20032;  // uv mode after DC_PRED

  // Transform block identity travelling with its beats
  typedef struct packed {
    logic        outside;  // first pixel past the aligned frame edge
    logic        chroma;
    logic        plane_v;
    wv_tx_size_e tx_size;
    logic        pass;
    logic [7:0]  index;    // raster index of the block in its plane and size
  } wv_ie_tag_t;

  localparam int unsigned IE_TAG_W = $bits(wv_ie_tag_t);

  // Local source copy, eight banks of 48 words
  localparam int unsigned COPY_BANKS = 8;
  localparam int unsigned COPY_DEPTH = 48;
  localparam int unsigned COPY_ADDR_W = 6;

  // Line buffer, eight words per SB column
  localparam int unsigned LINE_DEPTH = 512;
  localparam int unsigned LINE_ADDR_W = 9;

endpackage : wv_ie_pkg
