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
  localparam int unsigned INTER_JOBS = 24;
  localparam int unsigned MODE_WORDS = 128 + INTER_JOBS;
  localparam int unsigned MODE_WADDR_W = 8;
  localparam int unsigned WORD_Y = 0;  // 100 y mode contexts
  localparam int unsigned WORD_UV = 100;  // 10 uv mode contexts
  localparam int unsigned WORD_PART = 110;  // 16 partition contexts
  localparam int unsigned WORD_SKIP = 126;  // entries ctx*2 + s
  localparam int unsigned WORD_INTER = 128;  // one word an inter job, in job order

  localparam logic [15:0] ADDR_Y = 16'd18432;
  localparam logic [15:0] ADDR_UV = 16'd20032;
  localparam logic [15:0] ADDR_PART = 16'd20192;
  localparam logic [15:0] ADDR_SKIP = 16'd20256;
  localparam logic [15:0] ADDR_EDGE = 16'd20288;
  localparam logic [15:0] ADDR_END = 16'd20352;
  localparam logic [15:0] ADDR_INTER_MODE = 16'd20352;  // ctx*4 + mode
  localparam logic [15:0] ADDR_MV_JOINT = 16'd20384;
  localparam logic [15:0] ADDR_MV_COMP = 16'd20416;  // 64 a component
  localparam logic [15:0] ADDR_INTRA_INTER = 16'd20544;
  localparam logic [15:0] ADDR_SREF_NODE0 = 16'd20552;
  localparam logic [15:0] ADDR_SREF_NODE1 = 16'd20562;

  // ===========================================================================
  // Build jobs
  // ===========================================================================
  localparam int unsigned TREE_NODES = 11;
  localparam int unsigned TREE_BYTES = 10;  // probabilities a job reads
  localparam int unsigned BYTE_OFS_W = 11;
  localparam int unsigned COPY_WORDS = 128;
  localparam int unsigned COPY_BANK_AW = 6;  // even and odd words

  typedef enum logic [3:0] {
    JOB_COEF,
    JOB_SKIP,
    JOB_PART,
    JOB_UV,
    JOB_Y,
    JOB_INTER_MODE,  // one mode context
    JOB_CHAIN,       // one or two trees of four leaves on three nodes
    JOB_BINARY,      // five probabilities, both values of each
    JOB_SREF,        // every second probability, both values of each
    JOB_CLASS,       // MV classes 0 to 9
    JOB_CLASS_TOP    // MV class 10
  } wv_cost_job_e;

  // Inter jobs in build order, with the first probability each one reads
  typedef struct packed {
    wv_cost_job_e     kind;
    logic [10:0]      offset;
  } wv_inter_job_t;

  localparam wv_inter_job_t INTER_JOB_TABLE[INTER_JOBS] = '{
      '{JOB_INTER_MODE, 11'd1743},
      '{JOB_INTER_MODE, 11'd1746},
      '{JOB_INTER_MODE, 11'd1749},
      '{JOB_INTER_MODE, 11'd1752},
      '{JOB_INTER_MODE, 11'd1755},
      '{JOB_INTER_MODE, 11'd1758},
      '{JOB_INTER_MODE, 11'd1761},
      '{JOB_CHAIN, 11'd1970},  // joint
      '{JOB_BINARY, 11'd1973},  // sign of both components
      '{JOB_CLASS, 11'd1975},
      '{JOB_CLASS_TOP, 11'd1975},
      '{JOB_CLASS, 11'd1985},
      '{JOB_CLASS_TOP, 11'd1985},
      '{JOB_BINARY, 11'd1995},  // class0 of both components
      '{JOB_BINARY, 11'd1997},  // row bits 0 to 4
      '{JOB_BINARY, 11'd2002},
      '{JOB_BINARY, 11'd2007},  // column bits 0 to 4
      '{JOB_BINARY, 11'd2012},
      '{JOB_CHAIN, 11'd2017},  // row class0_fp after class0 0 and 1
      '{JOB_CHAIN, 11'd2023},
      '{JOB_CHAIN, 11'd2029},  // fp of both components
      '{JOB_BINARY, 11'd1772},  // intra_inter
      '{JOB_SREF, 11'd1781},
      '{JOB_SREF, 11'd1782}
  };

  // Words of the inter jobs, by their place in the table
  localparam int unsigned JOB_MV_JOINT = 7;
  localparam int unsigned JOB_MV_SIGN = 8;
  localparam int unsigned JOB_MV_CLASS = 9;  // + 2 * component, + 1 for class 10
  localparam int unsigned JOB_MV_CLASS0 = 13;
  localparam int unsigned JOB_MV_BITS = 14;  // + 2 * component, + 1 for bits 5 to 9
  localparam int unsigned JOB_MV_CLASS0_FP = 18;  // + component
  localparam int unsigned JOB_MV_FP = 20;
  localparam int unsigned JOB_INTRA_INTER = 21;
  localparam int unsigned JOB_SREF_NODE0 = 22;

  typedef struct packed {
    wv_cost_job_e kind;
    logic [6:0]   index;      // context of a mode, partition or skip job, or the inter job
    logic [6:0]   band_addr;  // slice*6 + band of a coefficient job
    logic [2:0]   coef_ctx;
    logic         last;
  } wv_cost_job_t;

endpackage : wv_prob_cost_pkg
