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

static int64_t option_units(const Geometry &geometry, int level, int mi_row, int mi_col,
                            int partition) {
    int64_t units = 0;
    for (const BlockShape &b : option_blocks(geometry, level, mi_row, mi_col, partition)) {
        units += md_block_units(geometry, b.mi_row, b.mi_col, b.width, b.height);
    }
    return units;
}

// ----------------------------------------------------------------------------
// Pruning on the intra estimation costs
// ----------------------------------------------------------------------------

static void prune_options(const FrameState &frame, int level, int mi_row, int mi_col,
                          bool &keep_rect, bool &keep_split) {
    const int size = 64 >> level;
    const int half = size / 2;
    const int x = mi_col * 8;
    const int y = mi_row * 8;
    const int64_t c0 = md_table_entry(frame, false, x, y, size).cost[0];
    int64_t cs = 0;
    for (int q = 0; q < 4; q++) {
        cs += md_table_entry(frame, false, x + (q & 1) * half, y + (q >> 1) * half, half).cost[0];
    }
    const int64_t npix = 4096 >> (2 * level);
    const int64_t threshold = npix * kDcQLookup[frame.qindex];
    const bool flat = (c0 << 4) < threshold;
    const int64_t gain = c0 - cs;
    keep_rect = !(flat || gain * 32 < threshold);
    keep_split = !(flat || gain * 64 < threshold);
}

// ----------------------------------------------------------------------------
// One option of a node
// ----------------------------------------------------------------------------

static bool code_option(FrameState &frame, MdContext &ctx, const SearchControl &control,
                        int level, int mi_row, int mi_col, int partition, int64_t split_allowance,
                        bool closed, std::vector<Item> &items, NodeResult &result,
                        std::string &error) {
    const Geometry &geometry = frame.geometry;
    const int64_t rdmult = rd_multiplier(frame.qindex);
    const int hbs = 4 >> level;

    const Item part = md_partition_item(frame, ctx, level, mi_row, mi_col, partition);
    items.push_back(part);
    result.cost = rd_cost(0, md_partition_rate(frame.costs, part), rdmult);
    result.units = 0;

    if (partition != kPartSplit || level == 3) {
        for (const BlockShape &b : option_blocks(geometry, level, mi_row, mi_col, partition)) {
            Item item;
            BlockCost block_cost;
            if (!md_code_block(frame, ctx, b.mi_row, b.mi_col, b.width, b.height, item,
                               block_cost, error)) {
                return false;
            }
            result.cost += rd_cost(block_cost.distortion, block_cost.rate, rdmult);
            result.units += md_block_units(geometry, b.mi_row, b.mi_col, b.width, b.height);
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

    // Legal options, then pruning at nodes with the full tree
    std::vector<int> options;
    if (has_rows && has_cols) {
        bool keep_rect = true;
        bool keep_split = true;
        if (control.prune) {
            prune_options(frame, level, mi_row, mi_col, keep_rect, keep_split);
        }
        options.push_back(kPartNone);
        if (keep_rect) {
            options.push_back(kPartHorz);
            options.push_back(kPartVert);
        }
        if (keep_split) {
            options.push_back(kPartSplit);
        }
    } else if (has_cols) {
        options = {kPartHorz, kPartSplit};
    } else if (has_rows) {
        options = {kPartVert, kPartSplit};
    } else {
        options = {kPartSplit};
    }

    // Guard: a closed node takes its cheapest legal partition only
    bool closed = closed_above;
    int64_t leaf_units = 0;
    if (control.guard && !closed) {
        for (int option : options) {
            if (option != kPartSplit || level == 3) {
                leaf_units += option_units(geometry, level, mi_row, mi_col, option);
            }
        }
        closed = allowance < leaf_units;
    }
    if (closed) {
        const int cheapest = has_rows && has_cols ? kPartNone
                             : has_cols           ? kPartHorz
                             : has_rows           ? kPartVert
                                                  : kPartSplit;
        options = {cheapest};
        if (frame.search_trace) {
            std::fprintf(frame.search_trace, "closed level=%d mi=%d,%d allowance=%lld partition=%d\n",
                         level, mi_row, mi_col, static_cast<long long>(allowance), cheapest);
        }
    }
    const int64_t split_allowance = control.guard && !closed ? allowance - leaf_units : 0;

    NodeState start;
    start.ctx = ctx;
    start.area.save(frame.recon, mi_col * 8, mi_row * 8, 64 >> level);
    start.lf_count = frame.lf_blocks.size();

    NodeState best;
    std::vector<Item> best_items;
    std::vector<LfBlock> best_lf;
    int64_t best_cost = -1;
    size_t best_index = 0;
    for (size_t i = 0; i < options.size(); i++) {
        if (i > 0) {
            ctx = start.ctx;
            start.area.restore(frame.recon);
            frame.lf_blocks.resize(start.lf_count);
        }
        std::vector<Item> alt;
        NodeResult alt_result;
        if (!code_option(frame, ctx, control, level, mi_row, mi_col, options[i], split_allowance,
                         closed, alt, alt_result, error)) {
            return false;
        }
        result.units += alt_result.units;
        if (best_cost < 0 || alt_result.cost < best_cost) {
            best_cost = alt_result.cost;
            if (i + 1 < options.size()) {
                best.ctx = ctx;
                best.area.save(frame.recon, mi_col * 8, mi_row * 8, 64 >> level);
                best_lf.assign(frame.lf_blocks.begin() + start.lf_count, frame.lf_blocks.end());
            }
            best_items.swap(alt);
            best_index = i;
        }
    }

    // The winner's state, unless it was the last option tried
    if (best_index + 1 < options.size()) {
        ctx = best.ctx;
        best.area.restore(frame.recon);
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
