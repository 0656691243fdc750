// =============================================================================
// wv_bsw_pkg.sv : bitstream writer types and constants
// =============================================================================

package wv_bsw_pkg;

  // ===========================================================================
  // Boolean coder
  // ===========================================================================
  localparam int unsigned PROB_W = 8;
  localparam int unsigned RUN_W = 32;
  localparam int unsigned FLUSH_BINS = 32;
  localparam int unsigned STREAM_BYTES_W = 32;

  // One coder command: a bin, or the end of the stream
  typedef struct packed {
    logic              flush;
    logic              bit_value;
    logic [PROB_W-1:0] prob;
  } wv_bool_cmd_t;

  // ===========================================================================
  // Writer limits
  // ===========================================================================
  localparam int unsigned CODERS = 2;
  localparam int unsigned UPD_ENTRY_W = 9;  // update flag and update code
  localparam int unsigned COEF_TX_SIZES = 4;
  localparam int unsigned CHDR_BYTES = 4096;
  localparam int unsigned CHDR_WORDS = CHDR_BYTES / 16;
  localparam int unsigned CHDR_WADDR_W = $clog2(CHDR_WORDS);
  localparam int unsigned SYM_CHUNK_BEATS = 8;
  localparam int unsigned SYM_FIFO_BEATS = 32;

endpackage : wv_bsw_pkg
