// ============================================================================
// wv_me_check.cc : motion search model against a straight second reading
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "wv_model_me.h"

using namespace wv;

namespace {

// ----------------------------------------------------------------------------
// Direct reads of a reference with the decoder's clamp
// ----------------------------------------------------------------------------

struct Direct {
    const MeReference *picture;

    int luma(int x, int y) const {
        x = std::min(std::max(x, 0), picture->width - 1);
        y = std::min(std::max(y, 0), picture->height - 1);
        return picture->luma(x, y);
    }

    int decimated(int u, int v) const {
        u = std::min(std::max(u, 0), (picture->width + 3) / 4 - 1);
        v = std::min(std::max(v, 0), (picture->height + 3) / 4 - 1);
        int sum = 0;
        for (int j = 0; j < 4; j++) {
            for (int i = 0; i < 4; i++) {
                sum += picture->luma(std::min(4 * u + i, picture->width - 1),
                                     std::min(4 * v + j, picture->height - 1));
            }
        }
        return (sum + 8) >> 4;
    }

    int chroma(int pair, int component, int y) const {
        pair = std::min(std::max(pair, 0), (picture->width + 1) / 2 - 1);
        y = std::min(std::max(y, 0), (picture->height + 1) / 2 - 1);
        return picture->chroma(2 * pair + component, y);
    }
};

int mv_cost(int qindex, int row, int col) {
    static const int kRate[11] = {4, 12, 16, 20, 24, 32, 40, 48, 56, 64, 72};
    auto bits = [](int m) {
        int b = 0;
        while (b < 31 && (1 << b) <= m) {
            b++;
        }
        return b;
    };
    const int lambda = 2 + ((5 * qindex) >> 6);
    return (lambda * (kRate[bits(std::abs(row))] + kRate[bits(std::abs(col))])) >> 2;
}

struct Vec {
    int row;
    int col;
};

struct Result {
    int row;    // quarter pels
    int col;
    long cost;
    bool set;
};

// ----------------------------------------------------------------------------
// Second reading of the search for one SB and reference
// ----------------------------------------------------------------------------

struct Straight {
    int qindex;
    int ref;
    Direct ref_picture;
    const uint8_t (*source)[64];
    int sb_row;
    int sb_col;

    long subpel_cost(int bx, int by, int n, int q_row, int q_col, Vec p0) const {
        static const int kTaps[4][8] = {
            {0, 0, 0, 128, 0, 0, 0, 0},
            {-1, 4, -16, 112, 37, -11, 4, -1},
            {-1, 6, -19, 78, 78, -19, 6, -1},
            {-1, 4, -11, 37, 112, -16, 4, -1},
        };
        auto clip = [](int value) { return std::min(std::max(value, 0), 255); };
        const int x = 64 * sb_col + bx + (q_col >> 2);
        const int y = 64 * sb_row + by + (q_row >> 2);
        const int phase_col = q_col & 3;
        const int phase_row = q_row & 3;
        long sad = 0;
        for (int i = 0; i < n; i++) {
            for (int j = 0; j < n; j++) {
                auto horizontal = [&](int row) {
                    if (!phase_col) {
                        return ref_picture.luma(x + j, row);
                    }
                    int sum = 0;
                    for (int t = 0; t < 8; t++) {
                        sum += kTaps[phase_col][t] * ref_picture.luma(x + j + t - 3, row);
                    }
                    return clip((sum + 64) >> 7);
                };
                int value = horizontal(y + i);
                if (phase_row) {
                    int sum = 0;
                    for (int t = 0; t < 8; t++) {
                        sum += kTaps[phase_row][t] * horizontal(y + i + t - 3);
                    }
                    value = clip((sum + 64) >> 7);
                }
                sad += std::abs(source[by + i][bx + j] - value);
            }
        }
        return sad + mv_cost(qindex, q_row - 4 * p0.row, q_col - 4 * p0.col);
    }

    void run(const std::vector<Vec> &list, Result best[kMeBlocks], Vec &integer) const {
        const bool last = ref == 0;
        const Vec p0 = list[0];

        // Decimated source
        int decimated[16][16];
        for (int v = 0; v < 16; v++) {
            for (int u = 0; u < 16; u++) {
                int sum = 0;
                for (int j = 0; j < 4; j++) {
                    for (int i = 0; i < 4; i++) {
                        sum += source[4 * v + j][4 * u + i];
                    }
                }
                decimated[v][u] = (sum + 8) >> 4;
            }
        }

        // Coarse
        Vec coarse[5];
        long coarse_cost[5] = {-1, -1, -1, -1, -1};
        const int row_reach = last ? 8 : 4;
        const int col_reach = last ? 16 : 4;
        for (const Vec &p : list) {
            const Vec center = {(p.row + 2) >> 2, (p.col + 2) >> 2};
            for (int dy = -row_reach; dy < row_reach; dy++) {
                for (int dx = -col_reach; dx < col_reach; dx++) {
                    const Vec w = {center.row + dy, center.col + dx};
                    long quadrant[4] = {0, 0, 0, 0};
                    for (int q = 0; q < 4; q++) {
                        for (int v = 0; v < 8; v++) {
                            for (int u = 0; u < 8; u++) {
                                const int s = decimated[8 * (q >> 1) + v][8 * (q & 1) + u];
                                const int d = ref_picture.decimated(
                                    16 * sb_col + 8 * (q & 1) + u + w.col,
                                    16 * sb_row + 8 * (q >> 1) + v + w.row);
                                quadrant[q] += std::abs(s - d);
                            }
                        }
                    }
                    const long sads[5] = {quadrant[0] + quadrant[1] + quadrant[2] + quadrant[3],
                                          quadrant[0], quadrant[1], quadrant[2], quadrant[3]};
                    const int vector_cost =
                        mv_cost(qindex, 16 * w.row - 4 * p0.row, 16 * w.col - 4 * p0.col);
                    for (int s = 0; s < 5; s++) {
                        const long cost = (sads[s] << 4) + vector_cost;
                        if (coarse_cost[s] < 0 || cost < coarse_cost[s]) {
                            coarse_cost[s] = cost;
                            coarse[s] = {4 * w.row, 4 * w.col};
                        }
                    }
                }
            }
        }

        // Refinement over the table's shapes
        struct Group {
            int base;
            int width;
            int height;
        };
        static const Group kGroups[10] = {{0, 64, 64},  {1, 64, 32},  {3, 32, 64}, {5, 32, 32},
                                          {9, 32, 16},  {17, 16, 32}, {25, 16, 16}, {41, 16, 8},
                                          {73, 8, 16},  {105, 8, 8}};
        const int refine_low = last ? -4 : -2;
        const int refine_high = last ? 3 : 1;
        for (int b = 0; b < kMeBlocks; b++) {
            best[b].set = false;
        }
        for (int c = 0; c < 5; c++) {
            for (int dy = refine_low; dy <= refine_high; dy++) {
                for (int dx = refine_low; dx <= refine_high; dx++) {
                    const Vec v = {coarse[c].row + dy, coarse[c].col + dx};
                    long sad8[8][8] = {};
                    for (int y = 0; y < 64; y++) {
                        for (int x = 0; x < 64; x++) {
                            sad8[y >> 3][x >> 3] += std::abs(
                                source[y][x] - ref_picture.luma(64 * sb_col + x + v.col,
                                                                64 * sb_row + y + v.row));
                        }
                    }
                    const int vector_cost =
                        mv_cost(qindex, 4 * v.row - 4 * p0.row, 4 * v.col - 4 * p0.col);
                    for (const Group &g : kGroups) {
                        for (int y = 0; y < 64 / g.height; y++) {
                            for (int x = 0; x < 64 / g.width; x++) {
                                long sad = 0;
                                for (int j = 0; j < g.height / 8; j++) {
                                    for (int i = 0; i < g.width / 8; i++) {
                                        sad += sad8[y * g.height / 8 + j][x * g.width / 8 + i];
                                    }
                                }
                                Result &r = best[g.base + y * (64 / g.width) + x];
                                if (!r.set || sad + vector_cost < r.cost) {
                                    r = {4 * v.row, 4 * v.col, sad + vector_cost, true};
                                }
                            }
                        }
                    }
                }
            }
        }

        integer = {best[0].row / 4, best[0].col / 4};

        // Sub-pel of the square blocks
        static const int kSteps[8][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1},
                                         {0, 1},   {1, -1}, {1, 0},  {1, 1}};
        for (int g = 0; g < 10; g++) {
            const Group &group = kGroups[g];
            if (group.width != group.height || (!last && group.width < 32)) {
                continue;
            }
            const int n = group.width;
            for (int y = 0; y < 64 / n; y++) {
                for (int x = 0; x < 64 / n; x++) {
                    Result &r = best[group.base + y * (64 / n) + x];
                    for (int step = 2; step >= (last ? 1 : 2); step--) {
                        const int row = r.row;
                        const int col = r.col;
                        for (const auto &d : kSteps) {
                            const long cost = subpel_cost(x * n, y * n, n, row + step * d[0],
                                                          col + step * d[1], p0);
                            if (cost < r.cost) {
                                r = {row + step * d[0], col + step * d[1], cost, true};
                            }
                        }
                    }
                }
            }
        }
    }
};

// ----------------------------------------------------------------------------
// One random frame
// ----------------------------------------------------------------------------

bool check_frame(int width, int height, unsigned seed, bool shifted, long &compared) {
    std::mt19937 random(seed);
    const int sb_cols = (width + 63) / 64;
    const int sb_rows = (height + 63) / 64;

    // References: random bytes everywhere, a texture inside the frame
    MeReference refs[kMeRefs];
    for (int r = 0; r < kMeRefs; r++) {
        refs[r].init(width, height);
        for (uint8_t &byte : refs[r].bytes) {
            byte = static_cast<uint8_t>(random());
        }
        const int pan_row = static_cast<int>(random() % 41) - 20;
        const int pan_col = static_cast<int>(random() % 81) - 40;
        for (int y = 0; y < height && !shifted; y++) {
            for (int x = 0; x < width; x++) {
                const int u = x + pan_col;
                const int v = y + pan_row;
                refs[r].luma(x, y) = static_cast<uint8_t>((u * 7 + v * 13 + u * v / 9) & 255);
            }
        }
    }

    // Source: the texture, or LAST moved by a known whole vector
    const Vec shift = {static_cast<int>(random() % 25) - 12, static_cast<int>(random() % 49) - 24};
    std::vector<uint8_t> frame(static_cast<size_t>(64 * sb_cols) * 64 * sb_rows);
    for (int y = 0; y < 64 * sb_rows; y++) {
        for (int x = 0; x < 64 * sb_cols; x++) {
            const int sx = std::min(x, width - 1);
            const int sy = std::min(y, height - 1);
            int value;
            if (shifted) {
                value = Direct{&refs[0]}.luma(sx + shift.col, sy + shift.row);
            } else {
                value = (sx * 7 + sy * 13 + sx * sy / 9 + static_cast<int>(random() % 5)) & 255;
            }
            frame[static_cast<size_t>(y) * 64 * sb_cols + x] = static_cast<uint8_t>(value);
        }
    }
    for (int y = 0; y < 64 * sb_rows; y++) {
        for (int x = 0; x < 64 * sb_cols; x++) {
            frame[static_cast<size_t>(y) * 64 * sb_cols + x] =
                frame[static_cast<size_t>(std::min(y, height - 1)) * 64 * sb_cols + std::min(x, width - 1)];
        }
    }

    std::vector<MeFieldEntry> field(static_cast<size_t>(64) * sb_cols * sb_rows);
    for (MeFieldEntry &entry : field) {
        entry.ref_frame = static_cast<int>(random() % 4);
        entry.mv_row = static_cast<int>(random() % 801) - 400;
        entry.mv_col = static_cast<int>(random() % 801) - 400;
    }

    MeFrameParams params;
    params.width = width;
    params.height = height;
    params.qindex = static_cast<int>(random() % 256);
    params.ref_enable = shifted ? 1 : 1 + static_cast<int>(random() % 7);
    params.inter = true;
    params.use_prev_mvs = !shifted && (random() & 1);
    const MeReference *pointers[kMeRefs] = {&refs[0], &refs[1], &refs[2]};
    MotionSearch search;
    std::string error;
    if (!search.start_frame(params, pointers, &field, error)) {
        std::printf("%dx%d seed %u: %s\n", width, height, seed, error.c_str());
        return false;
    }

    Vec left[kMeRefs] = {{0, 0}, {0, 0}, {0, 0}};
    long mismatches = 0;
    for (int sb_row = 0; sb_row < sb_rows; sb_row++) {
        for (int sb_col = 0; sb_col < sb_cols; sb_col++) {
            uint8_t source[64][64];
            for (int y = 0; y < 64; y++) {
                for (int x = 0; x < 64; x++) {
                    source[y][x] = frame[static_cast<size_t>(64 * sb_row + y) * 64 * sb_cols +
                                         64 * sb_col + x];
                }
            }
            MeBank bank;
            if (!search.search_sb(sb_row, sb_col, &source[0][0], bank, error)) {
                std::printf("%dx%d seed %u SB (%d, %d): %s\n", width, height, seed, sb_row, sb_col,
                            error.c_str());
                return false;
            }

            for (int ref = 0; ref < kMeRefs; ref++) {
                if (!((params.ref_enable >> ref) & 1)) {
                    for (int b = 0; b < kMeBankRefs; b++) {
                        mismatches += bank.entry[ref][b].valid || bank.entry[ref][b].cost;
                    }
                    continue;
                }

                // Window reads over the strips of the SB
                const MeWindow &window = search.window(ref);
                const Direct direct{&refs[ref]};
                const int reach = window.reach();
                const int top = ref == 0 ? -56 : -40;
                const int rows = ref == 0 ? 176 : 144;
                for (int y = 64 * sb_row + top; y < 64 * sb_row + top + rows; y++) {
                    for (int x = 64 * (sb_col - reach); x < 64 * (sb_col + reach + 1); x++) {
                        mismatches += window.luma(sb_row, x, y) != direct.luma(x, y);
                        if (((x | y) & 3) == 0) {
                            mismatches += window.decimated(sb_row, x / 4, y / 4) !=
                                          direct.decimated(x / 4, y / 4);
                        }
                    }
                }
                for (int y = (64 * sb_row + top) / 2; y < (64 * sb_row + top + rows) / 2; y += 3) {
                    uint8_t span[kMeSpanBytes];
                    const int x = 64 * (sb_col - reach) + static_cast<int>(random() % (128 * reach));
                    window.span(sb_row, 1, x, y, span);
                    for (int i = 0; i < kMeSpanBytes; i++) {
                        mismatches += span[i] != direct.chroma((x >> 1) + i / 2, i & 1, y);
                    }
                }
                if (window.failed()) {
                    std::printf("%dx%d seed %u SB (%d, %d): %s\n", width, height, seed, sb_row,
                                sb_col, window.error().c_str());
                    return false;
                }

                // Predictors
                std::vector<Vec> raw;
                std::vector<Vec> list;
                if (sb_col > 0) {
                    raw.push_back(left[ref]);
                }
                const MeFieldEntry &entry =
                    field[static_cast<size_t>(8 * sb_row) * 8 * sb_cols + 8 * sb_col];
                if (params.use_prev_mvs && entry.ref_frame != 0) {
                    raw.push_back({(entry.mv_row + 4) >> 3, (entry.mv_col + 4) >> 3});
                }
                raw.push_back({0, 0});
                const int col_limit = ref == 0 ? 32 : 16;
                for (const Vec &p : raw) {
                    const Vec c = {std::min(std::max(p.row, -16), 16),
                                   std::min(std::max(p.col, -col_limit), col_limit)};
                    bool seen = false;
                    for (const Vec &o : list) {
                        seen = seen || (o.row == c.row && o.col == c.col);
                    }
                    if (!seen) {
                        list.push_back(c);
                    }
                }
                if (ref != 0) {
                    list.resize(1);
                }

                Result best[kMeBlocks];
                Straight straight{params.qindex, ref, direct, source, sb_row, sb_col};
                straight.run(list, best, left[ref]);
                for (int b = 0; b < kMeBlocks; b++) {
                    const MeCandidate &got = bank.entry[ref][b];
                    compared++;
                    if (!got.valid || got.mv_row != 2 * best[b].row || got.mv_col != 2 * best[b].col ||
                        got.cost != best[b].cost) {
                        if (mismatches < 8) {
                            std::printf("%dx%d seed %u SB (%d, %d) ref %d block %d: model (%d, %d) "
                                        "cost %d, expected (%d, %d) cost %ld\n",
                                        width, height, seed, sb_row, sb_col, ref, b, got.mv_row,
                                        got.mv_col, got.cost, 2 * best[b].row, 2 * best[b].col,
                                        best[b].cost);
                        }
                        mismatches++;
                    }
                }

                // A whole shift away from the edges is found exactly
                const bool inside = 64 * sb_col + shift.col >= 0 &&
                                    64 * sb_col + 64 + shift.col <= width &&
                                    64 * sb_row + shift.row >= 0 &&
                                    64 * sb_row + 64 + shift.row <= height;
                if (shifted && ref == 0 && inside &&
                    (bank.entry[0][0].mv_row != 8 * shift.row || bank.entry[0][0].mv_col != 8 * shift.col)) {
                    std::printf("%dx%d seed %u SB (%d, %d): shift (%d, %d) not found, got (%d, %d)/8\n",
                                width, height, seed, sb_row, sb_col, shift.row, shift.col,
                                bank.entry[0][0].mv_row, bank.entry[0][0].mv_col);
                    mismatches++;
                }
            }
        }
    }
    if (mismatches) {
        std::printf("%dx%d seed %u: %ld mismatches\n", width, height, seed, mismatches);
    }
    return mismatches == 0;
}

}  // namespace

int main() {
    static const int kSizes[][2] = {{64, 64}, {18, 34}, {72, 40}, {130, 70}, {200, 136}, {330, 200}};
    long compared = 0;
    int failed = 0;
    unsigned seed = 1;
    for (const auto &size : kSizes) {
        for (int round = 0; round < 3; round++) {
            failed += !check_frame(size[0], size[1], seed++, round == 2, compared);
        }
    }
    std::printf("%ld candidate entries compared, %d frames failed\n", compared, failed);
    if (failed || compared == 0) {
        std::printf("TEST FAILED\n");
        return 1;
    }
    std::printf("TEST PASSED\n");
    return 0;
}
