// ============================================================================
// wv_model_inter.cc : reference MV list, contexts and inter prediction
// ============================================================================

#include "wv_model_inter.h"

#include <algorithm>
#include <cstdlib>
#include <initializer_list>

namespace wv {

// ============================================================================
// Mode info grid
// ============================================================================

void MiGrid::init(int rows, int cols) {
    mi_rows = rows;
    mi_cols = cols;
    units.assign(static_cast<size_t>(rows) * cols, MiInfo());
}

void MiGrid::set_block(int mi_row, int mi_col, int mi_width, int mi_height, const MiInfo &info) {
    for (int r = mi_row; r < std::min(mi_row + mi_height, mi_rows); r++) {
        for (int c = mi_col; c < std::min(mi_col + mi_width, mi_cols); c++) {
            at(r, c) = info;
        }
    }
}

// ============================================================================
// Reference MV list
// ============================================================================

namespace {

// Neighbour positions {column, row} in 8x8 units by block shape, the first
// two of which also give the inter mode context
struct ShapeOffsets {
    int width;
    int height;
    int offset[8][2];
};

const ShapeOffsets kShapeOffsets[] = {
    {64, 64, {{3, -1}, {-1, 3}, {4, -1}, {-1, 4}, {-1, -1}, {0, -1}, {-1, 0}, {6, -1}}},
    {64, 32, {{0, -1}, {-1, 0}, {4, -1}, {-1, 2}, {-1, -1}, {0, -3}, {-3, 0}, {2, -1}}},
    {32, 64, {{-1, 0}, {0, -1}, {-1, 4}, {2, -1}, {-1, -1}, {-3, 0}, {0, -3}, {-1, 2}}},
    {32, 32, {{1, -1}, {-1, 1}, {2, -1}, {-1, 2}, {-1, -1}, {0, -3}, {-3, 0}, {-3, -3}}},
    {32, 16, {{0, -1}, {-1, 0}, {2, -1}, {-1, -1}, {-1, 1}, {0, -3}, {-3, 0}, {-3, -3}}},
    {16, 32, {{-1, 0}, {0, -1}, {-1, 2}, {-1, -1}, {1, -1}, {-3, 0}, {0, -3}, {-3, -3}}},
    {16, 16, {{0, -1}, {-1, 0}, {1, -1}, {-1, 1}, {-1, -1}, {0, -3}, {-3, 0}, {-3, -3}}},
    {16, 8, {{0, -1}, {-1, 0}, {1, -1}, {-1, -1}, {0, -2}, {-2, 0}, {-2, -1}, {-1, -2}}},
    {8, 16, {{-1, 0}, {0, -1}, {-1, 1}, {-1, -1}, {-2, 0}, {0, -2}, {-1, -2}, {-2, -1}}},
    {8, 8, {{0, -1}, {-1, 0}, {-1, -1}, {0, -2}, {-2, 0}, {-1, -2}, {-2, -1}, {-2, -2}}},
};

const ShapeOffsets &shape_offsets(int width, int height) {
    for (const ShapeOffsets &shape : kShapeOffsets) {
        if (shape.width == width && shape.height == height) {
            return shape;
        }
    }
    std::abort();
}

// Context counter weight of a neighbour's mode, and the context of each sum
int mode_weight(const MiInfo &info) {
    if (info.ref_frame == kRefIntra) {
        return 9;
    }
    static const int kWeight[4] = {0, 0, 3, 1};
    return kWeight[info.inter_mode];
}

int counter_context(int counter) {
    switch (counter) {
        case 0: return 2;
        case 1: return 3;
        case 2: return 4;
        case 3: return 1;
        case 4: return 3;
        case 6: return 0;
        case 9: return 5;
        case 10: return 5;
        case 12: return 5;
        case 18: return 6;
        default: std::abort();
    }
}

bool inside(const MiGrid &grid, const MvRefQuery &query, int col, int row) {
    return col >= query.tile_mi_col_start && col < query.tile_mi_col_end && row >= 0 &&
           row < grid.mi_rows;
}

int round_toward_zero_even(int value) {
    if (value & 1) {
        return value < 0 ? value + 1 : value - 1;
    }
    return value;
}

// Candidate collector: keeps the first vector and a second one that differs
// from it, comparing the vectors as found
struct Collector {
    Mv list[2];
    int source[2] = {-1, -1};
    int count = 0;

    bool add(const Mv &mv, int from) {
        if (count == 0 || mv != list[0]) {
            source[count] = from;
            list[count++] = mv;
        }
        return count == 2;
    }
};

}  // namespace

void mv_ref_offset(int width, int height, int i, int &row, int &col) {
    const ShapeOffsets &shape = shape_offsets(width, height);
    col = shape.offset[i][0];
    row = shape.offset[i][1];
}

int inter_mode_context(const MiGrid &grid, const MvRefQuery &query) {
    const ShapeOffsets &shape = shape_offsets(query.width, query.height);
    int counter = 0;
    for (int i = 0; i < 2; i++) {
        const int col = query.mi_col + shape.offset[i][0];
        const int row = query.mi_row + shape.offset[i][1];
        if (inside(grid, query, col, row)) {
            counter += mode_weight(grid.at(row, col));
        }
    }
    return counter_context(counter);
}

void find_mv_refs(const MiGrid &grid, const MiGrid *prev, const MvRefQuery &query,
                  MvRefList &list) {
    const ShapeOffsets &shape = shape_offsets(query.width, query.height);
    Collector collector;
    bool done = false;

    // Neighbours on the same reference
    for (int i = 0; i < 8 && !done; i++) {
        const int col = query.mi_col + shape.offset[i][0];
        const int row = query.mi_row + shape.offset[i][1];
        if (inside(grid, query, col, row)) {
            const MiInfo &info = grid.at(row, col);
            if (info.ref_frame == query.ref_frame) {
                done = collector.add(info.mv, i);
            }
        }
    }

    // Co-located unit of the previous frame on the same reference
    if (!done && prev) {
        const MiInfo &info = prev->at(query.mi_row, query.mi_col);
        if (info.ref_frame == query.ref_frame) {
            done = collector.add(info.mv, 8);
        }
    }

    // Neighbours on another reference. Every sign bias is 0, so no vector
    // is inverted.
    for (int i = 0; i < 8 && !done; i++) {
        const int col = query.mi_col + shape.offset[i][0];
        const int row = query.mi_row + shape.offset[i][1];
        if (inside(grid, query, col, row)) {
            const MiInfo &info = grid.at(row, col);
            if (info.ref_frame != kRefIntra && info.ref_frame != query.ref_frame) {
                done = collector.add(info.mv, 10 + i);
            }
        }
    }
    if (!done && prev) {
        const MiInfo &info = prev->at(query.mi_row, query.mi_col);
        if (info.ref_frame != kRefIntra && info.ref_frame != query.ref_frame) {
            done = collector.add(info.mv, 18);
        }
    }

    list.found = collector.count;
    list.raw[0] = collector.count > 0 ? collector.list[0] : Mv();
    list.raw[1] = collector.count > 1 ? collector.list[1] : Mv();
    list.source[0] = collector.source[0];
    list.source[1] = collector.source[1];

    // Clamp to 16 pels beyond the frame's mi grid, which can move a zero
    // fill of a block that crosses the right or bottom edge
    const int mi_w = query.width >> 3;
    const int mi_h = query.height >> 3;
    const int min_col = -(128 + query.mi_col * 64);
    const int min_row = -(128 + query.mi_row * 64);
    const int max_col = 128 + (grid.mi_cols - query.mi_col - mi_w) * 64;
    const int max_row = 128 + (grid.mi_rows - query.mi_row - mi_h) * 64;
    Mv out[2];
    for (int i = 0; i < 2; i++) {
        out[i].col = round_toward_zero_even(std::clamp(list.raw[i].col, min_col, max_col));
        out[i].row = round_toward_zero_even(std::clamp(list.raw[i].row, min_row, max_row));
    }
    list.nearest = out[0];
    list.near = out[1];
    list.mode_ctx = inter_mode_context(grid, query);
}

// ============================================================================
// single_ref contexts
// ============================================================================

void single_ref_contexts(const MiGrid &grid, int tile_mi_col_start, int mi_row, int mi_col,
                         int &p1, int &p2) {
    const bool have_above = mi_row > 0;
    const bool have_left = mi_col > tile_mi_col_start;
    const int above = have_above ? grid.at(mi_row - 1, mi_col).ref_frame : kRefIntra;
    const int left = have_left ? grid.at(mi_row, mi_col - 1).ref_frame : kRefIntra;
    const bool above_inter = have_above && above != kRefIntra;
    const bool left_inter = have_left && left != kRefIntra;

    // Node 0: LAST against the others
    if (above_inter && left_inter) {
        p1 = 2 * (above == kRefLast) + 2 * (left == kRefLast);
    } else if (above_inter) {
        p1 = 4 * (above == kRefLast);
    } else if (left_inter) {
        p1 = 4 * (left == kRefLast);
    } else {
        p1 = 2;
    }

    // Node 1: GOLDEN against ALTREF
    if (have_above && have_left) {
        if (!above_inter && !left_inter) {
            p2 = 2;
        } else if (!above_inter || !left_inter) {
            const int edge = above_inter ? above : left;
            p2 = edge == kRefLast ? 3 : 4 * (edge == kRefGolden);
        } else if (above == kRefLast && left == kRefLast) {
            p2 = 3;
        } else if (above == kRefLast || left == kRefLast) {
            const int edge = above == kRefLast ? left : above;
            p2 = 4 * (edge == kRefGolden);
        } else {
            p2 = 2 * (above == kRefGolden) + 2 * (left == kRefGolden);
        }
    } else if (have_above || have_left) {
        const int edge = have_above ? above : left;
        if (edge == kRefIntra || edge == kRefLast) {
            p2 = 2;
        } else {
            p2 = 4 * (edge == kRefGolden);
        }
    } else {
        p2 = 2;
    }
}

// ============================================================================
// Motion-compensated prediction
// ============================================================================

const int kRegularFilter[16][8] = {
    {0, 0, 0, 128, 0, 0, 0, 0},        {0, 1, -5, 126, 8, -3, 1, 0},
    {-1, 3, -10, 122, 18, -6, 2, 0},   {-1, 4, -13, 118, 27, -9, 3, -1},
    {-1, 4, -16, 112, 37, -11, 4, -1}, {-1, 5, -18, 105, 48, -14, 4, -1},
    {-1, 5, -19, 97, 58, -16, 5, -1},  {-1, 6, -19, 88, 68, -18, 5, -1},
    {-1, 6, -19, 78, 78, -19, 6, -1},  {-1, 5, -18, 68, 88, -19, 6, -1},
    {-1, 5, -16, 58, 97, -19, 5, -1},  {-1, 4, -14, 48, 105, -18, 5, -1},
    {-1, 4, -11, 37, 112, -16, 4, -1}, {-1, 3, -9, 27, 118, -13, 4, -1},
    {0, 2, -6, 18, 122, -10, 3, -1},   {0, 1, -3, 8, 126, -5, 1, 0},
};

void inter_predict(const Plane &reference, int frame_width, int frame_height, bool chroma, int x,
                   int y, int w, int h, const Mv &mv, uint8_t *pred, int stride) {
    // Position in sixteenth pels of the plane
    const int pos_x = x * 16 + (chroma ? mv.col : mv.col * 2);
    const int pos_y = y * 16 + (chroma ? mv.row : mv.row * 2);
    const int int_x = pos_x >> 4;
    const int int_y = pos_y >> 4;
    const int *taps_x = kRegularFilter[pos_x & 15];
    const int *taps_y = kRegularFilter[pos_y & 15];

    auto sample = [&](int sx, int sy) {
        sx = std::clamp(sx, 0, frame_width - 1);
        sy = std::clamp(sy, 0, frame_height - 1);
        return static_cast<int>(reference.at(sx, sy));
    };

    // Horizontal pass over h + 7 rows, rounded to pixels
    std::vector<int> horizontal(static_cast<size_t>(h + 7) * w);
    for (int i = 0; i < h + 7; i++) {
        for (int j = 0; j < w; j++) {
            int sum = 0;
            for (int t = 0; t < 8; t++) {
                sum += taps_x[t] * sample(int_x + j + t - 3, int_y + i - 3);
            }
            horizontal[static_cast<size_t>(i) * w + j] = std::clamp((sum + 64) >> 7, 0, 255);
        }
    }

    // Vertical pass
    for (int i = 0; i < h; i++) {
        for (int j = 0; j < w; j++) {
            int sum = 0;
            for (int t = 0; t < 8; t++) {
                sum += taps_y[t] * horizontal[static_cast<size_t>(i + t) * w + j];
            }
            pred[i * stride + j] = static_cast<uint8_t>(std::clamp((sum + 64) >> 7, 0, 255));
        }
    }
}

// ============================================================================
// MV difference coding
// ============================================================================

int mv_joint(const Mv &diff) {
    return (diff.row != 0 ? 2 : 0) | (diff.col != 0 ? 1 : 0);
}

MvComponentFields mv_component_fields(int value) {
    MvComponentFields fields;
    fields.sign = value < 0 ? 1 : 0;
    const int magnitude = std::abs(value) - 1;
    int mv_class = 0;
    while (mv_class < 10 && magnitude >= (16 << mv_class)) {
        mv_class++;
    }
    fields.mv_class = mv_class;
    const int offset = mv_class == 0 ? magnitude : magnitude - (8 << mv_class);
    if (mv_class == 0) {
        fields.class0 = offset >> 3;
    } else {
        fields.bits = offset >> 3;
    }
    fields.fp = (offset >> 1) & 3;
    return fields;
}

namespace {

TreeBits tree_bits(std::initializer_list<int> nodes, std::initializer_list<int> bits) {
    TreeBits path;
    for (int node : nodes) {
        path.node[path.length++] = node;
    }
    int i = 0;
    for (int bit : bits) {
        path.bit[i++] = bit;
    }
    return path;
}

}  // namespace

TreeBits inter_mode_bits(int inter_mode) {
    switch (inter_mode) {
        case kZeroMv: return tree_bits({0}, {0});
        case kNearestMv: return tree_bits({0, 1}, {1, 0});
        case kNearMv: return tree_bits({0, 1, 2}, {1, 1, 0});
        default: return tree_bits({0, 1, 2}, {1, 1, 1});
    }
}

TreeBits four_leaf_bits(int leaf) {
    switch (leaf) {
        case 0: return tree_bits({0}, {0});
        case 1: return tree_bits({0, 1}, {1, 0});
        case 2: return tree_bits({0, 1, 2}, {1, 1, 0});
        default: return tree_bits({0, 1, 2}, {1, 1, 1});
    }
}

TreeBits mv_class_bits(int mv_class) {
    switch (mv_class) {
        case 0: return tree_bits({0}, {0});
        case 1: return tree_bits({0, 1}, {1, 0});
        case 2: return tree_bits({0, 1, 2, 3}, {1, 1, 0, 0});
        case 3: return tree_bits({0, 1, 2, 3}, {1, 1, 0, 1});
        case 4: return tree_bits({0, 1, 2, 4, 5}, {1, 1, 1, 0, 0});
        case 5: return tree_bits({0, 1, 2, 4, 5}, {1, 1, 1, 0, 1});
        case 6: return tree_bits({0, 1, 2, 4, 6}, {1, 1, 1, 1, 0});
        case 7: return tree_bits({0, 1, 2, 4, 6, 7, 8}, {1, 1, 1, 1, 1, 0, 0});
        case 8: return tree_bits({0, 1, 2, 4, 6, 7, 8}, {1, 1, 1, 1, 1, 0, 1});
        case 9: return tree_bits({0, 1, 2, 4, 6, 7, 9}, {1, 1, 1, 1, 1, 1, 0});
        default: return tree_bits({0, 1, 2, 4, 6, 7, 9}, {1, 1, 1, 1, 1, 1, 1});
    }
}

}  // namespace wv
