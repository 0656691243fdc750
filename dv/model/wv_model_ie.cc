// ============================================================================
// wv_model_ie.cc : intra estimation, open-loop SATD candidates
// ============================================================================

#include <algorithm>
#include <cstdlib>

#include "wv_model.h"
#include "wv_model_pred.h"

namespace wv {

// Mode rates in quarter bits, at the one fixed context each of stage E
static int luma_rate(const FrameState &frame, int mode) {
    return frame.costs.at(kCostYModeBase + mode) >> 6;
}

static int chroma_rate(const FrameState &frame, int mode) {
    return frame.costs.at(kCostUvModeBase + mode) >> 6;
}

// ----------------------------------------------------------------------------
// Edges from a picture, as the decoder would gather them
// ----------------------------------------------------------------------------

// Builds the predictor edge of an n x n transform block at (x, y) of plane p.
// extra is 4 for a 4x4 block with a transform column to its right, which
// then reads four above-right pixels.
void gather_edge(const Plane &plane, const Geometry &geometry, int p, int x, int y, int n,
                 int extra, PredEdge &edge) {
    const int ss = p ? 1 : 0;
    const int width = (geometry.mi_cols * 8) >> ss;
    const int height = (geometry.mi_rows * 8) >> ss;

    // Left column exists unless x is the first column of its tile
    const int tile = geometry.tile_of_sb_col((x << ss) / 64);
    const int tile_x = (geometry.tile_start_sb(tile) * 64) >> ss;

    edge.size = n;
    edge.have_above = y > 0;
    edge.have_left = x > tile_x;
    edge.above_avail = edge.have_above ? std::min(width - x, n + extra) : 0;
    edge.left_avail = edge.have_left ? std::min(height - y, n) : 0;
    for (int j = 0; j < 2 * n; j++) {
        edge.above[j] = (edge.have_above && j < edge.above_avail) ? plane.at(x + j, y - 1) : 0;
    }
    for (int i = 0; i < n; i++) {
        edge.left[i] = (edge.have_left && i < edge.left_avail) ? plane.at(x - 1, y + i) : 0;
    }
    edge.above_left = (edge.have_above && edge.have_left) ? plane.at(x - 1, y - 1) : 0;
}

// ----------------------------------------------------------------------------
// SATD
// ----------------------------------------------------------------------------

static void hadamard(int *data, int n, int stride) {
    // In-place unnormalized Walsh-Hadamard along one dimension
    for (int len = 1; len < n; len <<= 1) {
        for (int i = 0; i < n; i += 2 * len) {
            for (int k = i; k < i + len; k++) {
                const int a = data[k * stride];
                const int b = data[(k + len) * stride];
                data[k * stride] = a + b;
                data[(k + len) * stride] = a - b;
            }
        }
    }
}

static int satd_square(const int *residual, int stride, int n) {
    int block[64];
    for (int r = 0; r < n; r++) {
        for (int c = 0; c < n; c++) {
            block[r * n + c] = residual[r * stride + c];
        }
    }
    for (int r = 0; r < n; r++) {
        hadamard(block + r * n, n, 1);
    }
    for (int c = 0; c < n; c++) {
        hadamard(block + c, n, n);
    }
    int sum = 0;
    for (int i = 0; i < n * n; i++) {
        sum += std::abs(block[i]);
    }
    return n == 4 ? (sum + 1) >> 1 : (sum + 2) >> 2;
}

int satd_block(const int *residual, int n) {
    if (n == 4) {
        return satd_square(residual, 4, 4);
    }
    int total = 0;
    for (int r = 0; r < n; r += 8) {
        for (int c = 0; c < n; c += 8) {
            total += satd_square(residual + r * n + c, n, 8);
        }
    }
    return total;
}

// ----------------------------------------------------------------------------
// Costs of one block
// ----------------------------------------------------------------------------

// SATD of one transform block for every mode, predicted from the source
static void tx_block_satd(const FrameState &frame, int p, int x, int y, int n, int extra,
                          int satd[10]) {
    const Geometry &geometry = frame.geometry;
    const Plane &plane = frame.source.planes[p];
    const int ss = p ? 1 : 0;
    const int width = (geometry.mi_cols * 8) >> ss;
    const int height = (geometry.mi_rows * 8) >> ss;
    if (x >= width || y >= height) {
        for (int m = 0; m < 10; m++) {
            satd[m] = 0;
        }
        return;
    }

    PredEdge edge;
    gather_edge(plane, geometry, p, x, y, n, extra, edge);
    uint8_t pred[1024];
    int residual[1024];
    for (int m = 0; m < 10; m++) {
        intra_predict(edge, m, pred, n);
        for (int r = 0; r < n; r++) {
            for (int c = 0; c < n; c++) {
                residual[r * n + c] = plane.at(x + c, y + r) - pred[r * n + c];
            }
        }
        satd[m] = satd_block(residual, n);
    }
}

static void pick_three(const int cost[10], int out[3]) {
    int order[10];
    for (int m = 0; m < 10; m++) {
        order[m] = m;
    }
    std::stable_sort(order, order + 10, [&](int a, int b) { return cost[a] < cost[b]; });
    for (int k = 0; k < 3; k++) {
        out[k] = order[k];
    }
}

static void luma_candidates(const FrameState &frame, int x, int y, int size, int extra,
                            int out[3], int cost_out[10]) {
    const int tx = std::min(size, 32);
    int cost[10];
    for (int m = 0; m < 10; m++) {
        cost[m] = luma_rate(frame, m);
    }
    for (int ty = 0; ty < size; ty += tx) {
        for (int tx0 = 0; tx0 < size; tx0 += tx) {
            int satd[10];
            tx_block_satd(frame, 0, x + tx0, y + ty, tx, extra, satd);
            for (int m = 0; m < 10; m++) {
                cost[m] += satd[m];
            }
        }
    }
    pick_three(cost, out);
    for (int m = 0; m < 10; m++) {
        cost_out[m] = cost[m];
    }
}

static void write_dump(FILE *file, const char *plane, int x, int y, int size, const int cand[3],
                       const int cost[10]) {
    if (!file) {
        return;
    }
    std::fprintf(file, "%s x=%d y=%d size=%d cand=%d,%d,%d cost=%d,%d,%d\n", plane, x, y, size,
                 cand[0], cand[1], cand[2], cost[cand[0]], cost[cand[1]], cost[cand[2]]);
}

// ----------------------------------------------------------------------------
// Whole candidate table of one SB, in entry order
// ----------------------------------------------------------------------------

void ie_dump_sb(const FrameState &frame, int sb_row, int sb_col, FILE *file) {
    const int x0 = sb_col * 64;
    const int y0 = sb_row * 64;
    std::fprintf(file, "SB row=%d col=%d\n", sb_row, sb_col);

    static const int kLumaBase[5] = {0, 256, 320, 336, 340};
    for (int level = 0; level < 5; level++) {
        const int size = 4 << level;
        const int per_row = 64 / size;
        for (int y = 0; y < per_row; y++) {
            for (int x = 0; x < per_row; x++) {
                int cand[3];
                int cost[10];
                const int extra = (size == 4 && !(x & 1)) ? 4 : 0;
                luma_candidates(frame, x0 + x * size, y0 + y * size, size, extra, cand, cost);
                std::fprintf(file, "%d Y size=%d x=%d y=%d cand=%d:%d,%d:%d,%d:%d\n",
                             kLumaBase[level] + y * per_row + x, size, x, y, cand[0],
                             cost[cand[0]], cand[1], cost[cand[1]], cand[2], cost[cand[2]]);
            }
        }
    }

    static const int kChromaBase[4] = {344, 408, 424, 428};
    for (int level = 0; level < 4; level++) {
        const int size = 4 << level;
        const int per_row = 32 / size;
        for (int y = 0; y < per_row; y++) {
            for (int x = 0; x < per_row; x++) {
                int cost[10];
                for (int m = 0; m < 10; m++) {
                    cost[m] = chroma_rate(frame, m);
                }
                for (int p = 1; p < 3; p++) {
                    int satd[10];
                    tx_block_satd(frame, p, x0 / 2 + x * size, y0 / 2 + y * size, size, 0, satd);
                    for (int m = 0; m < 10; m++) {
                        cost[m] += satd[m];
                    }
                }
                int cand[3];
                pick_three(cost, cand);
                std::fprintf(file, "%d UV size=%d x=%d y=%d cand=%d:%d,%d:%d,%d:%d\n",
                             kChromaBase[level] + y * per_row + x, size, x, y, cand[0],
                             cost[cand[0]], cand[1], cost[cand[1]], cand[2], cost[cand[2]]);
            }
        }
    }
}

// ----------------------------------------------------------------------------
// Entries of the candidate table with their costs
// ----------------------------------------------------------------------------

void ie_luma_entry(const FrameState &frame, int x, int y, int size, IeEntry &entry) {
    int cost[10];
    const int extra = (size == 4 && !((x >> 2) & 1)) ? 4 : 0;
    luma_candidates(frame, x, y, size, extra, entry.mode, cost);
    for (int k = 0; k < 3; k++) {
        entry.cost[k] = cost[entry.mode[k]];
    }
}

void ie_chroma_entry(const FrameState &frame, int x, int y, int luma_size, IeEntry &entry) {
    int cost[10];
    for (int m = 0; m < 10; m++) {
        cost[m] = chroma_rate(frame, m);
    }
    for (int p = 1; p < 3; p++) {
        int satd[10];
        tx_block_satd(frame, p, x / 2, y / 2, std::max(luma_size, 8) / 2, 0, satd);
        for (int m = 0; m < 10; m++) {
            cost[m] += satd[m];
        }
    }
    pick_three(cost, entry.mode);
    for (int k = 0; k < 3; k++) {
        entry.cost[k] = cost[entry.mode[k]];
    }
}

bool ie_candidates(const FrameState &frame, int mi_row, int mi_col, int block_size,
                   BlockCandidates &candidates, std::string &error) {
    (void)error;
    const int x = mi_col * 8;
    const int y = mi_row * 8;
    int cost[10];

    // Debug cycling through every mode, for bring-up runs only
    if (frame.config.debug_candidates) {
        const int seed = mi_row * 7 + mi_col * 3 + block_size;
        for (int s = 0; s < 4; s++) {
            for (int k = 0; k < 3; k++) {
                candidates.luma[s][k] = (seed + s + 3 * k) % 10;
            }
        }
        for (int k = 0; k < 3; k++) {
            candidates.chroma[k] = (seed + 5 + 3 * k) % 10;
        }
        return true;
    }

    if (block_size == 4) {
        for (int s = 0; s < 4; s++) {
            const int sx = x + (s & 1) * 4;
            const int sy = y + (s >> 1) * 4;
            luma_candidates(frame, sx, sy, 4, (s & 1) ? 0 : 4, candidates.luma[s], cost);
            write_dump(frame.dump_candidates, "Y", sx, sy, 4, candidates.luma[s], cost);
        }
    } else {
        luma_candidates(frame, x, y, block_size, 0, candidates.luma[0], cost);
        write_dump(frame.dump_candidates, "Y", x, y, block_size, candidates.luma[0], cost);
        for (int s = 1; s < 4; s++) {
            for (int k = 0; k < 3; k++) {
                candidates.luma[s][k] = candidates.luma[0][k];
            }
        }
    }

    // Chroma block of the 8x8 or larger block, U and V summed
    const int luma_size = std::max(block_size, 8);
    const int n = luma_size / 2;
    int chroma_cost[10];
    for (int m = 0; m < 10; m++) {
        chroma_cost[m] = chroma_rate(frame, m);
    }
    for (int p = 1; p < 3; p++) {
        int satd[10];
        tx_block_satd(frame, p, x / 2, y / 2, n, 0, satd);
        for (int m = 0; m < 10; m++) {
            chroma_cost[m] += satd[m];
        }
    }
    pick_three(chroma_cost, candidates.chroma);
    write_dump(frame.dump_candidates, "UV", x / 2, y / 2, n, candidates.chroma, chroma_cost);
    return true;
}

}  // namespace wv
