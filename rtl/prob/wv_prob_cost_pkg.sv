// =============================================================================
// wv_prob_cost_pkg.sv : bit-cost table sizes and component types
// =============================================================================

package wv_prob_cost_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned COST_W = 16;  // port entry, 1/256 bit
  localparam int unsigned NODE_COST_W = 12;  // one bit, at most 2048
  localparam int unsigned TAIL_COST_W = 14;  // four bits
  localparam int unsigned MODE_COST_W = 14;  // seven bits
  localparam int unsigned TAIL_TOKENS = 9;  // TWO to CAT6
  localparam int unsigned COEF_SLICES = 16;
  localparam int unsigned COEF_BANDS = 6;
  localparam int unsigned COEF_CTXS = 6;
  localparam int unsigned BAND_ADDR_W = 7;  // slice*6 + band

  // ===========================================================================
  // Coefficient context components
  // ===========================================================================
  typedef struct packed {
    logic [TAIL_TOKENS-1:0][TAIL_COST_W-1:0] tail;       // [0] TWO at the low end
    logic [NODE_COST_W-1:0]                  above_one;
    logic [NODE_COST_W-1:0]                  one;
    logic [NODE_COST_W-1:0]                  nonzero;
    logic [NODE_COST_W-1:0]                  zero;
    logic [NODE_COST_W-1:0]                  more;
    logic [NODE_COST_W-1:0]                  eob;
  } wv_coef_cost_t;

  localparam int unsigned COEF_COST_W = $bits(wv_coef_cost_t);  // 198
  localparam int unsigned BAND_W = COEF_CTXS * COEF_COST_W;  // 1188, one band read

  // ===========================================================================
  // Mode region
  // ===========================================================================
  // One word a context, ten entries of MODE_COST_W bits
  localparam int unsigned MODE_ENTRIES = 10;
  localparam int unsigned MODE_WORDS = 128;
  localparam int unsigned MODE_WADDR_W = 7;
  localparam int unsigned WORD_Y = 0;  // 100 y mode contexts
  localparam int unsigned WORD_UV = 100;  // 10 uv mode contexts
  localparam int unsigned WORD_PART = 110;  // 16 partition contexts
  localparam int unsigned WORD_SKIP = 126;  // entries ctx*2 + s

  localparam logic [15:0] ADDR_Y = 16'd18432;
  localparam logic [15:0] ADDR_UV = 16'd20032;
  localparam logic [15:0] ADDR_PART = 16'd20192;
  localparam logic [15:0] ADDR_SKIP = 16'd20256;
  localparam logic [15:0] ADDR_EDGE = 16'd20288;
  localparam logic [15:0] ADDR_END = 16'd20352;

  // ===========================================================================
  // Build jobs
  // ===========================================================================
  localparam int unsigned TREE_NODES = 11;
  localparam int unsigned TREE_BYTES = 9;  // probabilities a job reads
  localparam int unsigned BYTE_OFS_W = 11;
  localparam int unsigned COPY_WORDS = 128;
  localparam int unsigned COPY_BANK_AW = 6;  // even and odd words

  typedef enum logic [2:0] {
    JOB_COEF,
    JOB_SKIP,
    JOB_PART,
    JOB_UV,
    JOB_Y
  } wv_cost_job_e;

  typedef struct packed {
    wv_cost_job_e kind;
    logic [6:0]   index;      // context of a mode, partition or skip job
    logic [6:0]   band_addr;  // slice*6 + band of a coefficient job
    logic [2:0]   coef_ctx;
    logic         last;
  } wv_cost_job_t;

endpackage : wv_prob_cost_pkg
