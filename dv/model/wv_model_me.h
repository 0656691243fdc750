// ============================================================================
// wv_model_me.h : motion estimation windows and search
// ============================================================================

#ifndef WV_MODEL_ME_H
#define WV_MODEL_ME_H

#include <cstdint>
#include <string>
#include <vector>

namespace wv {

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------

constexpr int kMeRefs       = 3;     // LAST, GOLDEN, ALTREF
constexpr int kMeBlocks     = 169;   // block shapes 64x64 down to 8x8
constexpr int kMeBankRefs   = 256;   // entries a reference takes in a bank
constexpr int kMeSpanBytes  = 72;

// ----------------------------------------------------------------------------
// Frames
// ----------------------------------------------------------------------------

// Reference picture in the recon buffer layout: luma rows, then interleaved
// U and V rows, with stride 64 * ceil(width / 64) and the chroma plane
// 64 * ceil(height / 64) luma rows after the luma plane
struct MeReference {
    int width = 0;
    int height = 0;
    std::vector<uint8_t> bytes;

    void init(int w, int h);
    int stride() const;
    int plane_rows() const;
    uint8_t &luma(int x, int y);
    uint8_t luma(int x, int y) const;
    uint8_t &chroma(int byte, int y);
    uint8_t chroma(int byte, int y) const;
};

// Entry of the previous frame's MV field, eighth pels
struct MeFieldEntry {
    int mv_row = 0;
    int mv_col = 0;
    int ref_frame = 0;    // 0 intra, 1 LAST, 2 GOLDEN, 3 ALTREF
};

struct MeFrameParams {
    int width = 0;
    int height = 0;
    int qindex = 0;
    int ref_enable = 0;   // bit r for reference r
    bool inter = false;
    bool use_prev_mvs = false;
};

// One candidate table entry, vector in eighth pels
struct MeCandidate {
    int mv_row = 0;
    int mv_col = 0;
    int cost = 0;
    bool valid = false;
};

struct MeBank {
    MeCandidate entry[kMeRefs][kMeBankRefs];
};

// One row command of a window fill, address relative to the buffer base
struct MeFillCommand {
    int plane;
    int row;
    uint64_t offset;
    int beats;
};

// Block shape and position of a candidate table index
struct MeBlockShape {
    int width;
    int height;
    int x;      // pixel offset inside the SB
    int y;
};
MeBlockShape me_block_shape(int index);

// MV cost of a difference in quarter pels
int me_mv_cost(int qindex, int row, int col);

// ----------------------------------------------------------------------------
// Window of one reference: ring of strip slots with clamped reads
// ----------------------------------------------------------------------------

class MeWindow {
public:
    void init(int ref, const MeReference *picture, int sb_rows);

    int slots() const { return slots_; }
    int reach() const { return reach_; }
    int strips() const { return strip_cols_ * sb_rows_; }
    int filled() const { return filled_; }
    int released() const { return released_; }

    // Fill commands of strip g in order, luma rows then chroma rows
    void strip_commands(int g, std::vector<MeFillCommand> &commands) const;

    // Fills strips while the ring has room, up to strip last
    void fill_to(int last);
    // Mode decision has left SB (r, k)
    void leave_sb(int sb_row, int sb_col);
    bool resident(int g) const;

    // Clamped reads for an SB of row sb_row, through the ring
    int luma(int sb_row, int x, int y) const;
    int decimated(int sb_row, int u, int v) const;
    void span(int sb_row, int plane, int x, int y, uint8_t out[kMeSpanBytes]) const;

    bool failed() const { return !error_.empty(); }
    const std::string &error() const { return error_; }

private:
    struct Slot {
        int strip = -1;
        std::vector<uint16_t> luma;     // values above 255 mark rows never fetched
        std::vector<uint16_t> chroma;
        std::vector<uint16_t> decimated;
    };

    void fill_strip(int g);
    const Slot *slot_of(int sb_row, int x) const;
    int stored(const std::vector<uint16_t> &data, int index) const;
    void fail(const std::string &message) const;

    const MeReference *picture_ = nullptr;
    int ref_ = 0;
    int slots_ = 0;
    int reach_ = 0;
    int margin_ = 0;
    int rows_ = 0;
    int strip_cols_ = 0;
    int sb_rows_ = 0;
    int filled_ = 0;
    int released_ = 0;
    std::vector<Slot> ring_;
    mutable std::string error_;
};

// ----------------------------------------------------------------------------
// Motion search of a frame, one SB at a time in raster order
// ----------------------------------------------------------------------------

class MotionSearch {
public:
    // refs[r] may be null for a reference that is not enabled, and field
    // (mi rows of 8 * sb_cols entries) may be null when use_prev_mvs is 0
    bool start_frame(const MeFrameParams &params, const MeReference *const refs[kMeRefs],
                     const std::vector<MeFieldEntry> *field, std::string &error);

    // source holds the SB's 64x64 luma as the source bank gives it
    bool search_sb(int sb_row, int sb_col, const uint8_t *source, MeBank &bank,
                   std::string &error);

    // Without sub-pel every block keeps its integer result, for a search
    // engine that is built without it
    void set_subpel(bool enable) { subpel_enable_ = enable; }

    bool searched(int ref) const { return searched_[ref]; }
    const MeWindow &window(int ref) const { return windows_[ref]; }

    // Integer and sub-pel results of the last SB, before the table format
    struct BlockResult {
        int row;      // quarter pels
        int col;
        int cost;
    };
    const BlockResult &result(int ref, int index) const { return results_[ref][index]; }

private:
    struct Vector {
        int row;
        int col;
        bool operator==(const Vector &other) const {
            return row == other.row && col == other.col;
        }
    };

    void predictors(int ref, int sb_row, int sb_col, std::vector<Vector> &list) const;
    void coarse(int ref, int sb_row, int sb_col, const std::vector<Vector> &list,
                Vector best[5]) const;
    void refine(int ref, int sb_row, int sb_col, const Vector centers[5], Vector p0);
    void subpel(int ref, int sb_row, int sb_col, Vector p0);
    int mv_cost(int row, int col) const;
    int subpel_cost(int ref, int sb_row, int sb_col, const MeBlockShape &shape, int q_row,
                    int q_col, Vector p0) const;

    MeFrameParams params_;
    int sb_cols_ = 0;
    int sb_rows_ = 0;
    bool searched_[kMeRefs] = {false, false, false};
    const MeReference *refs_[kMeRefs] = {nullptr, nullptr, nullptr};
    const std::vector<MeFieldEntry> *field_ = nullptr;
    MeWindow windows_[kMeRefs];
    Vector left_[kMeRefs] = {{0, 0}, {0, 0}, {0, 0}};
    int next_sb_ = 0;
    bool subpel_enable_ = true;
    mutable bool range_error_ = false;

    uint8_t source_[64][64];
    uint8_t source_decimated_[16][16];
    BlockResult results_[kMeRefs][kMeBlocks];
};

}  // namespace wv

#endif
