// ============================================================================
// wv_model_search.cc : partition search of one SB
// ============================================================================

#include <algorithm>

#include "wv_model_md.h"

namespace wv {

// ----------------------------------------------------------------------------
// Exhaustive recursion
// ----------------------------------------------------------------------------

struct NodeState {
    MdContext ctx;
    AreaStore area;
    size_t lf_count;
};

static bool code_alternative(FrameState &frame, MdContext &ctx, int level, int mi_row,
                             int mi_col, int partition, std::vector<Item> &items, int64_t &cost,
                             std::string &error);

static bool search_node(FrameState &frame, MdContext &ctx, int level, int mi_row, int mi_col,
                        std::vector<Item> &items, int64_t &cost, std::string &error) {
    const Geometry &geometry = frame.geometry;
    cost = 0;
    if (mi_row >= geometry.mi_rows || mi_col >= geometry.mi_cols) {
        return true;
    }
    const int hbs = 4 >> level;
    const bool has_rows = mi_row + hbs < geometry.mi_rows;
    const bool has_cols = mi_col + hbs < geometry.mi_cols;

    std::vector<int> options;
    if (has_rows && has_cols) {
        options = {kPartNone, kPartHorz, kPartVert, kPartSplit};
    } else if (has_cols) {
        options = {kPartHorz, kPartSplit};
    } else if (has_rows) {
        options = {kPartVert, kPartSplit};
    } else {
        options = {kPartSplit};
    }

    NodeState start;
    start.ctx = ctx;
    start.area.save(frame.recon, mi_col * 8, mi_row * 8, 64 >> level);
    start.lf_count = frame.lf_blocks.size();

    NodeState best;
    std::vector<Item> best_items;
    std::vector<LfBlock> best_lf;
    int64_t best_cost = -1;
    for (size_t i = 0; i < options.size(); i++) {
        if (i > 0) {
            ctx = start.ctx;
            start.area.restore(frame.recon);
            frame.lf_blocks.resize(start.lf_count);
        }
        std::vector<Item> alt;
        int64_t alt_cost = 0;
        if (!code_alternative(frame, ctx, level, mi_row, mi_col, options[i], alt, alt_cost,
                              error)) {
            return false;
        }
        if (best_cost < 0 || alt_cost < best_cost) {
            best_cost = alt_cost;
            best.ctx = ctx;
            best.area.save(frame.recon, mi_col * 8, mi_row * 8, 64 >> level);
            best_items.swap(alt);
            best_lf.assign(frame.lf_blocks.begin() + start.lf_count, frame.lf_blocks.end());
        }
    }

    ctx = best.ctx;
    best.area.restore(frame.recon);
    frame.lf_blocks.resize(start.lf_count);
    frame.lf_blocks.insert(frame.lf_blocks.end(), best_lf.begin(), best_lf.end());
    items.insert(items.end(), best_items.begin(), best_items.end());
    cost = best_cost;
    return true;
}

static bool code_alternative(FrameState &frame, MdContext &ctx, int level, int mi_row,
                             int mi_col, int partition, std::vector<Item> &items, int64_t &cost,
                             std::string &error) {
    const Geometry &geometry = frame.geometry;
    const int64_t rdmult = rd_multiplier(frame.qindex);
    const int size = 64 >> level;
    const int hbs = 4 >> level;

    const Item part = md_partition_item(frame, ctx, level, mi_row, mi_col, partition);
    items.push_back(part);
    cost = rd_cost(0, md_partition_rate(frame.costs, part), rdmult);

    auto block = [&](int r, int c, int width, int height) {
        Item item;
        BlockCost block_cost;
        if (!md_code_block(frame, ctx, r, c, width, height, item, block_cost, error)) {
            return false;
        }
        cost += rd_cost(block_cost.distortion, block_cost.rate, rdmult);
        items.push_back(item);
        return true;
    };

    if (level == 3) {
        switch (partition) {
        case kPartNone:  return block(mi_row, mi_col, 8, 8);
        case kPartHorz:  return block(mi_row, mi_col, 8, 4);
        case kPartVert:  return block(mi_row, mi_col, 4, 8);
        default:         return block(mi_row, mi_col, 4, 4);
        }
    }

    switch (partition) {
    case kPartNone:
        return block(mi_row, mi_col, size, size);
    case kPartHorz:
        if (!block(mi_row, mi_col, size, size / 2)) {
            return false;
        }
        if (mi_row + hbs < geometry.mi_rows) {
            return block(mi_row + hbs, mi_col, size, size / 2);
        }
        return true;
    case kPartVert:
        if (!block(mi_row, mi_col, size / 2, size)) {
            return false;
        }
        if (mi_col + hbs < geometry.mi_cols) {
            return block(mi_row, mi_col + hbs, size / 2, size);
        }
        return true;
    default:
        for (int q = 0; q < 4; q++) {
            int64_t child = 0;
            if (!search_node(frame, ctx, level + 1, mi_row + (q >> 1) * hbs,
                             mi_col + (q & 1) * hbs, items, child, error)) {
                return false;
            }
            cost += child;
        }
        return true;
    }
}

bool search_sb(FrameState &frame, MdContext &ctx, int sb_row, int sb_col,
               std::vector<Item> &items, std::string &error) {
    int64_t cost = 0;
    return search_node(frame, ctx, 0, sb_row * 8, sb_col * 8, items, cost, error);
}

}  // namespace wv
