// ============================================================================
// wv_model_md.cc : block coding, fixed-partition walk and contexts
// ============================================================================

#include "wv_model_md.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "wv_model_pred.h"
#include "wv_model_tq.h"

namespace wv {

// ----------------------------------------------------------------------------
// Context arrays
// ----------------------------------------------------------------------------

void MdContext::reset_above(const Geometry &geometry) {
    above_part.assign(geometry.sb_cols * 8, 0);
    above_skip.assign(geometry.sb_cols * 8, 0);
    above_mode.assign(geometry.sb_cols * 16, kDcPred);
    above_nz[0].assign(geometry.sb_cols * 16, 0);
    above_nz[1].assign(geometry.sb_cols * 8, 0);
    above_nz[2].assign(geometry.sb_cols * 8, 0);
}

void MdContext::reset_left() {
    std::memset(left_part, 0, sizeof(left_part));
    std::memset(left_skip, 0, sizeof(left_skip));
    std::memset(left_mode, kDcPred, sizeof(left_mode));
    std::memset(left_nz, 0, sizeof(left_nz));
}

static const int kLumaTxType[10] = {
    kDctDct,   // DC
    kAdstDct,  // V
    kDctAdst,  // H
    kDctDct,   // D45
    kAdstAdst, // D135
    kAdstDct,  // D117
    kDctAdst,  // D153
    kDctAdst,  // D207
    kAdstDct,  // D63
    kAdstAdst, // TM
};

// Partition context value of a block edge of the given length in pixels
static int partition_value(int length) {
    switch (length) {
    case 64: return 0x0;
    case 32: return 0x8;
    case 16: return 0xC;
    case 8:  return 0xE;
    default: return 0xF;
    }
}

static int log2_size(int n) {
    int log2 = 0;
    while ((4 << log2) < n) {
        log2++;
    }
    return log2;
}

// ----------------------------------------------------------------------------
// Saved pixel areas
// ----------------------------------------------------------------------------

void AreaStore::save(const Picture &picture, int luma_x, int luma_y, int luma_size) {
    x = luma_x;
    y = luma_y;
    size = luma_size;
    for (int p = 0; p < 3; p++) {
        const int ss = p ? 1 : 0;
        const int n = size >> ss;
        const int px = x >> ss;
        const int py = y >> ss;
        planes[p].resize(static_cast<size_t>(n) * n);
        for (int r = 0; r < n; r++) {
            std::memcpy(&planes[p][static_cast<size_t>(r) * n], &picture.planes[p].row(py + r)[px], n);
        }
    }
}

void AreaStore::restore(Picture &picture) const {
    for (int p = 0; p < 3; p++) {
        const int ss = p ? 1 : 0;
        const int n = size >> ss;
        const int px = x >> ss;
        const int py = y >> ss;
        for (int r = 0; r < n; r++) {
            std::memcpy(&picture.planes[p].row(py + r)[px], &planes[p][static_cast<size_t>(r) * n], n);
        }
    }
}

// ----------------------------------------------------------------------------
// Transform blocks of a block
// ----------------------------------------------------------------------------

struct TxPos {
    int plane;
    int x;
    int y;
    int tx_size;
    int sub;       // sub-block whose mode predicts it (sub-8x8 shapes), else 0
    int extra;     // 4 where a 4x4 block may read four above-right pixels
};

// Transform blocks inside the frame, luma in raster order, then U, then V
static void block_tx_list(const Geometry &geometry, int mi_row, int mi_col, int width,
                          int height, int tx_size, int uv_tx_size, std::vector<TxPos> &luma,
                          std::vector<TxPos> &chroma) {
    const int area_w = std::max(width, 8);
    const int area_h = std::max(height, 8);
    const bool sub8x8 = width < 8 || height < 8;
    luma.clear();
    chroma.clear();

    const int n = 4 << tx_size;
    const int x0 = mi_col * 8;
    const int y0 = mi_row * 8;
    for (int ty = 0; ty < area_h; ty += n) {
        for (int tx = 0; tx < area_w; tx += n) {
            if (x0 + tx >= geometry.mi_cols * 8 || y0 + ty >= geometry.mi_rows * 8) {
                continue;
            }
            TxPos pos;
            pos.plane = 0;
            pos.x = x0 + tx;
            pos.y = y0 + ty;
            pos.tx_size = tx_size;
            pos.sub = sub8x8 ? (ty / 4) * 2 + tx / 4 : 0;
            pos.extra = (n == 4 && tx + 4 < area_w) ? 4 : 0;
            luma.push_back(pos);
        }
    }

    const int uv_n = 4 << uv_tx_size;
    const int uv_w = area_w / 2;
    const int uv_h = area_h / 2;
    for (int p = 1; p < 3; p++) {
        for (int ty = 0; ty < uv_h; ty += uv_n) {
            for (int tx = 0; tx < uv_w; tx += uv_n) {
                if (x0 / 2 + tx >= geometry.mi_cols * 4 || y0 / 2 + ty >= geometry.mi_rows * 4) {
                    continue;
                }
                TxPos pos;
                pos.plane = p;
                pos.x = x0 / 2 + tx;
                pos.y = y0 / 2 + ty;
                pos.tx_size = uv_tx_size;
                pos.sub = 0;
                pos.extra = (uv_n == 4 && tx + 4 < uv_w) ? 4 : 0;
                chroma.push_back(pos);
            }
        }
    }
}

// ----------------------------------------------------------------------------
// One transform block through predictor and transform unit
// ----------------------------------------------------------------------------

struct TxTrial {
    int plane;
    int x;
    int y;
    int tx_size;
    int tx_type;
    int eob;
    std::vector<int16_t> level;
};

// Predicts from the recon plane, runs the unit and writes the recon back
static uint64_t run_tx_block(FrameState &frame, const TxPos &pos, int mode, int qindex,
                             TxTrial &trial) {
    const int p = pos.plane;
    const int n = 4 << pos.tx_size;
    Plane &recon = frame.recon.planes[p];
    const Plane &source = frame.source.planes[p];

    PredEdge edge;
    gather_edge(recon, frame.geometry, p, pos.x, pos.y, n, pos.extra, edge);
    uint8_t pred[1024];
    intra_predict(edge, mode, pred, n);

    uint8_t src[1024];
    for (int r = 0; r < n; r++) {
        for (int c = 0; c < n; c++) {
            src[r * n + c] = source.at(pos.x + c, pos.y + r);
        }
    }

    const int tx_type = (p == 0 && pos.tx_size < kTx32x32) ? kLumaTxType[mode] : kDctDct;
    static TqResult result;
    tq_block(src, pred, pos.tx_size, tx_type, qindex, result);

    for (int r = 0; r < n; r++) {
        for (int c = 0; c < n; c++) {
            recon.at(pos.x + c, pos.y + r) = result.recon[r * n + c];
        }
    }

    trial.plane = p;
    trial.x = pos.x;
    trial.y = pos.y;
    trial.tx_size = pos.tx_size;
    trial.tx_type = tx_type;
    trial.eob = result.eob;
    trial.level.assign(result.level, result.level + n * n);
    return result.sse;
}

// Saves or restores the pixels of a list of transform blocks
static void copy_tx_area(Picture &picture, const std::vector<TxPos> &list,
                         std::vector<uint8_t> &store, bool save) {
    size_t k = 0;
    for (const TxPos &pos : list) {
        const int n = 4 << pos.tx_size;
        Plane &plane = picture.planes[pos.plane];
        if (save) {
            store.resize(k + static_cast<size_t>(n) * n);
        }
        for (int r = 0; r < n; r++) {
            uint8_t *row = &plane.row(pos.y + r)[pos.x];
            if (save) {
                std::memcpy(&store[k], row, n);
            } else {
                std::memcpy(row, &store[k], n);
            }
            k += n;
        }
    }
}

// ----------------------------------------------------------------------------
// Block decision
// ----------------------------------------------------------------------------

// Tries the three candidates on a list of transform blocks and returns the
// index of the one of least SSE, earlier candidate on a tie
static int best_of_three(FrameState &frame, const std::vector<TxPos> &list, const int cand[3]) {
    std::vector<uint8_t> saved;
    copy_tx_area(frame.recon, list, saved, true);
    uint64_t best = 0;
    int best_k = -1;
    for (int k = 0; k < 3; k++) {
        uint64_t d = 0;
        for (const TxPos &pos : list) {
            TxTrial trial;
            d += run_tx_block(frame, pos, cand[k], frame.qindex, trial);
        }
        copy_tx_area(frame.recon, list, saved, false);
        if (best_k < 0 || d < best) {
            best = d;
            best_k = k;
        }
    }
    return best_k;
}

bool md_code_block(FrameState &frame, MdContext &ctx, int mi_row, int mi_col, int width,
                   int height, Item &item, BlockCost &cost, std::string &error) {
    const Geometry &geometry = frame.geometry;
    const bool sub8x8 = width < 8 || height < 8;
    const int square = sub8x8 ? 4 : std::min(width, height);

    BlockCandidates cand;
    if (!ie_candidates(frame, mi_row, mi_col, square, cand, error)) {
        return false;
    }

    item.kind = Item::kBlock;
    item.mi_row = mi_row;
    item.mi_col = mi_col;
    item.block_size = sub8x8 ? 4 : std::max(width, height);
    item.width = width;
    item.height = height;
    item.tx_size = std::min(log2_size(square), static_cast<int>(kTx32x32));
    const int uv_square = std::min(std::max(width, 8), std::max(height, 8)) / 2;
    item.uv_tx_size = std::min(item.tx_size, log2_size(uv_square));

    std::vector<TxPos> luma;
    std::vector<TxPos> chroma;
    block_tx_list(geometry, mi_row, mi_col, width, height, item.tx_size, item.uv_tx_size, luma,
                  chroma);

    // Luma: one decision per sub-block of a sub-8x8 shape, else one
    if (sub8x8) {
        const int step_x = width == 8 ? 2 : 1;
        const int step_y = height == 8 ? 2 : 1;
        for (int s = 0; s < 4; s++) {
            const int sx = s & 1;
            const int sy = s >> 1;
            if ((sx % step_x) || (sy % step_y)) {
                continue;
            }
            std::vector<TxPos> part;
            for (const TxPos &pos : luma) {
                const int px = pos.sub & 1;
                const int py = pos.sub >> 1;
                if (px - px % step_x == sx && py - py % step_y == sy) {
                    part.push_back(pos);
                }
            }
            const int k = best_of_three(frame, part, cand.luma[s]);
            const int mode = cand.luma[s][k];
            for (int t = 0; t < 4; t++) {
                if (((t & 1) - (t & 1) % step_x) == sx && ((t >> 1) - (t >> 1) % step_y) == sy) {
                    item.y_mode[t] = mode;
                }
            }
            // Commit the winner before the next sub-block is tried
            for (const TxPos &pos : part) {
                TxTrial trial;
                run_tx_block(frame, pos, mode, frame.qindex, trial);
            }
        }
    } else {
        const int k = best_of_three(frame, luma, cand.luma[0]);
        for (int s = 0; s < 4; s++) {
            item.y_mode[s] = cand.luma[0][k];
        }
    }

    std::vector<TxTrial> luma_final;
    for (const TxPos &pos : luma) {
        TxTrial trial;
        cost.distortion += run_tx_block(frame, pos, item.y_mode[pos.sub], frame.qindex, trial);
        luma_final.push_back(trial);
    }

    // Chroma, U then V of each candidate
    const int uv_k = best_of_three(frame, chroma, cand.chroma);
    item.uv_mode = cand.chroma[uv_k];
    std::vector<TxTrial> chroma_final;
    for (const TxPos &pos : chroma) {
        TxTrial trial;
        cost.distortion += run_tx_block(frame, pos, item.uv_mode, frame.qindex, trial);
        chroma_final.push_back(trial);
    }

    // Skip
    item.skip = 1;
    for (const TxTrial &t : luma_final) {
        if (t.eob) {
            item.skip = 0;
        }
    }
    for (const TxTrial &t : chroma_final) {
        if (t.eob) {
            item.skip = 0;
        }
    }

    // Skip and mode contexts
    const int mi_w = std::max(1, width / 8);
    const int mi_h = std::max(1, height / 8);
    const int row7 = mi_row & 7;
    item.skip_ctx = ctx.above_skip[mi_col] + ctx.left_skip[row7];

    const int col4 = mi_col * 2;
    const int row4 = (mi_row & 7) * 2;
    uint8_t *above = &ctx.above_mode[col4];
    uint8_t *left = &ctx.left_mode[row4];
    if (sub8x8) {
        // Coded sub-blocks in order, each against its own above and left
        item.above_mode[0] = above[0];
        item.left_mode[0] = left[0];
        item.above_mode[1] = above[1];
        item.left_mode[1] = item.y_mode[0];
        item.above_mode[2] = item.y_mode[0];
        item.left_mode[2] = left[1];
        item.above_mode[3] = item.y_mode[1];
        item.left_mode[3] = item.y_mode[2];
        above[0] = static_cast<uint8_t>(item.y_mode[2]);
        above[1] = static_cast<uint8_t>(item.y_mode[3]);
        left[0] = static_cast<uint8_t>(item.y_mode[1]);
        left[1] = static_cast<uint8_t>(item.y_mode[3]);
    } else {
        item.above_mode[0] = above[0];
        item.left_mode[0] = left[0];
        std::memset(above, item.y_mode[0], width / 4);
        std::memset(left, item.y_mode[0], height / 4);
    }
    std::memset(&ctx.above_skip[mi_col], item.skip, mi_w);
    std::memset(&ctx.left_skip[row7], item.skip, mi_h);
    std::memset(&ctx.above_part[mi_col], partition_value(width), mi_w);
    std::memset(&ctx.left_part[row7], partition_value(height), mi_h);

    // Nonzero contexts in coding order
    auto nz_limit_cols = [&](int p) { return p ? geometry.mi_cols : geometry.mi_cols * 2; };
    auto nz_limit_rows = [&](int p) { return p ? geometry.mi_rows : geometry.mi_rows * 2; };
    if (item.skip) {
        for (int p = 0; p < 3; p++) {
            const int ss = p ? 1 : 0;
            const int count_x = (std::max(width, 8) >> ss) / 4;
            const int count_y = (std::max(height, 8) >> ss) / 4;
            const int c0 = ((mi_col * 8) >> ss) / 4;
            const int r0 = (((mi_row * 8) >> ss) / 4) & (p ? 7 : 15);
            for (int i = 0; i < count_x; i++) {
                ctx.above_nz[p][c0 + i] = 0;
            }
            for (int i = 0; i < count_y; i++) {
                ctx.left_nz[p][r0 + i] = 0;
            }
        }
    } else {
        std::vector<TxTrial> all = luma_final;
        all.insert(all.end(), chroma_final.begin(), chroma_final.end());
        for (const TxTrial &t : all) {
            const int p = t.plane;
            const int count = 1 << t.tx_size;
            const int c0 = t.x / 4;
            const int r0abs = t.y / 4;
            const int r0 = r0abs & (p ? 7 : 15);
            int above_nz = 0;
            int left_nz = 0;
            for (int i = 0; i < count; i++) {
                if (c0 + i < nz_limit_cols(p)) {
                    above_nz |= ctx.above_nz[p][c0 + i];
                }
                if (r0abs + i < nz_limit_rows(p)) {
                    left_nz |= ctx.left_nz[p][r0 + i];
                }
            }
            TxBlock block;
            block.plane = p;
            block.x = t.x;
            block.y = t.y;
            block.tx_size = t.tx_size;
            block.tx_type = t.tx_type;
            block.eob = t.eob;
            block.nz_ctx = above_nz + left_nz;
            block.level = t.level;
            item.tx_blocks.push_back(block);
            for (int i = 0; i < count; i++) {
                if (c0 + i < nz_limit_cols(p)) {
                    ctx.above_nz[p][c0 + i] = t.eob > 0;
                }
                if (r0abs + i < nz_limit_rows(p)) {
                    ctx.left_nz[p][r0 + i] = t.eob > 0;
                }
            }
        }
    }

    item.distortion = cost.distortion;

    LfBlock lf;
    lf.mi_row = mi_row;
    lf.mi_col = mi_col;
    lf.mi_width = mi_w;
    lf.mi_height = mi_h;
    lf.tx_size = item.tx_size;
    lf.uv_tx_size = item.uv_tx_size;
    lf.skip = item.skip != 0;
    lf.intra = true;
    frame.lf_blocks.push_back(lf);
    return true;
}

// ----------------------------------------------------------------------------
// Partition items
// ----------------------------------------------------------------------------

Item md_partition_item(const FrameState &frame, const MdContext &ctx, int level, int mi_row,
                       int mi_col, int partition) {
    const Geometry &geometry = frame.geometry;
    const int hbs = 4 >> level;
    const bool has_rows = mi_row + hbs < geometry.mi_rows;
    const bool has_cols = mi_col + hbs < geometry.mi_cols;

    Item part;
    part.kind = Item::kPartition;
    part.level = level;
    part.mi_row = mi_row;
    part.mi_col = mi_col;
    const int shift = 3 - level;
    const int above = (ctx.above_part[mi_col] >> shift) & 1;
    const int left = (ctx.left_part[mi_row & 7] >> shift) & 1;
    part.part_ctx = level * 4 + above + 2 * left;
    part.part_code = has_rows && has_cols ? 0 : (has_cols ? 1 : (has_rows ? 2 : 3));
    part.partition = partition;
    return part;
}

// ----------------------------------------------------------------------------
// Fixed-partition walk
// ----------------------------------------------------------------------------

static bool walk_node(FrameState &frame, MdContext &ctx, int level, int mi_row, int mi_col,
                      std::vector<Item> &items, std::string &error) {
    const Geometry &geometry = frame.geometry;
    if (mi_row >= geometry.mi_rows || mi_col >= geometry.mi_cols) {
        return true;
    }
    static const int kFixedSize[6] = {0, 64, 32, 16, 8, 4};
    const int fixed = kFixedSize[frame.config.fixed_part];
    const int node_size = 64 >> level;
    const int hbs = 4 >> level;
    const bool has_rows = mi_row + hbs < geometry.mi_rows;
    const bool has_cols = mi_col + hbs < geometry.mi_cols;
    const int partition = (node_size <= fixed && has_rows && has_cols) ? kPartNone : kPartSplit;
    items.push_back(md_partition_item(frame, ctx, level, mi_row, mi_col, partition));

    BlockCost cost;
    if (partition == kPartNone || level == 3) {
        const int size = partition == kPartNone ? node_size : 4;
        Item block;
        if (!md_code_block(frame, ctx, mi_row, mi_col, size, size, block, cost, error)) {
            return false;
        }
        items.push_back(block);
        return true;
    }
    for (int q = 0; q < 4; q++) {
        const int r = mi_row + (q >> 1) * hbs;
        const int c = mi_col + (q & 1) * hbs;
        if (!walk_node(frame, ctx, level + 1, r, c, items, error)) {
            return false;
        }
    }
    return true;
}

bool md_encode_frame(FrameState &frame, std::string &error) {
    const Geometry &geometry = frame.geometry;
    if (frame.config.fixed_part > 5) {
        error = "fixed_part above 5";
        return false;
    }

    frame.costs.build(frame.context);
    MdContext ctx;
    ctx.reset_above(geometry);
    frame.sbs.clear();
    frame.lf_blocks.clear();
    for (int sb_row = 0; sb_row < geometry.sb_rows; sb_row++) {
        for (int sb_col = 0; sb_col < geometry.sb_cols; sb_col++) {
            const int tile = geometry.tile_of_sb_col(sb_col);
            if (geometry.tile_start_sb(tile) == sb_col) {
                ctx.reset_left();
            }
            if (frame.dump_ie_table) {
                ie_dump_sb(frame, sb_row, sb_col, frame.dump_ie_table);
            }
            SbItems sb;
            sb.sb_row = sb_row;
            sb.sb_col = sb_col;
            const bool done = frame.config.fixed_part == 0
                                  ? search_sb(frame, ctx, sb_row, sb_col, sb.items, error)
                                  : walk_node(frame, ctx, 0, sb_row * 8, sb_col * 8, sb.items, error);
            if (!done) {
                return false;
            }
            Item end;
            end.kind = Item::kSbEnd;
            sb.items.push_back(end);
            frame.sbs.push_back(std::move(sb));
        }
    }

    // Frame cost for the search-quality figures
    if (frame.config.search_report && !frame.config.dump_prefix.empty()) {
        uint64_t distortion = 0;
        int64_t rate = 0;
        for (const SbItems &sb : frame.sbs) {
            for (const Item &item : sb.items) {
                distortion += item.distortion;
            }
            rate += items_rate(frame.costs, sb.items);
        }
        FILE *file = std::fopen((frame.config.dump_prefix + ".search.txt").c_str(), "a");
        if (!file) {
            error = "cannot write " + frame.config.dump_prefix + ".search.txt";
            return false;
        }
        std::fprintf(file, "tag=%d qindex=%d exhaustive=%d distortion=%llu rate=%lld cost=%lld\n",
                     frame.config.tag, frame.qindex, frame.config.search_exhaustive,
                     static_cast<unsigned long long>(distortion), static_cast<long long>(rate),
                     static_cast<long long>(rd_cost(distortion, rate, rd_lambda(frame.qindex))));
        std::fclose(file);
    }
    return true;
}

}  // namespace wv
