// ============================================================================
// wv_model.h : transaction-level encoder model, shared types
// ============================================================================

#ifndef WV_MODEL_H
#define WV_MODEL_H

#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "wv_model_inter.h"
#include "wv_model_lf.h"
#include "wv_model_me.h"
#include "wv_model_pred.h"
#include "wv_model_rc.h"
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
    int roi_x0[7]       = {0, 0, 0, 0, 0, 0, 0};
    int roi_y0[7]       = {0, 0, 0, 0, 0, 0, 0};
    int roi_x1[7]       = {0, 0, 0, 0, 0, 0, 0};
    int roi_y1[7]       = {0, 0, 0, 0, 0, 0, 0};
    int roi_delta[7]    = {0, 0, 0, 0, 0, 0, 0};   // signed
    int prune_en        = 0;
    int guard_en        = 0;
    int guard_limit     = 0;

    // REF_CTRL
    int last_slot       = 0;
    int golden_slot     = 0;
    int altref_slot     = 0;
    int ref_enable      = 0;
    int refresh_flags   = 0;

    // Rate control and layers
    int target_kbps     = 0;
    int max_kbps        = 0;
    int bucket_ms       = 0;
    int initial_ms      = 0;
    int frame_dur_us    = 0;
    int layers_m1       = 0;
    int period_m1       = 0;
    int layer_restart   = 0;
    int pattern[8]      = {0, 0, 0, 0, 0, 0, 0, 0};
    int layer_kbps[3]   = {0, 0, 0};

    // Events of this descriptor only, never copied to the next one
    int abort           = 0;
    int kf_reg          = 0;
    int hold            = 0;

    // Model options, not descriptor fields
    int debug_candidates = 0;
    int recon_full = 0;
    int mv_field = 0;
    int dump_ie_table = 0;
    int dump_levels = 0;
    int dump_counts = 0;
    int search_exhaustive = 0;
    int search_report = 0;
    int layer_streams = 0;
    std::string dump_prefix;
};

// One descriptor per frame. A line "frame" starts the next descriptor, which
// begins as a copy of the one before. The last descriptor repeats.
bool parse_config(const std::string &path, std::vector<FrameConfig> &configs, std::string &error);

// Descriptor fields from the 48 descriptor words, as a PUSH takes them
FrameConfig config_from_words(const uint32_t *words);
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
    int seg_id = 0;

    // Inter frames: the block's reference, mode and contexts, all 0 for an
    // intra block except intra_inter_ctx, above_inter and left_inter
    int ref_frame = kRefIntra;
    int inter_mode = kNearestMv;
    int mode_ctx = 0;
    int ref_p1_ctx = 0;
    int ref_p2_ctx = 0;
    int intra_inter_ctx = 0;
    int above_inter = 0;
    int left_inter = 0;
    Mv mv;
    Mv mvd;
    int nearest_source = -1;   // list position of NEARESTMV (MvRefList::source)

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
    kSymYMode     = 9,
    kSymIntraInter = 10,
    kSymRefFrame  = 11,
    kSymInterMode = 12,
    kSymMv        = 13,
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
// Probability context in the flat layout of the Probability Engine Unit,
// section 2. Key and intra-only frames code and adapt coef and skip only.
// Inter frames also use the inter part, which at() addresses by flat offset.
// ----------------------------------------------------------------------------

constexpr int kProbOfsTx8   = 0;
constexpr int kProbOfsCoef  = 12;
constexpr int kProbOfsSkip  = 1740;
constexpr int kProbOfsInter = 1743;
constexpr int kProbCtxSize  = 2039;

constexpr int kProbOfsInterMode  = 1743;
constexpr int kProbOfsIntraInter = 1772;
constexpr int kProbOfsSingleRef  = 1781;
constexpr int kProbOfsYMode      = 1796;
constexpr int kProbOfsUvMode     = 1832;
constexpr int kProbOfsPartition  = 1922;
constexpr int kProbOfsMvJoint    = 1970;
constexpr int kProbOfsMvSign     = 1973;
constexpr int kProbOfsMvClass    = 1975;
constexpr int kProbOfsMvClass0   = 1995;
constexpr int kProbOfsMvBits     = 1997;
constexpr int kProbOfsMvClass0Fp = 2017;
constexpr int kProbOfsMvFp       = 2029;

constexpr int kCountWords     = 1024;
constexpr int kCountFields    = 5;
constexpr int kCountSkipWord  = 576;

struct ProbContext {
    uint8_t tx[kProbOfsCoef - kProbOfsTx8];
    uint8_t coef[4][2][2][6][6][3];
    uint8_t skip[3];
    uint8_t inter[kProbCtxSize - kProbOfsInter];

    void set_defaults();
    const uint8_t *at(int offset) const { return inter + (offset - kProbOfsInter); }
    uint8_t *at(int offset) { return inter + (offset - kProbOfsInter); }
    void to_flat(uint8_t *flat) const;
    void from_flat(const uint8_t *flat);
};

// Context fields of one frame, derived as the decoder derives them
struct ContextRules {
    int frame_type      = 0;   // 0 key, 1 inter, 2 intra-only
    int error_res       = 0;
    int reset_ctx       = 0;   // coded reset_frame_context
    int refresh_ctx     = 0;   // effective refresh_frame_context
    int frame_parallel  = 0;   // effective frame_parallel_decoding_mode
    int ctx_idx         = 0;   // coded and used frame_context_idx
};

// Compressed-header probability updates of one frame
struct ProbUpdates {
    int inter = 0;                       // the frame codes the inter-frame groups
    int coef_update[4] = {0, 0, 0, 0};   // update_coef_probs flag per transform size
    ProbContext before;                  // probabilities as loaded
    ProbContext after;                   // probabilities the frame codes with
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
constexpr int kCostInterModeBase     = 20352;
constexpr int kCostMvJointBase       = 20384;
constexpr int kCostMvCompBase        = 20416;
constexpr int kCostIntraInterBase    = 20544;
constexpr int kCostSingleRef1Base    = 20552;
constexpr int kCostSingleRef2Base    = 20562;
constexpr int kCostEntries           = 20576;

struct CostTables {
    std::vector<uint16_t> entry;

    void build(const ProbContext &context, bool inter = false);
    void build_inter(const ProbContext &context);
    int at(int address) const { return entry[address]; }
    static int coef_component(const ProbContext &context, int slice, int band, int ctx,
                              int component);
};

int bit_cost(int probability, int bit);
int intra_mode_cost(int mode, const uint8_t *probs);
int token_cost(const uint8_t *p, int token, bool with_more);
int token_of_level(int level);

// Reconstruction of a committed frame, as a picture and as its recon buffer
struct RefPicture {
    Picture picture;
    MeReference buffer;
};

struct FrameState {
    FrameConfig config;
    Geometry geometry;
    int qindex = 0;
    std::vector<uint8_t> segment;   // segment of every 8x8 unit, empty without segmentation
    int seg_qindex[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    int seg_tree[7] = {255, 255, 255, 255, 255, 255, 255};
    int lf_level = 0;
    bool keyframe = true;
    int show_frame = 1;
    int layer = 0;
    int last_was_key = 0;
    ContextRules rules;
    ProbContext context;        // as loaded, before the delta updates
    ProbUpdates updates;
    Picture source;
    Picture recon;
    std::vector<SbItems> sbs;
    std::vector<LfBlock> lf_blocks;

    // Inter frames: the frame's mode info as coded, the previous frame's
    // MV field (null when use_prev_mvs is 0), the enabled references and
    // the motion estimation bank of the SB being decided
    MiGrid mi;
    const MiGrid *prev_mvs = nullptr;
    const RefPicture *refs[3] = {nullptr, nullptr, nullptr};
    int inter_refs = 0;
    MeBank me_bank;
    std::vector<std::vector<SymRecord>> tile_records;
    std::vector<uint8_t> frame_bytes;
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

// Segment map from the ROI rectangles, and the segment of an 8x8 unit (0
// without segmentation)
void seg_build_map(FrameState &frame);
int seg_of_unit(const FrameState &frame, int mi_row, int mi_col);
int seg_qindex_of(const FrameState &frame, int segment);

// Segment tree probabilities from the blocks coded in each segment
void seg_tree_probs(FrameState &frame);
int lf_level_from_qindex(int qindex, bool keyframe, bool &defined);
void tok_frame(FrameState &frame);
void tok_counts(const FrameState &frame, std::vector<uint32_t> &counts);
void bsw_write_frame(FrameState &frame);

// ----------------------------------------------------------------------------
// Probability contexts, adaptation and delta updates
// ----------------------------------------------------------------------------

ContextRules derive_context_rules(const FrameConfig &config, int frame_type);

// The four saved contexts as the decoder holds them after the frame's resets
void apply_context_resets(const ContextRules &rules, ProbContext saved[4]);

// Backward adaptation of the coefficient probabilities. pre is the loaded
// context, coded the probabilities after the delta updates, and every byte
// other than a coded coefficient probability is taken from coded.
void adapt_context(const ProbContext &pre, const ProbContext &coded,
                   const std::vector<uint32_t> &counts, uint32_t update_factor, ProbContext &out);
uint32_t update_factor(int frame_type, int last_was_key);

// Adaptation of the inter-frame groups (skip, intra_inter, single_ref,
// inter mode, y and uv mode, partition, MV joint and components) from the
// flat loaded context pre into the flat context out
void adapt_inter_groups(const uint8_t *pre, const std::vector<uint32_t> &counts, uint8_t *out);

// Branch counts (n0, n1) of every probability of the inter-frame groups and
// of skip, by flat context offset; other offsets hold zeros
struct BranchPair {
    uint64_t n0;
    uint64_t n1;
};
void inter_branch_counts(const std::vector<uint32_t> &counts, std::vector<BranchPair> &pairs);

// Context saved by a refreshing frame
void pending_context(const FrameState &frame, const std::vector<uint32_t> &counts,
                     ProbContext &out);

// Chooses the compressed-header updates from the counts
void choose_updates(const ProbContext &loaded, const std::vector<uint32_t> &counts, bool inter,
                    ProbUpdates &updates);

// Flat offsets of the inter-frame entries of the compressed header in coding
// order, and whether an offset is a motion vector probability
const std::vector<int> &inter_header_offsets();
inline bool is_mv_offset(int offset) { return offset >= kProbOfsMvJoint && offset < 2035; }

// Compressed header of a frame
std::vector<uint8_t> compressed_header(const ProbUpdates &updates);

// Delta coding of one probability: the index the decoder maps back to
// new_prob, the probability it derives from an index, and the bits of the
// index's term-subexp code
int delta_index(int new_prob, int old_prob);
int delta_decode(int d, int old_prob);
int delta_bits(int d);

// Update choice terms: C(p) in 1/256 bit, the count-derived probability, the
// gain of one update and the branch counts of a coefficient node
int zero_cost(int p);
int count_probability(uint32_t n0, uint32_t n1);
int64_t update_gain(int old_prob, uint32_t n0, uint32_t n1, int &new_prob);
int64_t mv_update_gain(int old_prob, uint32_t n0, uint32_t n1, int &new_prob);
void coef_branch_counts(const std::vector<uint32_t> &counts, int word, int node, uint32_t &n0,
                        uint32_t &n1);

// ----------------------------------------------------------------------------
// Whole encoder
// ----------------------------------------------------------------------------

struct FrameStatus {
    int tag = 0;
    std::string outcome;
    int bytes = 0;
    int qindex = 0;
    int lf_level = 0;
    int keyframe = 0;
    int frame_type = 0;
    int layer = 0;
    int show = 0;
    int refresh = 0;
};

// Header of a frame that shows the lowest slot of a refresh mask, used to
// let the decoder show a hidden frame in check streams
std::vector<uint8_t> show_existing_frame(int refresh);

// State that changes only when a frame commits
struct RefSlot {
    int width  = 0;
    int height = 0;
    std::shared_ptr<const RefPicture> recon;
};

struct CommittedState {
    int frames_committed = 0;
    int last_width = 0;
    int last_height = 0;
    int last_keyframe = 0;
    int last_show = 0;
    int last_intra_only = 0;
    int kf_pending = 0;
    int phase = 0;
    int last_layer = 0;
    RefSlot slots[8];
    ProbContext contexts[4];
    MiGrid last_mvs;    // MV field of the last committed frame
};

class Encoder {
public:
    Encoder();
    void set_config(const FrameConfig &config) { config_ = config; }
    const CommittedState &committed() const { return state_; }

    bool encode(const uint8_t *nv12, std::vector<uint8_t> &frame_bytes,
                std::vector<uint8_t> &recon_nv12, std::vector<uint8_t> &recon_buffer,
                FrameStatus &status, std::string &error);

private:
    FrameConfig config_;
    CommittedState state_;
    RateControl rc_;
};

// MV field of a frame in the DRAM layout: eight bytes per 8x8 unit (mv_row,
// mv_col, ref_frame), 8 * sb_cols units a row, 8 * sb_rows rows
void store_mv_field(const MiGrid &mi, const Geometry &geometry, std::vector<uint8_t> &out);

// Rate-control settings of a descriptor
RcConfig rc_config(const FrameConfig &config);

int encode_files(const std::string &config_path, const std::string &input_path,
                 const std::string &output_prefix, std::string &error);

}  // namespace wv

#endif
