// =============================================================================
// ie_ref.cc : reference intra prediction and intra estimation costs
// =============================================================================

#include <svdpi.h>

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <vector>

namespace {

// ============================================================================
// Mode numbers after edge conversion
// ============================================================================
enum {
  kDc = 0,
  kV = 1,
  kH = 2,
  kD45 = 3,
  kD135 = 4,
  kD117 = 5,
  kD153 = 6,
  kD207 = 7,
  kD63 = 8,
  kTm = 9,
  kLeftDc = 10,
  kTopDc = 11,
  kDc128 = 12,
  kDc127 = 13,
  kDc129 = 14
};

struct ModeNeeds {
  bool left;
  bool top;
  bool top_left;
  bool top_right;
};

const ModeNeeds kNeeds[15] = {
    {true, true, false, false},   // DC
    {false, true, false, false},  // V
    {true, false, false, false},  // H
    {false, true, false, true},   // D45
    {true, true, true, false},    // D135
    {true, true, true, false},    // D117
    {true, true, true, false},    // D153
    {true, false, false, false},  // D207
    {false, true, false, true},   // D63
    {true, true, true, false},    // TM
    {true, false, false, false},  // LEFT_DC
    {false, true, false, false},  // TOP_DC
    {false, false, false, false},
    {false, false, false, false},
    {false, false, false, false}};

// [mode][have_left][have_top]
const int kConvert[10][2][2] = {
    {{kDc128, kTopDc}, {kLeftDc, kDc}},  {{kDc127, kV}, {kDc127, kV}},
    {{kDc129, kDc129}, {kH, kH}},        {{kDc127, kD45}, {kDc127, kD45}},
    {{kD135, kD135}, {kD135, kD135}},    {{kD117, kD117}, {kD117, kD117}},
    {{kD153, kD153}, {kD153, kD153}},    {{kDc129, kD207}, {kD207, kD207}},
    {{kDc127, kD63}, {kDc127, kD63}},    {{kDc129, kV}, {kH, kTm}}};

inline int Avg2(int a, int b) { return (a + b + 1) >> 1; }
inline int Avg3(int a, int b, int c) { return (a + 2 * b + c + 2) >> 2; }
inline uint8_t Clip(int v) { return static_cast<uint8_t>(v < 0 ? 0 : (v > 255 ? 255 : v)); }

// ============================================================================
// Directional predictors on prepared edges
// ============================================================================
// top points at above pixel 0 with top[-1] the corner; left is top to bottom.
void Predict(int mode, int n, const int* top, const int* left, uint8_t* out) {
  auto at = [&](int r, int c) -> uint8_t& { return out[r * n + c]; };
  switch (mode) {
    case kV:
      for (int r = 0; r < n; r++)
        for (int c = 0; c < n; c++) at(r, c) = static_cast<uint8_t>(top[c]);
      break;
    case kH:
      for (int r = 0; r < n; r++)
        for (int c = 0; c < n; c++) at(r, c) = static_cast<uint8_t>(left[r]);
      break;
    case kDc:
    case kTopDc:
    case kLeftDc:
    case kDc128:
    case kDc127:
    case kDc129: {
      int value = 128;
      int sum = 0;
      int shift = 0;
      while ((1 << shift) < n) shift++;
      if (mode == kDc) {
        for (int i = 0; i < n; i++) sum += top[i] + left[i];
        value = (sum + n) >> (shift + 1);
      } else if (mode == kTopDc) {
        for (int i = 0; i < n; i++) sum += top[i];
        value = (sum + n / 2) >> shift;
      } else if (mode == kLeftDc) {
        for (int i = 0; i < n; i++) sum += left[i];
        value = (sum + n / 2) >> shift;
      } else if (mode == kDc127) {
        value = 127;
      } else if (mode == kDc129) {
        value = 129;
      }
      std::memset(out, value, static_cast<size_t>(n * n));
      break;
    }
    case kTm:
      for (int r = 0; r < n; r++)
        for (int c = 0; c < n; c++) at(r, c) = Clip(left[r] + top[c] - top[-1]);
      break;
    case kD45:
      // 4x4 reads eight above pixels, larger sizes only n
      if (n == 4) {
        for (int r = 0; r < 4; r++)
          for (int c = 0; c < 4; c++)
            at(r, c) = static_cast<uint8_t>(
                (r + c == 6) ? top[7] : Avg3(top[r + c], top[r + c + 1], top[r + c + 2]));
      } else {
        for (int r = 0; r < n; r++) {
          for (int c = 0; c < n; c++) {
            int d = r + c;
            int v;
            if (d < n - 2)
              v = Avg3(top[d], top[d + 1], top[d + 2]);
            else if (d == n - 2)
              v = (top[n - 2] + 3 * top[n - 1] + 2) >> 2;
            else
              v = top[n - 1];
            at(r, c) = static_cast<uint8_t>(v);
          }
        }
      }
      break;
    case kD63:
      for (int r = 0; r < n; r++) {
        for (int c = 0; c < n; c++) {
          int i = r / 2 + c;
          int v;
          if (n == 4) {
            v = (r & 1) ? Avg3(top[i], top[i + 1], top[i + 2]) : Avg2(top[i], top[i + 1]);
          } else if (i < n - 2) {
            v = (r & 1) ? Avg3(top[i], top[i + 1], top[i + 2]) : Avg2(top[i], top[i + 1]);
          } else if (i == n - 2) {
            v = (r & 1) ? (top[n - 2] + 3 * top[n - 1] + 2) >> 2 : Avg2(top[n - 2], top[n - 1]);
          } else {
            v = top[n - 1];
          }
          at(r, c) = static_cast<uint8_t>(v);
        }
      }
      break;
    case kD207: {
      // left extended by its last pixel
      int ext[66];
      for (int i = 0; i < n; i++) ext[i] = left[i];
      for (int i = n; i < n + 2; i++) ext[i] = left[n - 1];
      for (int r = n - 1; r >= 0; r--) {
        for (int c = 0; c < n; c++) {
          int v;
          if (r == n - 1) {
            v = left[n - 1];
          } else if (c == 0) {
            v = Avg2(ext[r], ext[r + 1]);
          } else if (c == 1) {
            v = Avg3(ext[r], ext[r + 1], ext[r + 2]);
          } else {
            v = at(r + 1, c - 2);
          }
          at(r, c) = static_cast<uint8_t>(v);
        }
      }
      break;
    }
    case kD135:
      for (int r = 0; r < n; r++) {
        for (int c = 0; c < n; c++) {
          int v;
          if (r == 0 && c == 0)
            v = Avg3(left[0], top[-1], top[0]);
          else if (r == 0)
            v = Avg3(top[c - 2], top[c - 1], top[c]);
          else if (c == 0 && r == 1)
            v = Avg3(top[-1], left[0], left[1]);
          else if (c == 0)
            v = Avg3(left[r - 2], left[r - 1], left[r]);
          else
            v = at(r - 1, c - 1);
          at(r, c) = static_cast<uint8_t>(v);
        }
      }
      break;
    case kD117:
      for (int r = 0; r < n; r++) {
        for (int c = 0; c < n; c++) {
          int v;
          if (r == 0)
            v = Avg2(top[c - 1], top[c]);
          else if (r == 1 && c == 0)
            v = Avg3(left[0], top[-1], top[0]);
          else if (r == 1)
            v = Avg3(top[c - 2], top[c - 1], top[c]);
          else if (r == 2 && c == 0)
            v = Avg3(top[-1], left[0], left[1]);
          else if (c == 0)
            v = Avg3(left[r - 3], left[r - 2], left[r - 1]);
          else
            v = at(r - 2, c - 1);
          at(r, c) = static_cast<uint8_t>(v);
        }
      }
      break;
    case kD153:
      for (int r = 0; r < n; r++) {
        for (int c = 0; c < n; c++) {
          int v;
          if (c == 0 && r == 0)
            v = Avg2(left[0], top[-1]);
          else if (c == 0)
            v = Avg2(left[r - 1], left[r]);
          else if (c == 1 && r == 0)
            v = Avg3(left[0], top[-1], top[0]);
          else if (c == 1 && r == 1)
            v = Avg3(top[-1], left[0], left[1]);
          else if (c == 1)
            v = Avg3(left[r - 2], left[r - 1], left[r]);
          else if (r == 0)
            v = Avg3(top[c - 3], top[c - 2], top[c - 1]);
          else
            v = at(r - 1, c - 2);
          at(r, c) = static_cast<uint8_t>(v);
        }
      }
      break;
    default:
      std::memset(out, 0, static_cast<size_t>(n * n));
      break;
  }
}

}  // namespace

// ============================================================================
// Decoder edge preparation
// ============================================================================
// row holds the reconstructed row above the block from its first column,
// col the column to its left, corner the pixel above and left. n_have_above
// and n_have_left count the pixels up to the aligned frame edge.
static void ie_ref_predict(int mode, int tx, int have_top, int have_left, int have_right,
                    int n_have_above, int n_have_left, const uint8_t* row, const uint8_t* col,
                    uint8_t corner, uint8_t* out) {
  const int n = 4 << tx;
  const int kind = kConvert[mode][have_left ? 1 : 0][have_top ? 1 : 0];
  const ModeNeeds& needs = kNeeds[kind];
  int top_buf[1 + 64];
  int left_buf[32];
  int* top = top_buf + 1;

  for (int i = 0; i < 65; i++) top_buf[i] = 0;
  for (int i = 0; i < 32; i++) left_buf[i] = 0;

  if (needs.top) {
    const int need_right = (tx == 0 && needs.top_right && have_right) ? 4 : 0;
    if (have_top) {
      const int copy = n < n_have_above ? n : n_have_above;
      for (int i = 0; i < copy; i++) top[i] = row[i];
      for (int i = copy; i < n; i++) top[i] = top[copy - 1];
    } else {
      for (int i = 0; i < n; i++) top[i] = 127;
    }
    if (needs.top_left) {
      top[-1] = (have_top && have_left) ? corner : (have_top ? 129 : 127);
    }
    if (tx == 0 && needs.top_right) {
      if (have_top && have_right && n + need_right <= n_have_above) {
        for (int i = 4; i < 8; i++) top[i] = row[i];
      } else {
        for (int i = 4; i < 8; i++) top[i] = top[3];
      }
    }
  }
  if (needs.left) {
    if (have_left) {
      const int copy = n < n_have_left ? n : n_have_left;
      for (int i = 0; i < copy; i++) left_buf[i] = col[i];
      for (int i = copy; i < n; i++) left_buf[i] = left_buf[copy - 1];
    } else {
      for (int i = 0; i < n; i++) left_buf[i] = 129;
    }
  }
  Predict(kind, n, top, left_buf, out);
}

extern "C" void ie_ref_pred_dpi(int mode, int tx, int have_top, int have_left, int have_right,
                                int n_have_above, int n_have_left, const svOpenArrayHandle row,
                                const svOpenArrayHandle col, int corner,
                                const svOpenArrayHandle out) {
  uint8_t row_px[64];
  uint8_t col_px[32];
  uint8_t pred[1024];
  for (int i = 0; i < 64; i++) row_px[i] = *static_cast<uint8_t*>(svGetArrElemPtr1(row, i));
  for (int i = 0; i < 32; i++) col_px[i] = *static_cast<uint8_t*>(svGetArrElemPtr1(col, i));
  std::memset(pred, 0, sizeof(pred));
  ie_ref_predict(mode, tx, have_top, have_left, have_right, n_have_above, n_have_left, row_px,
                 col_px, static_cast<uint8_t>(corner), pred);
  for (int i = 0; i < 1024; i++) *static_cast<uint8_t*>(svGetArrElemPtr1(out, i)) = pred[i];
}

namespace {

// ============================================================================
// Frame under test
// ============================================================================
struct Plane {
  int width = 0;   // padded to whole SBs
  int height = 0;
  std::vector<uint8_t> pixels;
  uint8_t at(int row, int col) const {
    row = std::min(std::max(row, 0), height - 1);
    col = std::min(std::max(col, 0), width - 1);
    return pixels[static_cast<size_t>(row) * width + col];
  }
};

struct Frame {
  int mi_cols = 0;
  int mi_rows = 0;
  int sb_cols = 0;
  int sb_rows = 0;
  int tile_log2 = 0;
  Plane plane[3];
};

Frame g_frame;

struct Entry {
  bool written = false;
  int mode[3] = {0, 0, 0};
  int cost[3] = {0, 0, 0};
};

Entry g_table[512];

// Mode rates in quarter bits: the cost table entry of the fixed context,
// shifted right by six (luma row 0, chroma row 1)
int g_rate[2][10] = {{4, 8, 8, 16, 16, 16, 16, 16, 16, 12}, {4, 8, 8, 16, 16, 16, 16, 16, 16, 12}};

uint32_t g_lcg = 1;
int NextRandom() {
  g_lcg = g_lcg * 1103515245u + 12345u;
  return static_cast<int>((g_lcg >> 8) & 0xffff);
}

// Synthetic content: ramps, stripes, edges and flat patches per 16x16 region
int Synthetic(int plane, int row, int col) {
  const int region = ((row / 16) * 7 + (col / 16) * 3 + plane) % 6;
  switch (region) {
    case 0:
      return (col * 3 + row) & 255;
    case 1:
      return ((col / 2) & 1) ? 200 : 40;
    case 2:
      return ((row / 3) & 1) ? 220 : 30;
    case 3:
      return (row > col % 16) ? 250 : 5;
    case 4:
      return 128 + plane * 10;
    default:
      return (row * 5 + col * 7 + (NextRandom() & 15)) & 255;
  }
}

// ============================================================================
// Hadamard SATD
// ============================================================================
int Sign(int a, int b) { return (__builtin_popcount(a & b) & 1) ? -1 : 1; }

int HadamardAbsSum(const int* residual, int stride, int size) {
  int sum = 0;
  for (int k = 0; k < size; k++) {
    for (int j = 0; j < size; j++) {
      int coef = 0;
      for (int r = 0; r < size; r++)
        for (int c = 0; c < size; c++) coef += Sign(k, r) * Sign(j, c) * residual[r * stride + c];
      sum += std::abs(coef);
    }
  }
  return sum;
}

int Satd(const int* residual, int size) {
  if (size == 4) return (HadamardAbsSum(residual, 4, 4) + 1) >> 1;
  int total = 0;
  for (int r = 0; r < size; r += 8)
    for (int c = 0; c < size; c += 8)
      total += (HadamardAbsSum(residual + r * size + c, size, 8) + 2) >> 2;
  return total;
}

// ============================================================================
// Transform block SATD for all ten modes
// ============================================================================
bool TileStart(int sb_col) {
  for (int t = 0; t < (1 << g_frame.tile_log2); t++)
    if (((t * g_frame.sb_cols) >> g_frame.tile_log2) == sb_col) return true;
  return false;
}

void BlockSatd(int plane_index, int sb_col, int sb_row, int x0, int y0, int tx, int* satd) {
  const Plane& plane = g_frame.plane[plane_index];
  const int chroma = plane_index != 0;
  const int size = 4 << tx;
  const int sb_size = chroma ? 32 : 64;
  const int px = sb_col * sb_size + x0;
  const int py = sb_row * sb_size + y0;
  const int width = g_frame.mi_cols * (chroma ? 4 : 8);
  const int height = g_frame.mi_rows * (chroma ? 4 : 8);
  if (px >= width || py >= height) {
    for (int m = 0; m < 10; m++) satd[m] = 0;
    return;
  }
  const int have_top = py > 0;
  const int have_left = !(x0 == 0 && TileStart(sb_col));
  const int have_right = (!chroma && tx == 0 && (x0 % 8) == 0) ? 1 : 0;
  uint8_t row[64];
  uint8_t col[32];
  for (int j = 0; j < 64; j++) row[j] = plane.at(py - 1, px + j);
  for (int i = 0; i < 32; i++) col[i] = plane.at(py + i, px - 1);
  const uint8_t corner = plane.at(py - 1, px - 1);
  for (int mode = 0; mode < 10; mode++) {
    uint8_t pred[1024];
    int residual[1024];
    ie_ref_predict(mode, tx, have_top, have_left, have_right, width - px, height - py, row, col,
                   corner, pred);
    for (int r = 0; r < size; r++)
      for (int c = 0; c < size; c++)
        residual[r * size + c] = plane.at(py + r, px + c) - pred[r * size + c];
    satd[mode] = Satd(residual, size);
  }
}

void Select(int entry, const int* satd_sum, int chroma) {
  int order[10];
  int cost[10];
  for (int m = 0; m < 10; m++) {
    order[m] = m;
    cost[m] = satd_sum[m] + g_rate[chroma][m];
  }
  std::stable_sort(order, order + 10, [&](int a, int b) { return cost[a] < cost[b]; });
  g_table[entry].written = true;
  for (int k = 0; k < 3; k++) {
    g_table[entry].mode[k] = order[k];
    g_table[entry].cost[k] = cost[order[k]];
  }
}

}  // namespace

// ============================================================================
// DPI entry points
// ============================================================================
extern "C" void ie_ref_rate_dpi(int chroma, int mode, int entry) {
  g_rate[chroma ? 1 : 0][mode] = entry >> 6;
}

extern "C" void ie_ref_frame_dpi(int width, int height, int kind, int seed, int tile_log2) {
  g_lcg = static_cast<uint32_t>(seed) * 2654435761u + 1u;
  g_frame.mi_cols = (width + 7) / 8;
  g_frame.mi_rows = (height + 7) / 8;
  g_frame.sb_cols = (width + 63) / 64;
  g_frame.sb_rows = (height + 63) / 64;
  g_frame.tile_log2 = tile_log2;
  for (int p = 0; p < 3; p++) {
    const int shift = p ? 1 : 0;
    const int true_w = (width + shift) >> shift;
    const int true_h = (height + shift) >> shift;
    Plane& plane = g_frame.plane[p];
    plane.width = g_frame.sb_cols * (64 >> shift);
    plane.height = g_frame.sb_rows * (64 >> shift);
    plane.pixels.assign(static_cast<size_t>(plane.width) * plane.height, 0);
    for (int r = 0; r < true_h; r++) {
      for (int c = 0; c < true_w; c++) {
        const int value = (kind == 0) ? (NextRandom() & 255) : Synthetic(p, r, c);
        plane.pixels[static_cast<size_t>(r) * plane.width + c] = static_cast<uint8_t>(value);
      }
    }
    // the source bank repeats the last column and row
    for (int r = 0; r < plane.height; r++) {
      for (int c = 0; c < plane.width; c++) {
        const int rr = std::min(r, true_h - 1);
        const int cc = std::min(c, true_w - 1);
        plane.pixels[static_cast<size_t>(r) * plane.width + c] =
            plane.pixels[static_cast<size_t>(rr) * plane.width + cc];
      }
    }
  }
}

// One 16-byte word of the source bank of an SB, in the bank layout
extern "C" void ie_ref_src_word_dpi(int sb_col, int sb_row, int word, svBitVecVal* data) {
  uint8_t bytes[16];
  if (word < 256) {
    const int row = sb_row * 64 + word / 4;
    const int col = sb_col * 64 + (word % 4) * 16;
    for (int i = 0; i < 16; i++) bytes[i] = g_frame.plane[0].at(row, col + i);
  } else {
    const int chroma_word = word - 256;
    const int row = sb_row * 32 + chroma_word / 4;
    const int col = sb_col * 32 + (chroma_word % 4) * 8;
    for (int i = 0; i < 8; i++) {
      bytes[2 * i] = g_frame.plane[1].at(row, col + i);
      bytes[2 * i + 1] = g_frame.plane[2].at(row, col + i);
    }
  }
  for (int w = 0; w < 4; w++) {
    data[w] = static_cast<svBitVecVal>(bytes[4 * w]) |
              (static_cast<svBitVecVal>(bytes[4 * w + 1]) << 8) |
              (static_cast<svBitVecVal>(bytes[4 * w + 2]) << 16) |
              (static_cast<svBitVecVal>(bytes[4 * w + 3]) << 24);
  }
}

// Candidate table of one SB
extern "C" void ie_ref_sb_dpi(int sb_col, int sb_row) {
  for (auto& entry : g_table) entry = Entry();
  int sum64[10] = {0};
  const int luma_base[4] = {0, 256, 320, 336};
  const int chroma_base[4] = {344, 408, 424, 428};
  for (int tx = 0; tx < 4; tx++) {
    const int size = 4 << tx;
    const int per_row = 64 / size;
    for (int by = 0; by < per_row; by++) {
      for (int bx = 0; bx < per_row; bx++) {
        int satd[10];
        BlockSatd(0, sb_col, sb_row, bx * size, by * size, tx, satd);
        Select(luma_base[tx] + by * per_row + bx, satd, 0);
        if (tx == 3)
          for (int m = 0; m < 10; m++) sum64[m] += satd[m];
      }
    }
  }
  Select(340, sum64, 0);
  for (int tx = 0; tx < 4; tx++) {
    const int size = 4 << tx;
    const int per_row = 32 / size;
    for (int by = 0; by < per_row; by++) {
      for (int bx = 0; bx < per_row; bx++) {
        int satd_u[10];
        int satd_v[10];
        int total[10];
        BlockSatd(1, sb_col, sb_row, bx * size, by * size, tx, satd_u);
        BlockSatd(2, sb_col, sb_row, bx * size, by * size, tx, satd_v);
        for (int m = 0; m < 10; m++) total[m] = satd_u[m] + satd_v[m];
        Select(chroma_base[tx] + by * per_row + bx, total, 1);
      }
    }
  }
}

extern "C" int ie_ref_entry_written_dpi(int entry) { return g_table[entry].written ? 1 : 0; }
extern "C" int ie_ref_entry_mode_dpi(int entry, int cand) { return g_table[entry].mode[cand]; }
extern "C" int ie_ref_entry_cost_dpi(int entry, int cand) { return g_table[entry].cost[cand]; }
