// ============================================================================
// wv_model_inter.h : reference MV list, contexts and inter prediction
// ============================================================================

#ifndef WV_MODEL_INTER_H
#define WV_MODEL_INTER_H

#include <cstdint>
#include <vector>

#include "wv_model_lf.h"

namespace wv {

// ----------------------------------------------------------------------------
// Vectors and mode info
// ----------------------------------------------------------------------------

// Eighth pels, row first as the MV field entry holds them
struct Mv {
    int row = 0;
    int col = 0;
    bool operator==(const Mv &other) const { return row == other.row && col == other.col; }
    bool operator!=(const Mv &other) const { return !(*this == other); }
};

enum RefFrame {
    kRefIntra  = 0,
    kRefLast   = 1,
    kRefGolden = 2,
    kRefAltref = 3,
};

// Numbering of the count words, the records and the block item
enum InterMode {
    kNearestMv = 0,
    kNearMv    = 1,
    kZeroMv    = 2,
    kNewMv     = 3,
};

// One 8x8 unit of a frame. inter_mode is used only where ref_frame is not
// kRefIntra.
struct MiInfo {
    int ref_frame = kRefIntra;
    int inter_mode = kNearestMv;
    Mv mv;
};

struct MiGrid {
    int mi_rows = 0;
    int mi_cols = 0;
    std::vector<MiInfo> units;

    void init(int rows, int cols);
    MiInfo &at(int mi_row, int mi_col) { return units[static_cast<size_t>(mi_row) * mi_cols + mi_col]; }
    const MiInfo &at(int mi_row, int mi_col) const {
        return units[static_cast<size_t>(mi_row) * mi_cols + mi_col];
    }
    // Writes every unit of a block that lies inside the frame
    void set_block(int mi_row, int mi_col, int mi_width, int mi_height, const MiInfo &info);
};

// ----------------------------------------------------------------------------
// Reference MV list of one block and one reference
// ----------------------------------------------------------------------------

struct MvRefQuery {
    int mi_row = 0;
    int mi_col = 0;
    int width = 8;              // luma pixels, 8 to 64
    int height = 8;
    int ref_frame = kRefLast;
    int tile_mi_col_start = 0;
    int tile_mi_col_end = 0;    // exclusive, at most mi_cols
};

struct MvRefList {
    int found = 0;              // distinct candidates before zero fill, 0 to 2
    Mv raw[2];                  // candidates as found, zero filled
    // Where each candidate was found: 0 to 7 a neighbour position on the
    // same reference, 8 the previous frame's unit, 10 to 17 and 18 the same
    // on another reference, -1 the zero fill
    int source[2] = {-1, -1};
    Mv nearest;                 // after the clamp and the precision lowering
    Mv near;
    int mode_ctx = 0;           // 0 to 6
};

// prev is the previous frame's MV field, or nullptr when use_prev_mvs is 0
void find_mv_refs(const MiGrid &grid, const MiGrid *prev, const MvRefQuery &query,
                  MvRefList &list);

// single_ref contexts of node 0 (p1) and node 1 (p2)
void single_ref_contexts(const MiGrid &grid, int tile_mi_col_start, int mi_row, int mi_col,
                         int &p1, int &p2);

// Inter mode context from the modes of the first two list positions
int inter_mode_context(const MiGrid &grid, const MvRefQuery &query);

// Neighbour position i (0 to 7) of a block shape as (row, column) offsets in
// 8x8 units
void mv_ref_offset(int width, int height, int i, int &row, int &col);

// ----------------------------------------------------------------------------
// Motion-compensated prediction
// ----------------------------------------------------------------------------

// Regular 8-tap prediction of w x h samples of one plane at (x, y) in plane
// pixels, reading the reference clamped to its frame of frame_width x
// frame_height plane pixels. mv is the block's vector in eighth luma pels.
void inter_predict(const Plane &reference, int frame_width, int frame_height, bool chroma, int x,
                   int y, int w, int h, const Mv &mv, uint8_t *pred, int stride);

extern const int kRegularFilter[16][8];

// ----------------------------------------------------------------------------
// MV difference coding
// ----------------------------------------------------------------------------

// Joint of a difference: 0 zero, 1 column only, 2 row only, 3 both
int mv_joint(const Mv &diff);

// Fields of one nonzero component in eighth pels (even, as no hp bit is
// coded): sign, class, the class0 bit or the integer bits, fp
struct MvComponentFields {
    int sign = 0;
    int mv_class = 0;
    int class0 = 0;
    int bits = 0;       // class 1 and above, mv_class bits
    int fp = 0;
};
MvComponentFields mv_component_fields(int value);

// Bits coded at each node on the path to a leaf, root first, in the node
// numbering of the probabilities
struct TreeBits {
    int length = 0;
    int node[10] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    int bit[10] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
};
TreeBits inter_mode_bits(int inter_mode);
TreeBits four_leaf_bits(int leaf);     // joint, class0_fp and fp trees
TreeBits mv_class_bits(int mv_class);

}  // namespace wv

#endif
