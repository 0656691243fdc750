// ============================================================================
// wv_model_search.cc : partition search of one SB
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <string>

#include "wv_model_md.h"

namespace wv {

// ----------------------------------------------------------------------------
// Search controls and node results
// ----------------------------------------------------------------------------

struct SearchControl {
    bool prune;
    bool guard;
};

struct NodeResult {
    int64_t cost = 0;
    int64_t units = 0;
};

struct NodeState {
    MdContext ctx;
    AreaStore area;
    size_t lf_count = 0;
};

static bool search_node(FrameState &frame, MdContext &ctx, const SearchControl &control,
                        int level, int mi_row, int mi_col, int64_t allowance, bool closed_above,
                        std::vector<Item> &items, NodeResult &result, std::string &error);

// ----------------------------------------------------------------------------
// Blocks of an option
// ----------------------------------------------------------------------------

struct BlockShape {
    int mi_row;
    int mi_col;
    int width;
    int height;
};

// Blocks of an option with no node below it, in coding order
static std::vector<BlockShape> option_blocks(const Geometry &geometry, int level, int mi_row,
                                             int mi_col, int partition) {
    const int size = 64 >> level;
    const int hbs = 4 >> level;
    if (level == 3) {
        switch (partition) {
        case kPartNone:  return {{mi_row, mi_col, 8, 8}};
        case kPartHorz:  return {{mi_row, mi_col, 8, 4}};
        case kPartVert:  return {{mi_row, mi_col, 4, 8}};
        default:         return {{mi_row, mi_col, 4, 4}};
        }
    }
    std::vector<BlockShape> blocks;
    switch (partition) {
    case kPartNone:
        blocks.push_back({mi_row, mi_col, size, size});
        break;
    case kPartHorz:
        blocks.push_back({mi_row, mi_col, size, size / 2});
        if (mi_row + hbs < geometry.mi_rows) {
            blocks.push_back({mi_row + hbs, mi_col, size, size / 2});
        }
        break;
    case kPartVert:
        blocks.push_back({mi_row, mi_col, size / 2, size});
        if (mi_col + hbs < geometry.mi_cols) {
            blocks.push_back({mi_row, mi_col + hbs, size / 2, size});
        }
        break;
    default:
        break;
    }
    return blocks;
}

static int64_t option_units(const FrameState &frame, int level, int mi_row, int mi_col,
                            int partition) {
    const Geometry &geometry = frame.geometry;
    int64_t units = 0;
    for (const BlockShape &b : option_blocks(geometry, level, mi_row, mi_col, partition)) {
        units += md_block_units(geometry, b.mi_row, b.mi_col, b.width, b.height,
                                frame.inter_refs);
    }
    return units;
}

// ----------------------------------------------------------------------------
// Segments
// ----------------------------------------------------------------------------

static int segment_at(const FrameState &frame, int mi_row, int mi_col) {
    if (frame.segment.empty()) {
        return 0;
    }
    return frame.segment[static_cast<size_t>(mi_row) * frame.geometry.mi_cols + mi_col];
}

// rdmult of a segment, the frame's own without segmentation
static int64_t segment_rdmult(const FrameState &frame, int segment) {
    return rd_multiplier(frame.segment.empty() ? frame.qindex : frame.seg_qindex[segment]);
}

// Every in-frame 8x8 unit of the area lies in one segment
static bool one_segment(const FrameState &frame, int mi_row, int mi_col, int mi_height,
                        int mi_width) {
    const Geometry &geometry = frame.geometry;
    const int first = segment_at(frame, mi_row, mi_col);
    for (int r = mi_row; r < std::min(mi_row + mi_height, geometry.mi_rows); r++) {
        for (int c = mi_col; c < std::min(mi_col + mi_width, geometry.mi_cols); c++) {
            if (segment_at(frame, r, c) != first) {
                return false;
            }
        }
    }
    return true;
}

// No block of the option spans two segments
static bool segment_legal(const FrameState &frame, int level, int mi_row, int mi_col,
                          int partition) {
    if (level == 3 || partition == kPartSplit) {
        return true;
    }
    for (const BlockShape &b : option_blocks(frame.geometry, level, mi_row, mi_col, partition)) {
        if (!one_segment(frame, b.mi_row, b.mi_col, b.height / 8, b.width / 8)) {
            return false;
        }
    }
    return true;
}

// ----------------------------------------------------------------------------
// One option of a node
// ----------------------------------------------------------------------------

static bool code_option(FrameState &frame, MdContext &ctx, const SearchControl &control,
                        int level, int mi_row, int mi_col, int partition, int64_t split_allowance,
                        bool closed, std::vector<Item> &items, NodeResult &result,
                        std::string &error) {
    const Geometry &geometry = frame.geometry;
    const int hbs = 4 >> level;

    const Item part = md_partition_item(frame, ctx, level, mi_row, mi_col, partition);
    items.push_back(part);
    result.cost = rd_cost(0, md_partition_rate(frame.costs, part),
                          segment_rdmult(frame, segment_at(frame, mi_row, mi_col)));
    result.units = 0;

    if (partition != kPartSplit || level == 3) {
        for (const BlockShape &b : option_blocks(geometry, level, mi_row, mi_col, partition)) {
            Item item;
            BlockCost block_cost;
            if (!md_code_block(frame, ctx, b.mi_row, b.mi_col, b.width, b.height, item,
                               block_cost, error)) {
                return false;
            }
            result.cost += rd_cost(block_cost.distortion, block_cost.rate,
                                   segment_rdmult(frame, segment_at(frame, b.mi_row, b.mi_col)));
            result.units += md_block_units(geometry, b.mi_row, b.mi_col, b.width, b.height,
                                           frame.inter_refs);
            items.push_back(item);
        }
        return true;
    }

    // Children share what is left of the allowance as they are entered
    static const int kShare[5] = {0, 16, 8, 5, 4};
    int visited = 0;
    for (int q = 0; q < 4; q++) {
        visited += mi_row + (q >> 1) * hbs < geometry.mi_rows &&
                   mi_col + (q & 1) * hbs < geometry.mi_cols;
    }
    int64_t spent = 0;
    for (int q = 0; q < 4; q++) {
        const int r = mi_row + (q >> 1) * hbs;
        const int c = mi_col + (q & 1) * hbs;
        if (r >= geometry.mi_rows || c >= geometry.mi_cols) {
            continue;
        }
        const int64_t child_allowance =
            (std::max<int64_t>(split_allowance - spent, 0) * kShare[visited]) >> 4;
        visited--;
        NodeResult child;
        if (!search_node(frame, ctx, control, level + 1, r, c, child_allowance, closed, items,
                         child, error)) {
            return false;
        }
        result.cost += child.cost;
        result.units += child.units;
        spent += child.units;
    }
    return true;
}

// ----------------------------------------------------------------------------
// Node search
// ----------------------------------------------------------------------------

static bool search_node(FrameState &frame, MdContext &ctx, const SearchControl &control,
                        int level, int mi_row, int mi_col, int64_t allowance, bool closed_above,
                        std::vector<Item> &items, NodeResult &result, std::string &error) {
    const Geometry &geometry = frame.geometry;
    result = NodeResult();
    if (mi_row >= geometry.mi_rows || mi_col >= geometry.mi_cols) {
        return true;
    }
    const int hbs = 4 >> level;
    const bool has_rows = mi_row + hbs < geometry.mi_rows;
    const bool has_cols = mi_col + hbs < geometry.mi_cols;
    const bool full = has_rows && has_cols;

    // The first legal option of NONE, HORZ, VERT and SPLIT, then SPLIT, HORZ
    // and VERT, legal by the frame edges and by the segments
    auto legal = [&](int option) {
        const bool edges = full || option == kPartSplit || (option == kPartHorz && has_cols) ||
                           (option == kPartVert && has_rows);
        return edges && segment_legal(frame, level, mi_row, mi_col, option);
    };
    int first = kPartSplit;
    for (int option : {kPartNone, kPartHorz, kPartVert}) {
        if (legal(option)) {
            first = option;
            break;
        }
    }
    std::vector<int> order = {first};
    for (int option : {kPartSplit, kPartHorz, kPartVert}) {
        if (legal(option) && option != first) {
            order.push_back(option);
        }
    }
    auto leaf = [&](int option) { return option != kPartSplit || level == 3; };
    auto units_of = [&](int option) {
        return leaf(option) ? option_units(frame, level, mi_row, mi_col, option) : 0;
    };

    // Guard: a closed node takes its first option only
    bool closed = closed_above;
    if (control.guard && !closed) {
        closed = allowance < units_of(first);
    }
    if (closed) {
        order.resize(1);
        if (frame.search_trace) {
            std::fprintf(frame.search_trace, "closed level=%d mi=%d,%d allowance=%lld partition=%d\n",
                         level, mi_row, mi_col, static_cast<long long>(allowance), first);
        }
    }
    const bool prune = control.prune && full && first == kPartNone && !closed;

    NodeState start;
    start.ctx = ctx;
    start.area.save(frame, mi_col * 8, mi_row * 8, 64 >> level);
    start.lf_count = frame.lf_blocks.size();

    NodeState best;
    std::vector<Item> best_items;
    std::vector<LfBlock> best_lf;
    int64_t best_cost = -1;
    int best_option = -1;
    bool best_is_current = false;
    bool none_skipped = false;
    int64_t none_cost = -1;
    int64_t split_cost = -1;
    int64_t spent = 0;
    bool tried = false;
    for (int option : order) {
        // Pruning on the results of NONE and SPLIT
        if (prune && option != kPartNone) {
            if (none_skipped) {
                break;
            }
            if ((option == kPartHorz || option == kPartVert) && split_cost >= 0 &&
                (none_cost << 4) < 14 * split_cost) {
                continue;
            }
        }
        // Later leaf options need what the node has left
        if (control.guard && !closed && option != first && leaf(option) &&
            allowance - spent < units_of(option)) {
            continue;
        }

        if (tried) {
            ctx = start.ctx;
            start.area.restore(frame);
            frame.lf_blocks.resize(start.lf_count);
        }
        tried = true;
        const int64_t split_allowance = control.guard ? std::max<int64_t>(allowance - spent, 0) : 0;
        std::vector<Item> alt;
        NodeResult alt_result;
        if (!code_option(frame, ctx, control, level, mi_row, mi_col, option, split_allowance,
                         closed, alt, alt_result, error)) {
            return false;
        }
        spent += alt_result.units;
        result.units += alt_result.units;
        if (option == kPartNone) {
            none_cost = alt_result.cost;
            none_skipped = alt[1].skip != 0;
        } else if (option == kPartSplit) {
            split_cost = alt_result.cost;
        }

        // Least cost, a tie to the earlier of NONE, HORZ, VERT, SPLIT
        best_is_current = false;
        if (best_cost < 0 || alt_result.cost < best_cost ||
            (alt_result.cost == best_cost && option < best_option)) {
            best_cost = alt_result.cost;
            best_option = option;
            best.ctx = ctx;
            best.area.save(frame, mi_col * 8, mi_row * 8, 64 >> level);
            best_lf.assign(frame.lf_blocks.begin() + start.lf_count, frame.lf_blocks.end());
            best_items.swap(alt);
            best_is_current = true;
        }
    }

    // The winner's state, unless it was the last option tried
    if (!best_is_current) {
        ctx = best.ctx;
        best.area.restore(frame);
        frame.lf_blocks.resize(start.lf_count);
        frame.lf_blocks.insert(frame.lf_blocks.end(), best_lf.begin(), best_lf.end());
    }
    items.insert(items.end(), best_items.begin(), best_items.end());
    result.cost = best_cost;
    return true;
}

bool search_sb(FrameState &frame, MdContext &ctx, int sb_row, int sb_col,
               std::vector<Item> &items, int64_t &cost, std::string &error) {
    const FrameConfig &config = frame.config;
    SearchControl control;
    control.prune = config.prune_en && !config.search_exhaustive;
    control.guard = config.guard_en && !config.search_exhaustive;
    NodeResult result;
    if (!search_node(frame, ctx, control, 0, sb_row * 8, sb_col * 8, config.guard_limit, false,
                     items, result, error)) {
        return false;
    }
    cost = result.cost;
    return true;
}

}  // namespace wv

// ----------------------------------------------------------------------------
// C entry point for unit testbenches
// ----------------------------------------------------------------------------

extern "C" {

// Encodes input under config, which sets no dump_prefix, and writes the
// items of SB (sb_row, sb_col) of the first frame to output, in the form of
// PREFIX.items.txt, followed by that frame's line of PREFIX.search.txt.
// Returns 0 on success, 1 when the model cannot code the frame or the SB is
// not in it, 2 on a file error.
int wv_model_search_sb(const char *config, const char *input, int sb_row, int sb_col,
                       const char *output) {
    const std::string prefix = std::string(output) + ".run";
    std::ifstream in(config);
    std::ofstream cfg(prefix + ".cfg");
    if (!in || !cfg) {
        return 2;
    }
    // Options first, so that every descriptor of the file copies them
    cfg << "search_report=1\ndump_prefix=" << prefix << "\n" << in.rdbuf() << "\n";
    cfg.close();

    std::string error;
    const int result = wv::encode_files(prefix + ".cfg", input, prefix, error);
    if (result != 0) {
        std::fprintf(stderr, "wv_model_search_sb: %s\n", error.c_str());
        return result;
    }

    std::ifstream items(prefix + ".items.txt");
    std::ifstream search(prefix + ".search.txt");
    std::ofstream out(output);
    if (!items || !search || !out) {
        return 2;
    }
    const std::string header = "SB row=" + std::to_string(sb_row) + " col=" + std::to_string(sb_col);
    std::string line;
    bool inside = false;
    bool found = false;
    while (std::getline(items, line)) {
        if (line.rfind("SB ", 0) == 0) {
            if (found) {
                break;
            }
            inside = line == header;
            found = inside;
        }
        if (inside) {
            out << line << "\n";
        }
    }
    while (std::getline(search, line)) {
        if (line.rfind("tag=", 0) == 0) {
            out << line << "\n";
            break;
        }
    }
    return found ? 0 : 1;
}

}
