// =============================================================================
// wv_pkg.sv : shared types, widths and constants
// =============================================================================

package wv_pkg;

  // ===========================================================================
  // Frame geometry
  // ===========================================================================
  localparam int unsigned MAX_WIDTH = 4096;
  localparam int unsigned MAX_HEIGHT = 2304;
  localparam int unsigned MIN_DIM = 16;
  localparam int unsigned DIM_W = 13;  // 0..8191, holds 4096
  localparam int unsigned SB_SIZE = 64;
  localparam int unsigned SB_COL_W = 6;  // up to 64 SB columns
  localparam int unsigned SB_ROW_W = 6;  // up to 36 SB rows
  localparam int unsigned SB_IDX_W = 12;  // up to 2304 SBs
  localparam int unsigned MI_COL_W = 10;  // up to 512 mi columns
  localparam int unsigned MI_ROW_W = 9;  // up to 288 mi rows
  localparam int unsigned MAX_TILE_COLS = 8;
  localparam int unsigned TILE_IDX_W = 3;
  localparam int unsigned TILE_LOG2_W = 3;
  localparam int unsigned QINDEX_W = 8;
  localparam int unsigned SEG_W = 3;
  localparam int unsigned SEGMENTS = 8;
  localparam int unsigned LF_LEVEL_W = 6;
  localparam int unsigned MV_COMP_W = 14;  // eighth-pel units

  // ===========================================================================
  // AXI4 master and AXI4-Lite slave
  // ===========================================================================
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_MAX_BEATS = 16;  // 256-byte bursts
  localparam int unsigned AXI_MAX_RD_OUT = 16;
  localparam int unsigned AXI_MAX_WR_OUT = 8;
  localparam int unsigned AXI_PAGE_BYTES = 4096;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  localparam int unsigned LITE_ADDR_W = 12;
  localparam int unsigned LITE_DATA_W = 32;

  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [AXI_DATA_W-1:0] axi_data_t;
  typedef logic [AXI_STRB_W-1:0] axi_strb_t;

  // Read IDs, one per client
  typedef enum logic [AXI_ID_W-1:0] {
    RID_SRC        = 4'd0,
    RID_WIN_LAST   = 4'd1,
    RID_WIN_GOLDEN = 4'd2,
    RID_WIN_ALTREF = 4'd3,
    RID_MVF        = 4'd4,
    RID_SYM        = 4'd5,
    RID_STG        = 4'd6
  } wv_rd_client_e;
  localparam int unsigned RD_CLIENTS = 7;

  // Write IDs, one per client
  typedef enum logic [AXI_ID_W-1:0] {
    WID_RECON = 4'd0,
    WID_MVF   = 4'd1,
    WID_SYM   = 4'd2,
    WID_STG   = 4'd3,
    WID_BS    = 4'd4
  } wv_wr_client_e;
  localparam int unsigned WR_CLIENTS = 5;

  // ===========================================================================
  // DMA client ports (unit side of the memory engine)
  // ===========================================================================
  // A command moves beats contiguous 16-byte beats from a 16-byte aligned
  // address. The engine splits it into bursts at 256 bytes and at 4 KB pages.
  localparam int unsigned DMA_BEATS_W = 16;

  typedef struct packed {
    axi_addr_t              addr;
    logic [DMA_BEATS_W-1:0] beats;
  } wv_dma_cmd_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } wv_dma_wdata_t;

  typedef struct packed {
    axi_data_t data;
    logic      last;
  } wv_dma_rdata_t;

  // ===========================================================================
  // Register map (byte offsets)
  // ===========================================================================
  localparam logic [LITE_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [LITE_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [LITE_ADDR_W-1:0] REG_CMD = 12'h008;
  localparam logic [LITE_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [LITE_ADDR_W-1:0] REG_STAT_WORD0 = 12'h020;
  localparam logic [LITE_ADDR_W-1:0] REG_STAT_WORD1 = 12'h024;
  localparam logic [LITE_ADDR_W-1:0] REG_STAT_WORD2 = 12'h028;
  localparam logic [LITE_ADDR_W-1:0] REG_STAT_WORD3 = 12'h02C;
  localparam logic [LITE_ADDR_W-1:0] REG_STAT_WORD4 = 12'h030;
  localparam logic [LITE_ADDR_W-1:0] REG_RECON_BASE_LO = 12'h040;
  localparam logic [LITE_ADDR_W-1:0] REG_RECON_BASE_HI = 12'h044;
  localparam logic [LITE_ADDR_W-1:0] REG_RECON_BUF_SIZE = 12'h048;
  localparam logic [LITE_ADDR_W-1:0] REG_MVF_BASE_LO = 12'h04C;
  localparam logic [LITE_ADDR_W-1:0] REG_MVF_BASE_HI = 12'h050;
  localparam logic [LITE_ADDR_W-1:0] REG_MVF_BUF_SIZE = 12'h054;
  localparam logic [LITE_ADDR_W-1:0] REG_SYM_BASE_LO = 12'h058;
  localparam logic [LITE_ADDR_W-1:0] REG_SYM_BASE_HI = 12'h05C;
  localparam logic [LITE_ADDR_W-1:0] REG_SYM_HALF_SIZE = 12'h060;
  localparam logic [LITE_ADDR_W-1:0] REG_STG_BASE_LO = 12'h064;
  localparam logic [LITE_ADDR_W-1:0] REG_STG_BASE_HI = 12'h068;
  localparam logic [LITE_ADDR_W-1:0] REG_STG_SIZE = 12'h06C;
  localparam logic [LITE_ADDR_W-1:0] REG_DESC_BASE = 12'h100;

  localparam logic [31:0] WV_ID_VALUE = 32'h5756_0009;
  localparam logic [31:0] WV_VERSION_VALUE = 32'h0001_0000;

  // CMD bits, each a one-cycle request on write of 1
  localparam int unsigned CMD_PUSH = 0;
  localparam int unsigned CMD_FLUSH = 1;
  localparam int unsigned CMD_ABORT = 2;
  localparam int unsigned CMD_KF_REQ = 3;
  localparam int unsigned CMD_ERR_CLEAR = 4;
  localparam int unsigned CMD_STAT_POP = 5;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_FRAME_ERR = 1;
  localparam int unsigned IRQ_QUEUE_OVF = 2;
  localparam int unsigned IRQ_HALTED = 3;
  localparam int unsigned IRQ_W = 4;

  // ===========================================================================
  // Frame descriptor
  // ===========================================================================
  localparam int unsigned DESC_WORDS = 48;
  localparam int unsigned DESC_W = DESC_WORDS * 32;
  localparam int unsigned CMDQ_DEPTH = 8;
  localparam int unsigned CMDQ_LEVEL_W = 4;
  localparam int unsigned TAG_W = 16;

  // Word indices
  localparam int unsigned DW_FRAME_CTRL = 0;
  localparam int unsigned DW_FRAME_SIZE = 1;
  localparam int unsigned DW_REF_CTRL = 2;
  localparam int unsigned DW_SRC_Y_LO = 3;
  localparam int unsigned DW_SRC_Y_HI = 4;
  localparam int unsigned DW_SRC_UV_LO = 5;
  localparam int unsigned DW_SRC_UV_HI = 6;
  localparam int unsigned DW_SRC_STRIDE = 7;
  localparam int unsigned DW_OUT_LO = 8;
  localparam int unsigned DW_OUT_HI = 9;
  localparam int unsigned DW_OUT_SIZE = 10;
  localparam int unsigned DW_QP_CTRL = 11;
  localparam int unsigned DW_LF_CTRL = 12;
  localparam int unsigned DW_TARGET_KBPS = 13;
  localparam int unsigned DW_MAX_KBPS = 14;
  localparam int unsigned DW_BUF_CTRL = 15;
  localparam int unsigned DW_FRAME_DUR = 16;
  localparam int unsigned DW_LAYER_CTRL = 17;
  localparam int unsigned DW_PATTERN0 = 18;  // 18..25
  localparam int unsigned DW_LAYER_KBPS0 = 26;  // 26..28
  localparam int unsigned DW_ROI_CTRL = 29;
  localparam int unsigned DW_ROI0 = 30;  // 30..43, two words a rectangle
  localparam int unsigned DW_SEARCH_CTRL = 44;
  localparam int unsigned PATTERN_MAX = 8;
  localparam int unsigned LAYER_MAX = 3;
  localparam int unsigned ROI_MAX = 7;

  typedef enum logic [2:0] {
    FIXED_PART_OFF = 3'd0,
    FIXED_PART_64  = 3'd1,
    FIXED_PART_32  = 3'd2,
    FIXED_PART_16  = 3'd3,
    FIXED_PART_8   = 3'd4,
    FIXED_PART_4   = 3'd5
  } wv_fixed_part_e;

  typedef enum logic [1:0] {
    RC_CQP = 2'd0,
    RC_CBR = 2'd1,
    RC_VBR = 2'd2
  } wv_rc_mode_e;

  // FRAME_CTRL word
  typedef struct packed {
    logic             reserved;
    wv_fixed_part_e   fixed_part;
    logic [2:0]       tile_cols_log2;
    logic [1:0]       reset_ctx;
    logic [1:0]       frame_ctx_idx;
    logic             frame_parallel;
    logic             refresh_ctx;
    logic             error_res;
    logic             intra_only;
    logic             kf_req;
    logic [TAG_W-1:0] tag;
  } wv_desc_frame_ctrl_t;

  // FRAME_SIZE word
  typedef struct packed {
    logic [2:0]       reserved_hi;
    logic [DIM_W-1:0] height;
    logic [2:0]       reserved_lo;
    logic [DIM_W-1:0] width;
  } wv_desc_frame_size_t;

  // REF_CTRL word
  typedef struct packed {
    logic [11:0] reserved;
    logic [7:0] refresh_flags;
    logic [2:0] ref_enable;  // bit 0 LAST, 1 GOLDEN, 2 ALTREF
    logic [2:0] altref_slot;
    logic [2:0] golden_slot;
    logic [2:0] last_slot;
  } wv_desc_ref_ctrl_t;

  // QP_CTRL word
  typedef struct packed {
    logic [5:0]  reserved;
    wv_rc_mode_e rc_mode;
    logic [7:0]  max_qindex;
    logic [7:0]  min_qindex;
    logic [7:0]  base_qindex;
  } wv_desc_qp_ctrl_t;

  // LF_CTRL word
  typedef struct packed {
    logic [24:0] reserved;
    logic        level_override;
    logic [5:0]  level;
  } wv_desc_lf_ctrl_t;

  // BUF_CTRL word, leaky bucket in milliseconds
  typedef struct packed {
    logic [15:0] initial_ms;
    logic [15:0] size_ms;
  } wv_desc_buf_ctrl_t;

  // LAYER_CTRL word
  typedef struct packed {
    logic [25:0] reserved;
    logic        restart;
    logic [2:0]  period_m1;
    logic [1:0]  layers_m1;
  } wv_desc_layer_ctrl_t;

  // PATTERN word, one per phase
  typedef struct packed {
    logic [9:0] reserved;
    logic [7:0] refresh_flags;
    logic [2:0] altref_slot;
    logic [2:0] golden_slot;
    logic [2:0] last_slot;
    logic [2:0] ref_enable;
    logic [1:0] layer;
  } wv_desc_pattern_t;

  // ROI_CTRL word
  typedef struct packed {
    logic [27:0] reserved;
    logic        enable;
    logic [2:0]  count;
  } wv_desc_roi_ctrl_t;

  // SEARCH_CTRL word
  typedef struct packed {
    logic [15:0] guard_limit;
    logic [13:0] reserved;
    logic        guard_en;
    logic        prune_en;
  } wv_desc_search_ctrl_t;

  // ROI rectangle, two words, in 8x8 units with exclusive end
  typedef struct packed {
    logic [11:0] reserved_b;
    logic [9:0] y1;
    logic [9:0] x1;
    logic [3:0] reserved_a;
    logic signed [7:0] qindex_delta;
    logic [9:0] y0;
    logic [9:0] x0;
  } wv_desc_roi_t;

  // ===========================================================================
  // Status record
  // ===========================================================================
  localparam int unsigned STAT_WORDS = 5;
  localparam int unsigned STAT_DEPTH = 16;
  localparam int unsigned STAT_LEVEL_W = 5;

  typedef enum logic [2:0] {
    OUTCOME_DONE         = 3'd0,
    OUTCOME_DROPPED      = 3'd1,
    OUTCOME_ABORTED      = 3'd2,
    OUTCOME_CONFIG_ERROR = 3'd3,
    OUTCOME_BUS_ERROR    = 3'd4,
    OUTCOME_OVERFLOW     = 3'd5
  } wv_outcome_e;

  // Five words, word 0 in the low bits
  typedef struct packed {
    logic [31:0]           write_cycles;   // word 4
    logic [31:0]           encode_cycles;  // word 3
    logic [21:0]           reserved2;      // word 2
    logic [1:0]            frame_type;
    logic [QINDEX_W-1:0]   qindex;
    logic [31:0]           bytes;          // word 1
    logic [LF_LEVEL_W-1:0] lf_level;       // word 0
    logic [3:0]            recon_buf;
    logic [1:0]            layer;
    logic                  keyframe;
    wv_outcome_e           outcome;
    logic [TAG_W-1:0]      tag;
  } wv_status_rec_t;

  // ===========================================================================
  // VP9 enumerations
  // ===========================================================================
  typedef enum logic [1:0] {
    FRAME_KEY        = 2'd0,
    FRAME_INTER      = 2'd1,
    FRAME_INTRA_ONLY = 2'd2
  } wv_frame_type_e;

  typedef enum logic [3:0] {
    BLOCK_4X4   = 4'd0,
    BLOCK_4X8   = 4'd1,
    BLOCK_8X4   = 4'd2,
    BLOCK_8X8   = 4'd3,
    BLOCK_8X16  = 4'd4,
    BLOCK_16X8  = 4'd5,
    BLOCK_16X16 = 4'd6,
    BLOCK_16X32 = 4'd7,
    BLOCK_32X16 = 4'd8,
    BLOCK_32X32 = 4'd9,
    BLOCK_32X64 = 4'd10,
    BLOCK_64X32 = 4'd11,
    BLOCK_64X64 = 4'd12
  } wv_bsize_e;

  typedef enum logic [1:0] {
    TX_4X4   = 2'd0,
    TX_8X8   = 2'd1,
    TX_16X16 = 2'd2,
    TX_32X32 = 2'd3
  } wv_tx_size_e;

  // Row and column transform kinds, named as the bitstream specification does
  typedef enum logic [1:0] {
    TX_DCT_DCT   = 2'd0,
    TX_ADST_DCT  = 2'd1,  // ADST vertical, DCT horizontal
    TX_DCT_ADST  = 2'd2,  // DCT vertical, ADST horizontal
    TX_ADST_ADST = 2'd3
  } wv_tx_type_e;

  typedef enum logic [3:0] {
    DC_PRED   = 4'd0,
    V_PRED    = 4'd1,
    H_PRED    = 4'd2,
    D45_PRED  = 4'd3,
    D135_PRED = 4'd4,
    D117_PRED = 4'd5,
    D153_PRED = 4'd6,
    D207_PRED = 4'd7,
    D63_PRED  = 4'd8,
    TM_PRED   = 4'd9,
    NEARESTMV = 4'd10,
    NEARMV    = 4'd11,
    ZEROMV    = 4'd12,
    NEWMV     = 4'd13
  } wv_pred_mode_e;
  localparam int unsigned INTRA_MODES = 10;

  typedef enum logic [1:0] {
    PARTITION_NONE  = 2'd0,
    PARTITION_HORZ  = 2'd1,
    PARTITION_VERT  = 2'd2,
    PARTITION_SPLIT = 2'd3
  } wv_partition_e;

  typedef enum logic [1:0] {
    REF_INTRA  = 2'd0,
    REF_LAST   = 2'd1,
    REF_GOLDEN = 2'd2,
    REF_ALTREF = 2'd3
  } wv_ref_frame_e;

  typedef enum logic [1:0] {
    PLANE_Y = 2'd0,
    PLANE_U = 2'd1,
    PLANE_V = 2'd2
  } wv_plane_e;


  typedef struct packed {
    logic signed [MV_COMP_W-1:0] row;
    logic signed [MV_COMP_W-1:0] col;
  } wv_mv_t;

  // Inter modes as coded, NEARESTMV first
  typedef enum logic [1:0] {
    IMODE_NEAREST = 2'd0,
    IMODE_NEAR    = 2'd1,
    IMODE_ZERO    = 2'd2,
    IMODE_NEW     = 2'd3
  } wv_inter_mode_e;

  // ===========================================================================
  // Resolved frame configuration (the shadow)
  // ===========================================================================
  localparam int unsigned RECON_BUFS = 10;  // eight slots and two frames in flight
  localparam int unsigned RECON_IDX_W = 4;
  localparam int unsigned MVF_BUFS = 3;
  localparam int unsigned MVF_IDX_W = 2;
  localparam int unsigned REF_SLOTS = 8;

  typedef struct packed {
    logic [9:0] y1;
    logic [9:0] x1;
    logic [9:0] y0;
    logic [9:0] x0;
  } wv_roi_rect_t;

  typedef struct packed {
    // identity
    logic [TAG_W-1:0]                  tag;
    wv_frame_type_e                    frame_type;
    logic                              show_frame;
    logic                              error_res;
    logic [1:0]                        reset_ctx;
    logic                              refresh_ctx;
    logic                              frame_parallel;
    logic [1:0]                        frame_ctx_idx;
    logic                              last_was_key;       // committed view, sets the update factor
    logic [1:0]                        layer;
    // geometry
    logic [DIM_W-1:0]                  width;
    logic [DIM_W-1:0]                  height;
    logic [MI_COL_W-1:0]               mi_cols;
    logic [MI_ROW_W-1:0]               mi_rows;
    logic [SB_COL_W:0]                 sb_cols;
    logic [SB_ROW_W:0]                 sb_rows;
    logic [TILE_LOG2_W-1:0]            tile_cols_log2;
    wv_fixed_part_e                    fixed_part;
    wv_desc_search_ctrl_t              search_ctrl;
    // references
    logic [2:0]                        ref_enable;
    logic [2:0][2:0]                   ref_slot;           // [0] LAST, [1] GOLDEN, [2] ALTREF
    logic [2:0][RECON_IDX_W-1:0]       ref_buf;
    logic [2:0][DIM_W-1:0]             ref_width;
    logic [2:0][DIM_W-1:0]             ref_height;
    logic [7:0]                        refresh_flags;
    logic [RECON_IDX_W-1:0]            recon_buf;          // buffer this frame writes
    logic [MVF_IDX_W-1:0]              mvf_wr_buf;
    logic [MVF_IDX_W-1:0]              mvf_rd_buf;
    logic                              use_prev_mvs;
    // quantizer and loop filter
    logic [QINDEX_W-1:0]               base_qindex;
    logic                              seg_enable;
    logic [SEGMENTS-1:0][QINDEX_W-1:0] seg_qindex;
    logic [LF_LEVEL_W-1:0]             lf_level;
    logic                              lf_level_override;
    // region of interest
    logic [2:0]                        roi_count;
    logic [ROI_MAX-1:0][39:0]          roi_rect;           // wv_roi_rect_t each
    // DRAM
    axi_addr_t                         src_y_base;
    axi_addr_t                         src_uv_base;
    logic [15:0]                       src_stride;
    axi_addr_t                         out_base;
    logic [31:0]                       out_size;
    axi_addr_t                         recon_base;         // pool base
    logic [31:0]                       recon_buf_size;
    axi_addr_t                         mvf_base;
    logic [31:0]                       mvf_buf_size;
    axi_addr_t                         sym_base;           // the half this frame uses
    logic [31:0]                       sym_half_size;
    axi_addr_t                         stg_base;
    logic [31:0]                       stg_size;
  } wv_frame_cfg_t;

  // ===========================================================================
  // SB position, carried by every stage
  // ===========================================================================
  typedef struct packed {
    logic [SB_COL_W-1:0]   sb_col;
    logic [SB_ROW_W-1:0]   sb_row;
    logic [TILE_IDX_W-1:0] tile;
    logic                  tile_first;  // first SB of its tile in this SB row
    logic                  tile_last;   // last SB of its tile in this SB row
    logic                  frame_last;  // last SB of the frame
  } wv_sb_pos_t;

  // ===========================================================================
  // Source SB bank (F writes, E and M read)
  // ===========================================================================
  // Each bank holds 384 words of 16 bytes: luma rows 0..63 at word row*4+col/16,
  // then interleaved chroma (U at even bytes, V at odd) rows 0..31 at
  // 256+row*4+col/16. Pixels past the frame edge replicate the last column
  // and row, so every bank is fully written.
  localparam int unsigned SRC_BANKS = 3;
  localparam int unsigned SRC_BANK_WORDS = 384;
  localparam int unsigned SRC_WADDR_W = 9;
  localparam int unsigned SRC_BANK_W = 2;

  // ===========================================================================
  // Transform and quantization request (M to TQ)
  // ===========================================================================
  // Samples travel 32 a beat in raster order of the transform block. A 4x4
  // block is one beat with the upper 16 lanes unused.
  localparam int unsigned TQ_LANES = 32;
  localparam int unsigned COEF_W = 16;  // quantized level or coefficient
  localparam int unsigned TQ_TAG_W = 8;

  typedef struct packed {
    wv_tx_size_e         tx_size;
    wv_tx_type_e         tx_type;
    logic                chroma;      // selects uv quantizers
    logic [QINDEX_W-1:0] qindex;
    logic                final_pass;  // coefficients go to the P bank
    logic [1:0]          nz_ctx;      // first token context, above plus left nonzero
    logic                is_inter;    // token tables of inter blocks
    logic [TQ_TAG_W-1:0] tag;
  } wv_tq_req_t;

  typedef struct packed {
    logic [TQ_TAG_W-1:0] tag;
    logic [10:0]         eob;   // 0..1024
    logic [31:0]         sse;   // reconstruction against source
    logic [19:0]         rate;  // token cost, 1/256 bit units
  } wv_tq_rsp_t;

  // ===========================================================================
  // M to P bank
  // ===========================================================================
  // Items in decode order, one 128-bit word each, end with ITEM_SB_END.
  typedef enum logic [1:0] {
    ITEM_PARTITION = 2'd0,
    ITEM_BLOCK     = 2'd1,
    ITEM_TXB       = 2'd2,
    ITEM_SB_END    = 2'd3
  } wv_item_kind_e;

  // Partition symbol and its context, in the edge form the decoder reads
  typedef enum logic [1:0] {
    PART_CODE_FULL = 2'd0,  // has_rows and has_cols
    PART_CODE_HORZ = 2'd1,  // has_cols only: split or horz bit
    PART_CODE_VERT = 2'd2,  // has_rows only: split or vert bit
    PART_CODE_NONE = 2'd3   // neither: split implied, nothing coded
  } wv_part_code_e;

  typedef struct packed {
    logic [105:0]  reserved;
    logic [3:0]    ctx;        // 0..15, bsl*4 + above*1 + left*2 as the decoder forms it
    wv_part_code_e code;
    wv_partition_e partition;
    logic [1:0]    bsl;        // 0 = 64x64 .. 3 = 8x8
    logic [2:0]    mi_col;     // node origin inside the SB
    logic [2:0]    mi_row;
    wv_item_kind_e kind;
  } wv_item_part_t;

  typedef struct packed {
    logic [9:0]      reserved;
    logic [2:0]      ref_p2_ctx;   // single_ref node 1 context, 0..4
    logic [2:0]      ref_p1_ctx;   // single_ref node 0 context, 0..4
    logic [2:0]      mode_ctx;     // inter mode context, 0..6
    wv_inter_mode_e  inter_mode;
    logic            left_inter;   // left neighbour exists and is an inter block
    logic            above_inter;  // above neighbour likewise
    wv_mv_t          mvd;          // NEWMV: vector minus its best reference vector, else 0
    wv_ref_frame_e   ref_frame;
    logic [2:0]      seg_id;
    logic [3:0][3:0] left_mode;    // left neighbour mode for each 4x4 of an 8x8 (or [0])
    logic [3:0][3:0] above_mode;   // above neighbour mode likewise
    logic [3:0][3:0] sub_mode;     // y modes of the four 4x4 blocks, or [0] for the block
    wv_pred_mode_e   uv_mode;
    wv_tx_size_e     tx_size;
    logic [1:0]      skip_ctx;
    logic            skip;
    wv_bsize_e       bsize;
    logic [2:0]      mi_col;
    logic [2:0]      mi_row;
    wv_item_kind_e   kind;
  } wv_item_block_t;

  typedef struct packed {
    logic [95:0]   reserved;
    logic [10:0]   eob;
    logic [1:0]    nz_ctx;    // 0..2 from above and left nonzero flags
    wv_tx_type_e   tx_type;
    wv_tx_size_e   tx_size;
    wv_plane_e     plane;
    logic [3:0]    col4;      // 4x4 column of the block origin inside the SB plane
    logic [3:0]    row4;      // 4x4 row likewise
    wv_item_kind_e kind;
  } wv_item_txb_t;

  localparam int unsigned ITEM_W = 128;
  localparam int unsigned ITEM_DEPTH = 1024;  // per bank
  localparam int unsigned ITEM_ADDR_W = 10;

  // Coefficient store: quantized levels in raster order, Y 64x64 at 0,
  // U 32x32 at 4096, V at 5120, 32 levels a word.
  localparam int unsigned COEF_BANK_WORDS = 192;
  localparam int unsigned COEF_WADDR_W = 8;

  // Per 8x8 mode info, 64 entries in raster order inside the SB. The loop
  // filter reads the low fields, the MV field writer the reference and vector.
  typedef struct packed {
    wv_mv_t                mv;
    wv_ref_frame_e         ref_frame;
    logic [LF_LEVEL_W-1:0] level;
    logic                  skip_inter;  // skip and inter, inner edges stay unfiltered
    wv_tx_size_e           tx_size;
    wv_bsize_e             bsize;
  } wv_lf_mi_t;

  // ===========================================================================
  // Probability context layout (flat 8-bit array)
  // ===========================================================================
  localparam int unsigned PROB_OFS_TX8 = 0;  // [2][1]
  localparam int unsigned PROB_OFS_TX16 = 2;  // [2][2]
  localparam int unsigned PROB_OFS_TX32 = 6;  // [2][3]
  localparam int unsigned PROB_OFS_COEF = 12;  // [4][2][2][6][6][3]
  localparam int unsigned PROB_OFS_SKIP = 1740;  // [3]
  localparam int unsigned PROB_OFS_INTER_MODE = 1743;  // [7][3]
  localparam int unsigned PROB_OFS_INTERP = 1764;  // [4][2]
  localparam int unsigned PROB_OFS_INTRA_INTER = 1772;  // [4]
  localparam int unsigned PROB_OFS_COMP_INTER = 1776;  // [5]
  localparam int unsigned PROB_OFS_SINGLE_REF = 1781;  // [5][2]
  localparam int unsigned PROB_OFS_COMP_REF = 1791;  // [5]
  localparam int unsigned PROB_OFS_Y_MODE = 1796;  // [4][9]
  localparam int unsigned PROB_OFS_UV_MODE = 1832;  // [10][9]
  localparam int unsigned PROB_OFS_PARTITION = 1922;  // [16][3]
  localparam int unsigned PROB_OFS_MV_JOINT = 1970;  // [3]
  localparam int unsigned PROB_OFS_MV_SIGN = 1973;  // [2]
  localparam int unsigned PROB_OFS_MV_CLASS = 1975;  // [2][10]
  localparam int unsigned PROB_OFS_MV_CLASS0 = 1995;  // [2][1]
  localparam int unsigned PROB_OFS_MV_BITS = 1997;  // [2][10]
  localparam int unsigned PROB_OFS_MV_CLASS0_FP = 2017;  // [2][2][3]
  localparam int unsigned PROB_OFS_MV_FP = 2029;  // [2][3]
  localparam int unsigned PROB_OFS_MV_CLASS0_HP = 2035;  // [2]
  localparam int unsigned PROB_OFS_MV_HP = 2037;  // [2]
  localparam int unsigned PROB_CTX_SIZE = 2039;
  localparam int unsigned PROB_ADDR_W = 11;

  // Coefficient probability index: ((((tx*2+plane)*2+ref)*6+band)*6+ctx)*3+node
  localparam int unsigned COEF_CTX_W = 10;  // tx, plane, ref, band, ctx without node

  // ===========================================================================
  // Symbol stream records (tokenizer to writer through DRAM)
  // ===========================================================================
  // One 32-bit record a syntax element, four a beat, lowest lane first.
  typedef enum logic [3:0] {
    SYM_PAD = 4'd0,  // filler to the end of a beat
    SYM_PARTITION = 4'd1,  // ctx[5:0] = {code, ctx}, value = partition
    SYM_SKIP = 4'd2,  // ctx = skip context, value = skip
    SYM_KF_Y_MODE = 4'd3,  // ctx = above*10+left, value = mode
    SYM_UV_MODE = 4'd4,  // ctx = y mode, value = uv mode
    SYM_SEG_ID = 4'd5,  // value = segment id, tree probabilities from the header
    SYM_COEF       = 4'd6,   // ctx[9:0] = coefficient context, ctx[10] = no EOB check, ctx[11] = sign, value = level
    SYM_EOB = 4'd7,  // ctx[9:0] = coefficient context
    SYM_TILE_END = 4'd8,  // last record of a tile
    SYM_Y_MODE = 4'd9,  // inter frames: ctx = size group
    SYM_INTRA_INTER = 4'd10,
    SYM_REF_FRAME = 4'd11,  // ctx[2:0] = node 0 context, ctx[5:3] = node 1 context, value = reference
    SYM_INTER_MODE = 4'd12,  // ctx = mode context, value = inter mode
    SYM_MV = 4'd13,  // ctx 0: value = joint; ctx 1 row, 2 column: value = signed component
    SYM_TX_SIZE = 4'd14
  } wv_sym_kind_e;

  typedef struct packed {
    logic [15:0]  value;
    logic [11:0]  ctx;
    wv_sym_kind_e kind;
  } wv_sym_rec_t;

  // ===========================================================================
  // Recon words (loop filter to memory engine)
  // ===========================================================================
  typedef struct packed {
    logic                  plane;  // 0 luma, 1 interleaved chroma
    logic [7:0]            x16;    // 16-byte column
    logic [11:0]           row;
    logic [AXI_DATA_W-1:0] data;
  } wv_rec_word_t;

endpackage : wv_pkg
