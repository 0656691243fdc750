// ============================================================================
// wv_model_me.cc : motion estimation windows and search
// ============================================================================

#include "wv_model_me.h"

#include <algorithm>
#include <cstdlib>

namespace wv {

// ----------------------------------------------------------------------------
// Reference geometry and search ranges
// ----------------------------------------------------------------------------

struct MeRefGeometry {
    int slots;
    int reach;
    int margin;
    int rows;
    int pred_row;       // predictor clamp
    int pred_col;
    int coarse_row0;    // coarse offsets, decimated units
    int coarse_row1;
    int coarse_col0;
    int coarse_col1;
    int refine0;        // full-pel refinement offsets
    int refine1;
};

static const MeRefGeometry kGeometry[kMeRefs] = {
    {7, 2, 56, 176, 16, 32, -8, 7, -16, 15, -4, 3},
    {5, 1, 40, 144, 16, 16, -4, 3, -4, 3, -2, 1},
    {5, 1, 40, 144, 16, 16, -4, 3, -4, 3, -2, 1},
};

static int ceil_div(int value, int divisor) {
    return (value + divisor - 1) / divisor;
}

static int clamp(int value, int low, int high) {
    return std::min(std::max(value, low), high);
}

// ----------------------------------------------------------------------------
// Reference pictures
// ----------------------------------------------------------------------------

void MeReference::init(int w, int h) {
    width = w;
    height = h;
    bytes.assign(static_cast<size_t>(stride()) * plane_rows() * 3 / 2, 0);
}

int MeReference::stride() const {
    return 64 * ceil_div(width, 64);
}

int MeReference::plane_rows() const {
    return 64 * ceil_div(height, 64);
}

uint8_t &MeReference::luma(int x, int y) {
    return bytes[static_cast<size_t>(y) * stride() + x];
}

uint8_t MeReference::luma(int x, int y) const {
    return bytes[static_cast<size_t>(y) * stride() + x];
}

uint8_t &MeReference::chroma(int byte, int y) {
    return bytes[static_cast<size_t>(plane_rows() + y) * stride() + byte];
}

uint8_t MeReference::chroma(int byte, int y) const {
    return bytes[static_cast<size_t>(plane_rows() + y) * stride() + byte];
}

// ----------------------------------------------------------------------------
// Block shapes of the candidate table
// ----------------------------------------------------------------------------

struct ShapeGroup {
    int base;
    int width;
    int height;
};

static const ShapeGroup kShapes[10] = {
    {0, 64, 64},  {1, 64, 32},  {3, 32, 64},  {5, 32, 32},  {9, 32, 16},
    {17, 16, 32}, {25, 16, 16}, {41, 16, 8},  {73, 8, 16},  {105, 8, 8},
};

MeBlockShape me_block_shape(int index) {
    int group = 9;
    while (kShapes[group].base > index) {
        group--;
    }
    const ShapeGroup &shape = kShapes[group];
    const int per_row = 64 / shape.width;
    const int offset = index - shape.base;
    return {shape.width, shape.height, (offset % per_row) * shape.width,
            (offset / per_row) * shape.height};
}

// ----------------------------------------------------------------------------
// MV cost
// ----------------------------------------------------------------------------

static const int kMvRate[11] = {4, 12, 16, 20, 24, 32, 40, 48, 56, 64, 72};

static int mv_class(int magnitude) {
    int bits = 0;
    while (magnitude >> bits) {
        bits++;
    }
    return bits;
}

// Returns -1 for a difference of 1,024 quarter pels or more
int me_mv_cost(int qindex, int row, int col) {
    const int row_class = mv_class(std::abs(row));
    const int col_class = mv_class(std::abs(col));
    if (row_class > 10 || col_class > 10) {
        return -1;
    }
    const int lambda = 2 + ((5 * qindex) >> 6);
    return (lambda * (kMvRate[row_class] + kMvRate[col_class])) >> 2;
}

// ----------------------------------------------------------------------------
// Window ring
// ----------------------------------------------------------------------------

void MeWindow::init(int ref, const MeReference *picture, int sb_rows) {
    const MeRefGeometry &geometry = kGeometry[ref];
    picture_ = picture;
    ref_ = ref;
    slots_ = geometry.slots;
    reach_ = geometry.reach;
    margin_ = geometry.margin;
    rows_ = geometry.rows;
    strip_cols_ = ceil_div(picture->width, 64);
    sb_rows_ = sb_rows;
    filled_ = 0;
    released_ = 0;
    error_.clear();
    ring_.assign(slots_, Slot());
}

void MeWindow::fail(const std::string &message) const {
    if (error_.empty()) {
        static const char *kNames[kMeRefs] = {"LAST", "GOLDEN", "ALTREF"};
        error_ = std::string(kNames[ref_]) + " window: " + message;
    }
}

void MeWindow::strip_commands(int g, std::vector<MeFillCommand> &commands) const {
    const int width = picture_->width;
    const int height = picture_->height;
    const int stride = 64 * strip_cols_;
    const int x0 = 64 * (g % strip_cols_);
    const int y0 = 64 * (g / strip_cols_) - margin_;
    commands.clear();

    const int luma_beats = ceil_div(std::min(64, width - x0), 16);
    for (int y = std::max(0, y0); y <= std::min(height - 1, y0 + rows_ - 1); y++) {
        commands.push_back({0, y, static_cast<uint64_t>(y) * stride + x0, luma_beats});
    }

    const uint64_t chroma_base = static_cast<uint64_t>(stride) * 64 * ceil_div(height, 64);
    const int chroma_beats = ceil_div(std::min(64, 2 * ceil_div(width, 2) - x0), 16);
    const int chroma_last = std::min(ceil_div(height, 2) - 1, y0 / 2 + rows_ / 2 - 1);
    for (int y = std::max(0, y0 / 2); y <= chroma_last; y++) {
        commands.push_back({1, y, chroma_base + static_cast<uint64_t>(y) * stride + x0, chroma_beats});
    }
}

// Rows that are not fetched hold this marker, so a read of them is caught
static constexpr uint16_t kUnwritten = 0x100;

void MeWindow::fill_strip(int g) {
    if (g - slots_ >= released_) {
        fail("strip " + std::to_string(g) + " overwrites an unreleased slot");
        return;
    }
    const int width = picture_->width;
    const int height = picture_->height;
    const int x0 = 64 * (g % strip_cols_);
    const int y0 = 64 * (g / strip_cols_) - margin_;
    Slot &slot = ring_[g % slots_];
    slot.strip = -1;

    // Luma rows with the right edge replicated
    std::vector<uint16_t> luma(static_cast<size_t>(rows_) * 64, kUnwritten);
    for (int j = 0; j < rows_; j++) {
        const int y = y0 + j;
        if (y < 0 || y >= height) {
            continue;
        }
        for (int i = 0; i < 64; i++) {
            luma[j * 64 + i] = picture_->luma(std::min(x0 + i, width - 1), y);
        }
    }

    // Decimated rows, the last frame row standing in for rows below it
    std::vector<uint16_t> decimated(static_cast<size_t>(rows_ / 4) * 16, kUnwritten);
    for (int v = 0; v < rows_ / 4; v++) {
        const int top = y0 + 4 * v;
        if (top < 0 || top >= height) {
            continue;
        }
        for (int u = 0; u < 16; u++) {
            int sum = 0;
            for (int j = 0; j < 4; j++) {
                const int row = std::min(top + j, height - 1) - y0;
                for (int i = 0; i < 4; i++) {
                    sum += luma[row * 64 + 4 * u + i];
                }
            }
            decimated[v * 16 + u] = static_cast<uint16_t>((sum + 8) >> 4);
        }
    }

    // Chroma rows as the beats bring them
    const int chroma_bytes = 16 * ceil_div(std::min(64, 2 * ceil_div(width, 2) - x0), 16);
    std::vector<uint16_t> chroma(static_cast<size_t>(rows_ / 2) * 64, kUnwritten);
    for (int j = 0; j < rows_ / 2; j++) {
        const int y = y0 / 2 + j;
        if (y < 0 || y >= ceil_div(height, 2)) {
            continue;
        }
        for (int i = 0; i < chroma_bytes; i++) {
            chroma[j * 64 + i] = picture_->chroma(x0 + i, y);
        }
    }

    slot.luma.swap(luma);
    slot.decimated.swap(decimated);
    slot.chroma.swap(chroma);
    slot.strip = g;
    filled_ = g + 1;
}

void MeWindow::fill_to(int last) {
    while (filled_ <= last && filled_ < strips() && filled_ - slots_ < released_ && !failed()) {
        fill_strip(filled_);
    }
}

void MeWindow::leave_sb(int sb_row, int sb_col) {
    const int count = sb_col >= strip_cols_ - 1
                          ? sb_row * strip_cols_ + strip_cols_
                          : sb_row * strip_cols_ + std::max(0, sb_col - reach_ + 1);
    released_ = std::max(released_, count);
}

bool MeWindow::resident(int g) const {
    return ring_[g % slots_].strip == g;
}

// ----------------------------------------------------------------------------
// Clamped reads through the ring
// ----------------------------------------------------------------------------

const MeWindow::Slot *MeWindow::slot_of(int sb_row, int x) const {
    const int g = sb_row * strip_cols_ + x / 64;
    const Slot &slot = ring_[g % slots_];
    if (slot.strip != g) {
        fail("strip " + std::to_string(g) + " read but not resident");
        return nullptr;
    }
    return &slot;
}

int MeWindow::stored(const std::vector<uint16_t> &data, int index) const {
    if (index < 0 || index >= static_cast<int>(data.size()) || data[index] > 255) {
        fail("read outside the rows of a slot");
        return 0;
    }
    return data[index];
}

int MeWindow::luma(int sb_row, int x, int y) const {
    x = clamp(x, 0, picture_->width - 1);
    y = clamp(y, 0, picture_->height - 1);
    const Slot *slot = slot_of(sb_row, x);
    const int j = y - (64 * sb_row - margin_);
    if (!slot || j < 0 || j >= rows_) {
        fail("luma row " + std::to_string(y) + " outside the slot of SB row " + std::to_string(sb_row));
        return 0;
    }
    return stored(slot->luma, j * 64 + x % 64);
}

int MeWindow::decimated(int sb_row, int u, int v) const {
    u = clamp(u, 0, ceil_div(picture_->width, 4) - 1);
    v = clamp(v, 0, ceil_div(picture_->height, 4) - 1);
    const Slot *slot = slot_of(sb_row, 4 * u);
    const int j = v - (64 * sb_row - margin_) / 4;
    if (!slot || j < 0 || j >= rows_ / 4) {
        fail("decimated row " + std::to_string(v) + " outside the slot of SB row " +
             std::to_string(sb_row));
        return 0;
    }
    return stored(slot->decimated, j * 16 + u % 16);
}

void MeWindow::span(int sb_row, int plane, int x, int y, uint8_t out[kMeSpanBytes]) const {
    if (plane == 0) {
        for (int i = 0; i < kMeSpanBytes; i++) {
            out[i] = static_cast<uint8_t>(luma(sb_row, x + i, y));
        }
        return;
    }
    const int row = clamp(y, 0, ceil_div(picture_->height, 2) - 1);
    const int j = row - (64 * sb_row - margin_) / 2;
    for (int i = 0; i < kMeSpanBytes / 2; i++) {
        const int pair = clamp((x >> 1) + i, 0, ceil_div(picture_->width, 2) - 1);
        const Slot *slot = slot_of(sb_row, 2 * pair);
        if (!slot || j < 0 || j >= rows_ / 2) {
            fail("chroma row " + std::to_string(row) + " outside the slot of SB row " +
                 std::to_string(sb_row));
            return;
        }
        for (int p = 0; p < 2; p++) {
            out[2 * i + p] = static_cast<uint8_t>(stored(slot->chroma, j * 64 + (2 * pair) % 64 + p));
        }
    }
}

// ----------------------------------------------------------------------------
// Frame and SB sequence
// ----------------------------------------------------------------------------

bool MotionSearch::start_frame(const MeFrameParams &params, const MeReference *const refs[kMeRefs],
                               const std::vector<MeFieldEntry> *field, std::string &error) {
    params_ = params;
    sb_cols_ = ceil_div(params.width, 64);
    sb_rows_ = ceil_div(params.height, 64);
    field_ = params.use_prev_mvs ? field : nullptr;
    if (params.use_prev_mvs &&
        (!field || field->size() < static_cast<size_t>(64) * sb_rows_ * sb_cols_)) {
        error = "MV field missing or short";
        return false;
    }
    next_sb_ = 0;
    range_error_ = false;
    for (int r = 0; r < kMeRefs; r++) {
        searched_[r] = params.inter && ((params.ref_enable >> r) & 1);
        refs_[r] = refs[r];
        left_[r] = {0, 0};
        if (!searched_[r]) {
            continue;
        }
        if (!refs[r] || refs[r]->width < 8 || refs[r]->height < 8) {
            error = "reference " + std::to_string(r) + " enabled without a picture";
            return false;
        }
        windows_[r].init(r, refs[r], sb_rows_);
        windows_[r].fill_to(windows_[r].strips() - 1);
    }
    return true;
}

bool MotionSearch::search_sb(int sb_row, int sb_col, const uint8_t *source, MeBank &bank,
                             std::string &error) {
    const int sb = sb_row * sb_cols_ + sb_col;
    if (sb != next_sb_ || sb_row >= sb_rows_ || sb_col >= sb_cols_) {
        error = "SB (" + std::to_string(sb_row) + ", " + std::to_string(sb_col) +
                ") out of raster order";
        return false;
    }
    next_sb_++;

    // Windows, with mode decision one SB behind
    for (int r = 0; r < kMeRefs; r++) {
        if (!searched_[r]) {
            continue;
        }
        MeWindow &window = windows_[r];
        if (sb >= 2) {
            window.leave_sb((sb - 2) / sb_cols_, (sb - 2) % sb_cols_);
        }
        window.fill_to(window.strips() - 1);
        const int columns = ceil_div(refs_[r]->width, 64);
        const int needed = sb_row * columns + std::min(columns - 1, sb_col + window.reach());
        if (window.filled() <= needed) {
            error = "reference " + std::to_string(r) + " fill blocked before strip " +
                    std::to_string(needed);
            return false;
        }
        if (sb >= 1) {
            const int row = (sb - 1) / sb_cols_;
            const int col = (sb - 1) % sb_cols_;
            for (int c = std::max(0, col - window.reach());
                 c <= std::min(columns - 1, col + window.reach()); c++) {
                if (!window.resident(row * columns + c)) {
                    error = "reference " + std::to_string(r) + " strip " +
                            std::to_string(row * columns + c) + " left while mode decision reads it";
                    return false;
                }
            }
        }
    }

    // Source and its decimation
    for (int y = 0; y < 64; y++) {
        for (int x = 0; x < 64; x++) {
            source_[y][x] = source[y * 64 + x];
        }
    }
    for (int v = 0; v < 16; v++) {
        for (int u = 0; u < 16; u++) {
            int sum = 0;
            for (int j = 0; j < 4; j++) {
                for (int i = 0; i < 4; i++) {
                    sum += source_[4 * v + j][4 * u + i];
                }
            }
            source_decimated_[v][u] = static_cast<uint8_t>((sum + 8) >> 4);
        }
    }

    // Search each reference
    for (int r = 0; r < kMeRefs; r++) {
        for (int b = 0; b < kMeBankRefs; b++) {
            bank.entry[r][b] = MeCandidate();
        }
        if (!searched_[r]) {
            continue;
        }
        std::vector<Vector> list;
        predictors(r, sb_row, sb_col, list);
        Vector centers[5];
        coarse(r, sb_row, sb_col, list, centers);
        refine(r, sb_row, sb_col, centers, list[0]);
        left_[r] = {results_[r][0].row / 4, results_[r][0].col / 4};
        if (subpel_enable_) {
            subpel(r, sb_row, sb_col, list[0]);
        }
        if (windows_[r].failed()) {
            error = windows_[r].error();
            return false;
        }
        if (range_error_) {
            error = "MV difference of 1,024 quarter pels or more";
            return false;
        }
        for (int b = 0; b < kMeBlocks; b++) {
            const BlockResult &result = results_[r][b];
            MeCandidate &entry = bank.entry[r][b];
            entry.mv_row = 2 * result.row;
            entry.mv_col = 2 * result.col;
            entry.cost = result.cost;
            entry.valid = true;
        }
    }
    return true;
}

int MotionSearch::mv_cost(int row, int col) const {
    const int cost = me_mv_cost(params_.qindex, row, col);
    if (cost < 0) {
        range_error_ = true;
        return 0;
    }
    return cost;
}

// ----------------------------------------------------------------------------
// Predictors
// ----------------------------------------------------------------------------

void MotionSearch::predictors(int ref, int sb_row, int sb_col, std::vector<Vector> &list) const {
    std::vector<Vector> raw;
    if (sb_col > 0) {
        raw.push_back(left_[ref]);
    }
    if (field_) {
        const MeFieldEntry &entry =
            (*field_)[static_cast<size_t>(8 * sb_row) * (8 * sb_cols_) + 8 * sb_col];
        if (entry.ref_frame != 0) {
            raw.push_back({(entry.mv_row + 4) >> 3, (entry.mv_col + 4) >> 3});
        }
    }
    raw.push_back({0, 0});

    const MeRefGeometry &geometry = kGeometry[ref];
    list.clear();
    for (const Vector &v : raw) {
        const Vector clamped = {clamp(v.row, -geometry.pred_row, geometry.pred_row),
                                clamp(v.col, -geometry.pred_col, geometry.pred_col)};
        if (std::find(list.begin(), list.end(), clamped) == list.end()) {
            list.push_back(clamped);
        }
    }
    if (ref != 0) {
        list.resize(1);
    }
}

// ----------------------------------------------------------------------------
// Coarse level on the decimated window
// ----------------------------------------------------------------------------

void MotionSearch::coarse(int ref, int sb_row, int sb_col, const std::vector<Vector> &list,
                          Vector best[5]) const {
    const MeRefGeometry &geometry = kGeometry[ref];
    const MeWindow &window = windows_[ref];
    const Vector p0 = list[0];
    int best_cost[5] = {-1, -1, -1, -1, -1};

    for (const Vector &p : list) {
        const Vector center = {(p.row + 2) >> 2, (p.col + 2) >> 2};
        for (int dy = geometry.coarse_row0; dy <= geometry.coarse_row1; dy++) {
            for (int dx = geometry.coarse_col0; dx <= geometry.coarse_col1; dx++) {
                const Vector w = {center.row + dy, center.col + dx};
                int sad[5] = {0, 0, 0, 0, 0};
                for (int q = 0; q < 4; q++) {
                    const int qx = q & 1;
                    const int qy = q >> 1;
                    for (int v = 0; v < 8; v++) {
                        for (int u = 0; u < 8; u++) {
                            const int s = source_decimated_[8 * qy + v][8 * qx + u];
                            const int d = window.decimated(sb_row, 16 * sb_col + 8 * qx + u + w.col,
                                                           16 * sb_row + 8 * qy + v + w.row);
                            sad[1 + q] += std::abs(s - d);
                        }
                    }
                    sad[0] += sad[1 + q];
                }
                const int vector_cost = mv_cost(16 * w.row - 4 * p0.row, 16 * w.col - 4 * p0.col);
                for (int shape = 0; shape < 5; shape++) {
                    const int cost = (sad[shape] << 4) + vector_cost;
                    if (best_cost[shape] < 0 || cost < best_cost[shape]) {
                        best_cost[shape] = cost;
                        best[shape] = {4 * w.row, 4 * w.col};
                    }
                }
            }
        }
    }
}

// ----------------------------------------------------------------------------
// Full-pel refinement with SADs of every block shape
// ----------------------------------------------------------------------------

void MotionSearch::refine(int ref, int sb_row, int sb_col, const Vector centers[5], Vector p0) {
    const MeRefGeometry &geometry = kGeometry[ref];
    const MeWindow &window = windows_[ref];
    for (int b = 0; b < kMeBlocks; b++) {
        results_[ref][b] = {0, 0, -1};
    }
    bool visited = false;

    for (int c = 0; c < 5; c++) {
        for (int dy = geometry.refine0; dy <= geometry.refine1; dy++) {
            for (int dx = geometry.refine0; dx <= geometry.refine1; dx++) {
                const Vector v = {centers[c].row + dy, centers[c].col + dx};

                // 8x8 SADs
                int sad8[8][8] = {};
                for (int y = 0; y < 64; y++) {
                    for (int x = 0; x < 64; x++) {
                        const int p = window.luma(sb_row, 64 * sb_col + x + v.col,
                                                  64 * sb_row + y + v.row);
                        sad8[y / 8][x / 8] += std::abs(source_[y][x] - p);
                    }
                }

                // Every block shape
                const int vector_cost = mv_cost(4 * v.row - 4 * p0.row, 4 * v.col - 4 * p0.col);
                for (int b = 0; b < kMeBlocks; b++) {
                    const MeBlockShape shape = me_block_shape(b);
                    int sad = 0;
                    for (int by = shape.y / 8; by < (shape.y + shape.height) / 8; by++) {
                        for (int bx = shape.x / 8; bx < (shape.x + shape.width) / 8; bx++) {
                            sad += sad8[by][bx];
                        }
                    }
                    const int cost = sad + vector_cost;
                    BlockResult &best = results_[ref][b];
                    if (!visited || cost < best.cost) {
                        best = {4 * v.row, 4 * v.col, cost};
                    }
                }
                visited = true;
            }
        }
    }
}

// ----------------------------------------------------------------------------
// Sub-pel refinement of the square blocks
// ----------------------------------------------------------------------------

static const int kSubpelTaps[4][8] = {
    {0, 0, 0, 128, 0, 0, 0, 0},
    {-1, 4, -16, 112, 37, -11, 4, -1},
    {-1, 6, -19, 78, 78, -19, 6, -1},
    {-1, 4, -11, 37, 112, -16, 4, -1},
};

static int clip_pixel(int value) {
    return clamp(value, 0, 255);
}

int MotionSearch::subpel_cost(int ref, int sb_row, int sb_col, const MeBlockShape &shape,
                              int q_row, int q_col, Vector p0) const {
    const MeWindow &window = windows_[ref];
    const int n = shape.width;
    const int x = 64 * sb_col + shape.x + (q_col >> 2);
    const int y = 64 * sb_row + shape.y + (q_row >> 2);
    const int *taps_col = kSubpelTaps[q_col & 3];
    const int *taps_row = kSubpelTaps[q_row & 3];
    const bool filter_col = (q_col & 3) != 0;
    const bool filter_row = (q_row & 3) != 0;

    // Horizontal pass over the rows the vertical pass needs
    const int first = filter_row ? -3 : 0;
    const int last = filter_row ? n + 3 : n - 1;
    std::vector<int> horizontal(static_cast<size_t>(last - first + 1) * n);
    for (int i = first; i <= last; i++) {
        for (int j = 0; j < n; j++) {
            int value;
            if (filter_col) {
                int sum = 0;
                for (int t = 0; t < 8; t++) {
                    sum += taps_col[t] * window.luma(sb_row, x + j + t - 3, y + i);
                }
                value = clip_pixel((sum + 64) >> 7);
            } else {
                value = window.luma(sb_row, x + j, y + i);
            }
            horizontal[static_cast<size_t>(i - first) * n + j] = value;
        }
    }

    // Vertical pass and SAD
    int sad = 0;
    for (int i = 0; i < n; i++) {
        for (int j = 0; j < n; j++) {
            int value;
            if (filter_row) {
                int sum = 0;
                for (int t = 0; t < 8; t++) {
                    sum += taps_row[t] * horizontal[static_cast<size_t>(i + t - 3 - first) * n + j];
                }
                value = clip_pixel((sum + 64) >> 7);
            } else {
                value = horizontal[static_cast<size_t>(i - first) * n + j];
            }
            sad += std::abs(source_[shape.y + i][shape.x + j] - value);
        }
    }
    return sad + mv_cost(q_row - 4 * p0.row, q_col - 4 * p0.col);
}

void MotionSearch::subpel(int ref, int sb_row, int sb_col, Vector p0) {
    static const int kSteps[8][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1},
                                     {0, 1},   {1, -1}, {1, 0},  {1, 1}};
    const bool quarter = ref == 0;
    for (int b = 0; b < kMeBlocks; b++) {
        const MeBlockShape shape = me_block_shape(b);
        if (shape.width != shape.height || (shape.width < 32 && ref != 0)) {
            continue;
        }
        BlockResult &best = results_[ref][b];
        for (int pass = 0; pass < (quarter ? 2 : 1); pass++) {
            const int step = pass == 0 ? 2 : 1;
            const int row = best.row;
            const int col = best.col;
            for (const auto &d : kSteps) {
                const int q_row = row + step * d[0];
                const int q_col = col + step * d[1];
                const int cost = subpel_cost(ref, sb_row, sb_col, shape, q_row, q_col, p0);
                if (cost < best.cost) {
                    best = {q_row, q_col, cost};
                }
            }
        }
    }
}

}  // namespace wv
