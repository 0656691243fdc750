// ============================================================================
// wv_model.h : transaction-level encoder model, shared types
// ============================================================================

#ifndef WV_MODEL_H
#define WV_MODEL_H

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "wv_model_lf.h"
#include "wv_model_pred.h"
#include "wv_model_tables.h"

namespace wv {

// ----------------------------------------------------------------------------
// Frame configuration, as the descriptor and global registers give it
// ----------------------------------------------------------------------------

struct FrameConfig {
    int tag             = 0;
    int kf_req          = 0;
    int intra_only      = 0;
    int error_res       = 0;
    int refresh_ctx     = 0;
    int frame_parallel  = 0;
    int frame_ctx_idx   = 0;
    int reset_ctx       = 0;
    int tile_cols_log2  = 0;
    int fixed_part      = 0;
    int width           = 0;
    int height          = 0;
    int base_qindex     = 0;
    int min_qindex      = 0;
    int max_qindex      = 255;
    int rc_mode         = 0;
    int lf_level        = 0;
    int lf_override     = 0;
    int roi_enable      = 0;
    int roi_count       = 0;
    int prune_en        = 0;
    int guard_en        = 0;
    int guard_limit     = 0;

    // Model options, not descriptor fields
    int debug_candidates = 0;
    int recon_full = 0;
    int dump_ie_table = 0;
    int dump_levels = 0;
    int dump_counts = 0;
    int search_exhaustive = 0;
    int search_report = 0;
    std::string dump_prefix;
};

// One descriptor per frame. A line "frame" starts the next descriptor, which
// begins as a copy of the one before. The last descriptor repeats.
bool parse_config(const std::string &path, std::vector<FrameConfig> &configs, std::string &error);
bool check_config(const FrameConfig &config, std::string &error);

// ----------------------------------------------------------------------------
// Frame geometry and pictures
// ----------------------------------------------------------------------------

struct Geometry {
    int width;
    int height;
    int mi_cols;
    int mi_rows;
    int sb_cols;
    int sb_rows;
    int tile_cols_log2;

    void init(int w, int h, int log2_tiles);
    int tile_start_sb(int tile) const;
    int tile_of_sb_col(int sb_col) const;
};

struct Picture {
    Plane planes[3];
    void init(const Geometry &geometry);
};

// NV12 frame of width x height, padded to the SB grid by replication
void load_source(const uint8_t *nv12, const Geometry &geometry, Picture &source);
void store_recon_nv12(const Picture &recon, const Geometry &geometry, std::vector<uint8_t> &out);
void store_recon_buffer(const Picture &recon, const Geometry &geometry, std::vector<uint8_t> &out);

// ----------------------------------------------------------------------------
// Intra estimation output
// ----------------------------------------------------------------------------

// One entry of the candidate table: three modes in increasing cost
struct IeEntry {
    int mode[3];
    int cost[3];
};

struct BlockCandidates {
    int luma[4][3];    // one set, or one per sub-block of a BLOCK_4X4
    int chroma[3];
};

// ----------------------------------------------------------------------------
// Mode decision output, in decode order
// ----------------------------------------------------------------------------

struct TxBlock {
    int plane;
    int x;             // plane position in pixels
    int y;
    int tx_size;
    int tx_type;
    int eob;
    int nz_ctx;
    std::vector<int16_t> level;    // raster order
};

struct Item {
    enum Kind { kPartition, kBlock, kSbEnd } kind;

    // Partition
    int level = 0;     // 0 for 64x64
    int part_ctx = 0;
    int part_code = 0; // 0 both, 1 rows missing, 2 columns missing, 3 neither
    int partition = 0; // 0 NONE, 1 HORZ, 2 VERT, 3 SPLIT

    // Block
    int mi_row = 0;
    int mi_col = 0;
    int block_size = 0;    // larger side, 4 for the sub-8x8 shapes
    int width = 0;         // luma pixels, 4 or 8 inside the 8x8 of a sub-8x8 shape
    int height = 0;
    int tx_size = 0;
    int uv_tx_size = 0;
    int skip = 0;
    int skip_ctx = 0;
    int y_mode[4] = {0, 0, 0, 0};
    int above_mode[4] = {0, 0, 0, 0};
    int left_mode[4] = {0, 0, 0, 0};
    int uv_mode = 0;
    uint64_t distortion = 0;   // SSE of the coded transform blocks, all planes
    int64_t rate = 0;          // modes, skip and, unless skipped, coefficients
    std::vector<TxBlock> tx_blocks;
};

struct SbItems {
    int sb_row;
    int sb_col;
    std::vector<Item> items;
};

// ----------------------------------------------------------------------------
// Symbol records
// ----------------------------------------------------------------------------

enum SymKind {
    kSymPad       = 0,
    kSymPartition = 1,
    kSymSkip      = 2,
    kSymKfYMode   = 3,
    kSymUvMode    = 4,
    kSymSegId     = 5,
    kSymCoef      = 6,
    kSymEob       = 7,
    kSymTileEnd   = 8,
};

struct SymRecord {
    int kind;
    int ctx;
    int value;
};

// ----------------------------------------------------------------------------
// Units
// ----------------------------------------------------------------------------

// ----------------------------------------------------------------------------
// Probability context, the adaptable tables the coder uses
// ----------------------------------------------------------------------------

struct ProbContext {
    uint8_t coef[4][2][2][6][6][3];
    uint8_t skip[3];

    void set_defaults();
};

// ----------------------------------------------------------------------------
// Bit-cost tables, in 1/256 bit, in the probability engine's address map
// ----------------------------------------------------------------------------

constexpr int kCostCoefBase          = 0;
constexpr int kCostYModeBase         = 18432;
constexpr int kCostUvModeBase        = 20032;
constexpr int kCostPartitionBase     = 20192;
constexpr int kCostSkipBase          = 20256;
constexpr int kCostPartitionEdgeBase = 20288;
constexpr int kCostEntries           = 20352;

struct CostTables {
    std::vector<uint16_t> entry;

    void build(const ProbContext &context);
    int at(int address) const { return entry[address]; }
    static int coef_component(const ProbContext &context, int slice, int band, int ctx,
                              int component);
};

int bit_cost(int probability, int bit);
int intra_mode_cost(int mode, const uint8_t *probs);
int token_cost(const uint8_t *p, int token, bool with_more);
int token_of_level(int level);

struct FrameState {
    FrameConfig config;
    Geometry geometry;
    int qindex = 0;
    int lf_level = 0;
    bool keyframe = true;
    Picture source;
    Picture recon;
    std::vector<SbItems> sbs;
    std::vector<LfBlock> lf_blocks;
    std::vector<std::vector<SymRecord>> tile_records;
    std::vector<uint8_t> frame_bytes;
    ProbContext context;
    CostTables costs;
    FILE *dump_candidates = nullptr;
    FILE *dump_ie_table = nullptr;
    FILE *search_trace = nullptr;
};

void gather_edge(const Plane &plane, const Geometry &geometry, int p, int x, int y, int n,
                 int extra, PredEdge &edge);
void ie_dump_sb(const FrameState &frame, int sb_row, int sb_col, FILE *file);
bool ie_candidates(const FrameState &frame, int mi_row, int mi_col, int block_size,
                   BlockCandidates &candidates, std::string &error);
void ie_luma_entry(const FrameState &frame, int x, int y, int size, IeEntry &entry);
void ie_chroma_entry(const FrameState &frame, int x, int y, int luma_size, IeEntry &entry);
bool md_encode_frame(FrameState &frame, std::string &error);
int lf_level_from_qindex(int qindex, bool keyframe, bool &defined);
void prob_setup_frame(FrameState &frame);
void tok_frame(FrameState &frame);
void tok_counts(const FrameState &frame, std::vector<uint32_t> &counts);
void bsw_write_frame(FrameState &frame);

// ----------------------------------------------------------------------------
// Whole encoder
// ----------------------------------------------------------------------------

struct FrameStatus {
    int tag;
    std::string outcome;
    int bytes;
    int qindex;
    int lf_level;
    int keyframe;
};

class Encoder {
public:
    void set_config(const FrameConfig &config) { config_ = config; }

    bool encode(const uint8_t *nv12, std::vector<uint8_t> &frame_bytes,
                std::vector<uint8_t> &recon_nv12, std::vector<uint8_t> &recon_buffer,
                FrameStatus &status, std::string &error);

private:
    FrameConfig config_;
    int frames_committed_ = 0;
    int last_width_ = 0;
    int last_height_ = 0;
};

int encode_files(const std::string &config_path, const std::string &input_path,
                 const std::string &output_prefix, std::string &error);

}  // namespace wv

#endif
