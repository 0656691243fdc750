// =============================================================================
// wv_prob_pkg.sv : probability engine types and constants
// =============================================================================

package wv_prob_pkg;

  localparam int unsigned SEG_COUNT_W = 18;  // blocks of one segment in a frame
  localparam int unsigned CTX_WORDS = 128;  // 16 probabilities a word
  localparam int unsigned CTX_WADDR_W = 7;
  localparam int unsigned POOL_SLOTS = 5;  // four saved and one pending
  localparam int unsigned POOL_SLOT_W = 3;
  localparam int unsigned SAVED_CTXS = 4;
  localparam int unsigned WORK_SETS = 2;
  localparam int unsigned TX_SIZES = 4;
  localparam int unsigned COEF_CTXS = 576;  // count words of the coefficient contexts
  localparam int unsigned UPD_W = 9;  // update flag and update code

  // A saved context points at the default ROM or at a pool slot
  typedef struct packed {
    logic                   is_default;
    logic [POOL_SLOT_W-1:0] slot;
  } wv_ctx_ptr_t;

  // Context fields of a frame, derived as the decoder derives them
  typedef struct packed {
    logic       reset_all;
    logic       reset_zero;
    logic       refresh;
    logic [1:0] idx;
  } wv_ctx_rule_t;

  // ===========================================================================
  // Frame end
  // ===========================================================================
  localparam int unsigned END_TOTAL_W = 28;  // sum of eleven 24-bit count fields
  localparam int unsigned END_SAT_W = 5;

  // How a byte is treated
  typedef enum logic [2:0] {
    KIND_NONE = 3'd0,
    KIND_COEF = 3'd1,
    KIND_SKIP = 3'd2,
    KIND_TREE = 3'd3,  // adapted, never updated
    KIND_MODE = 3'd4,  // update code on inter frames
    KIND_MV   = 3'd5   // 7-bit value on inter frames
  } wv_end_kind_e;

  // Position of one byte and its counts
  typedef struct packed {
    logic [wv_pkg::PROB_ADDR_W-1:0] index;
    wv_end_kind_e                   kind;
    logic [1:0]                     node;
    logic [1:0]                     tx;
    logic [7:0]                     old;
    logic [END_TOTAL_W-1:0]         zeros;
    logic [END_TOTAL_W-1:0]         ones;
    logic [END_TOTAL_W-1:0]         total;
    logic [END_SAT_W-1:0]           sat;
  } wv_end_item_t;

endpackage : wv_prob_pkg
