// =============================================================================
// wv_prob_pkg.sv : probability engine types and constants
// =============================================================================

package wv_prob_pkg;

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

endpackage : wv_prob_pkg
