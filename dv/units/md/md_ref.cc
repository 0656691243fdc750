// =============================================================================
// md_ref.cc : mode decision reference for the unit testbench
// =============================================================================

// Computes, from the rules of the mode decision unit document, the items,
// levels, filter information and reconstruction of every SB of a small
// keyframe. The transform is either the behavioural stand-in of the
// testbench, a per-sample quantizer with step 2 ** (1 + qindex / 64) and a
// made-up rate, or the transform unit's own reference (tq_ref.cc) with the
// rate that the unit gives when its coefficient costs read 0, when that file
// is linked and the case asks for it. Mode costs come from md_ref_cost,
// which the testbench's cost table also reads.

#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <vector>
#include <cstdio>
#include <cmath>

extern "C" {
void tq_ref_set(int index, int src, int pred) __attribute__((weak));
void tq_ref_encode(int size, int type, int qindex) __attribute__((weak));
int tq_ref_level(int index) __attribute__((weak));
int tq_ref_recon(int index) __attribute__((weak));
int tq_ref_eob() __attribute__((weak));
long long tq_ref_sse() __attribute__((weak));
}

extern "C" int md_ref_cost(int addr);

namespace {

bool use_tq_ref = false;

// Luma DC quantizer step by qindex
const int kDcQ[256] = {
    4,    8,    8,    9,    10,   11,   12,   12,   13,   14,   15,   16,   17,   18,   19,   19,   20,   21,   22,
    23,   24,   25,   26,   26,   27,   28,   29,   30,   31,   32,   32,   33,   34,   35,   36,   37,   38,   38,
    39,   40,   41,   42,   43,   43,   44,   45,   46,   47,   48,   48,   49,   50,   51,   52,   53,   53,   54,
    55,   56,   57,   57,   58,   59,   60,   61,   62,   62,   63,   64,   65,   66,   66,   67,   68,   69,   70,
    70,   71,   72,   73,   74,   74,   75,   76,   77,   78,   78,   79,   80,   81,   81,   82,   83,   84,   85,
    85,   87,   88,   90,   92,   93,   95,   96,   98,   99,   101,  102,  104,  105,  107,  108,  110,  111,  113,
    114,  116,  117,  118,  120,  121,  123,  125,  127,  129,  131,  134,  136,  138,  140,  142,  144,  146,  148,
    150,  152,  154,  156,  158,  161,  164,  166,  169,  172,  174,  177,  180,  182,  185,  187,  190,  192,  195,
    199,  202,  205,  208,  211,  214,  217,  220,  223,  226,  230,  233,  237,  240,  243,  247,  250,  253,  257,
    261,  265,  269,  272,  276,  280,  284,  288,  292,  296,  300,  304,  309,  313,  317,  322,  326,  330,  335,
    340,  344,  349,  354,  359,  364,  369,  374,  379,  384,  389,  395,  400,  406,  411,  417,  423,  429,  435,
    441,  447,  454,  461,  467,  475,  482,  489,  497,  505,  513,  522,  530,  539,  549,  559,  569,  579,  590,
    602,  614,  626,  640,  654,  668,  684,  700,  717,  736,  755,  775,  796,  819,  843,  869,  896,  925,  955,
    988,  1022, 1058, 1098, 1139, 1184, 1232, 1282, 1336,
};

int64_t rdmult_of(int qindex) {
  int64_t dcq = kDcQ[qindex];
  return (dcq * dcq * 59) >> 4;
}

uint64_t rd_cost(int64_t rate, int64_t dist, int64_t rdmult) {
  return (uint64_t)((rate * rdmult + 128) >> 8) + ((uint64_t)dist << 7);
}

// ============================================================================
// Frame state
// ============================================================================
enum { DC = 0, V, H, D45, D135, D117, D153, D207, D63, TM };

struct Item {
  uint32_t word[4];
};

struct SbOut {
  std::vector<Item> items;
  std::vector<int> coef;   // 6144 levels, -100000 where not checked
  int lfi[64];             // -1 where not checked
  int recon[3][64][64];    // -1 where not checked
};

struct Frame {
  int width, height, mi_cols, mi_rows, sb_cols, sb_rows, fixed_level, qindex, lf_level;
  int stride[3], rows[3];
  std::vector<uint8_t> src[3];
  std::vector<uint8_t> rec[3];
  std::vector<uint32_t> cand;  // per SB, 512 words
  std::vector<SbOut> out;
  // contexts
  std::vector<int> above_part, above_skip, above_mode, above_nz[3];
  int left_part[8], left_skip[8], left_mode[16], left_nz[3][16];
};

Frame frame;
uint32_t rng_state;
int tile_log2 = 0;
std::vector<int> pass_nz_log;  // plane * 4 + nz_ctx of every 64x64 block request, in order
bool smooth = false;  // gradients with rare noise, so that many blocks quantize to zero
int tile_left_px = 0;  // luma x of the current tile's first column

// ROI segments: rectangles in 8x8 units with exclusive ends, and the
// qindex of every segment. The segment of a block sets its qindex.
struct RoiRect {
  int x0, y0, x1, y1;
};
int roi_count = 0;
RoiRect roi_rect[7];
int seg_qindex[8];
int block_qindex = 0;
int seg_blocks[8];

int seg_of(int mi_row, int mi_col) {
  int seg = 0;
  for (int r = 0; r < roi_count; r++)
    if (mi_col >= roi_rect[r].x0 && mi_col < roi_rect[r].x1 && mi_row >= roi_rect[r].y0 && mi_row < roi_rect[r].y1)
      seg = r + 1;
  return seg;
}

// True when the in-frame units of the square all lie in one segment
bool one_segment(int mi_row, int mi_col, int span) {
  int first = -1;
  for (int r = mi_row; r < mi_row + span; r++)
    for (int c = mi_col; c < mi_col + span; c++) {
      if (r >= frame.mi_rows || c >= frame.mi_cols) continue;
      int seg = seg_of(r, c);
      if (first < 0) first = seg;
      if (seg != first) return false;
    }
  return true;
}

uint32_t rng() {
  rng_state = rng_state * 1103515245u + 12345u;
  return (rng_state >> 8) & 0xffffff;
}

// ============================================================================
// Item packing
// ============================================================================
void put_bits(Item &item, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    if ((value >> bit) & 1) item.word[pos / 32] |= 1u << (pos % 32);
  }
}

Item blank() {
  Item item;
  memset(&item, 0, sizeof(item));
  return item;
}

// ============================================================================
// Prediction, decoder edge rules
// ============================================================================
int round2(int value, int shift) { return (value + (1 << (shift - 1))) >> shift; }

void predict(int mode, int size, const int *above_in, int above_count, const int *left_in, int left_count,
             int corner_in, int *pred) {
  int above_mem[80];
  int left[32];
  int *above = above_mem + 1;
  bool have_above = above_count > 0;
  bool have_left = left_count > 0;
  int limit = size == 4 ? 8 : size;
  if (above_count > limit) above_count = limit;
  for (int i = 0; i < 2 * size; i++) {
    if (!have_above) above[i] = 127;
    else if (i < above_count) above[i] = above_in[i];
    else above[i] = above_in[above_count - 1];
  }
  for (int i = 0; i < size; i++) {
    if (!have_left) left[i] = 129;
    else if (i < left_count) left[i] = left_in[i];
    else left[i] = left_in[left_count - 1];
  }
  above[-1] = (have_above && have_left) ? corner_in : (have_above ? 129 : 127);
#define P(r, c) pred[(r) * size + (c)]
  switch (mode) {
    case DC: {
      int sum = 0;
      if (have_above && have_left) {
        for (int i = 0; i < size; i++) sum += above[i] + left[i];
        int shift = size == 4 ? 3 : size == 8 ? 4 : size == 16 ? 5 : 6;
        sum = (sum + size) >> shift;
      } else if (have_above || have_left) {
        for (int i = 0; i < size; i++) sum += have_above ? above[i] : left[i];
        int shift = size == 4 ? 2 : size == 8 ? 3 : size == 16 ? 4 : 5;
        sum = (sum + size / 2) >> shift;
      } else {
        sum = 128;
      }
      for (int i = 0; i < size * size; i++) pred[i] = sum;
      break;
    }
    case V:
      for (int r = 0; r < size; r++)
        for (int c = 0; c < size; c++) P(r, c) = above[c];
      break;
    case H:
      for (int r = 0; r < size; r++)
        for (int c = 0; c < size; c++) P(r, c) = left[r];
      break;
    case D45:
      for (int r = 0; r < size; r++)
        for (int c = 0; c < size; c++)
          P(r, c) = (r + c + 2 < 2 * size) ? round2(above[r + c] + 2 * above[r + c + 1] + above[r + c + 2], 2)
                                           : above[2 * size - 1];
      break;
    case D135:
      P(0, 0) = round2(left[0] + 2 * above[-1] + above[0], 2);
      for (int c = 1; c < size; c++) P(0, c) = round2(above[c - 2] + 2 * above[c - 1] + above[c], 2);
      P(1, 0) = round2(above[-1] + 2 * left[0] + left[1], 2);
      for (int r = 2; r < size; r++) P(r, 0) = round2(left[r - 2] + 2 * left[r - 1] + left[r], 2);
      for (int r = 1; r < size; r++)
        for (int c = 1; c < size; c++) P(r, c) = P(r - 1, c - 1);
      break;
    case D117:
      for (int c = 0; c < size; c++) P(0, c) = round2(above[c - 1] + above[c], 1);
      P(1, 0) = round2(left[0] + 2 * above[-1] + above[0], 2);
      for (int c = 1; c < size; c++) P(1, c) = round2(above[c - 2] + 2 * above[c - 1] + above[c], 2);
      P(2, 0) = round2(above[-1] + 2 * left[0] + left[1], 2);
      for (int r = 3; r < size; r++) P(r, 0) = round2(left[r - 3] + 2 * left[r - 2] + left[r - 1], 2);
      for (int r = 2; r < size; r++)
        for (int c = 1; c < size; c++) P(r, c) = P(r - 2, c - 1);
      break;
    case D153:
      P(0, 0) = round2(left[0] + above[-1], 1);
      for (int r = 1; r < size; r++) P(r, 0) = round2(left[r - 1] + left[r], 1);
      P(0, 1) = round2(left[0] + 2 * above[-1] + above[0], 2);
      P(1, 1) = round2(above[-1] + 2 * left[0] + left[1], 2);
      for (int r = 2; r < size; r++) P(r, 1) = round2(left[r - 2] + 2 * left[r - 1] + left[r], 2);
      for (int c = 2; c < size; c++) P(0, c) = round2(above[c - 3] + 2 * above[c - 2] + above[c - 1], 2);
      for (int r = 1; r < size; r++)
        for (int c = 2; c < size; c++) P(r, c) = P(r - 1, c - 2);
      break;
    case D207:
      P(size - 1, 0) = left[size - 1];
      for (int r = 0; r < size - 1; r++) P(r, 0) = round2(left[r] + left[r + 1], 1);
      P(size - 1, 1) = left[size - 1];
      P(size - 2, 1) = round2(left[size - 2] + 3 * left[size - 1], 2);
      for (int r = 0; r < size - 2; r++) P(r, 1) = round2(left[r] + 2 * left[r + 1] + left[r + 2], 2);
      for (int c = 2; c < size; c++) P(size - 1, c) = left[size - 1];
      for (int r = size - 2; r >= 0; r--)
        for (int c = 2; c < size; c++) P(r, c) = P(r + 1, c - 2);
      break;
    case D63:
      for (int r = 0; r < size; r++)
        for (int c = 0; c < size; c++) {
          int base = r / 2 + c;
          P(r, c) = (r & 1) ? round2(above[base] + 2 * above[base + 1] + above[base + 2], 2)
                            : round2(above[base] + above[base + 1], 1);
        }
      break;
    default:
      for (int r = 0; r < size; r++)
        for (int c = 0; c < size; c++) {
          int value = left[r] + above[c] - above[-1];
          P(r, c) = value < 0 ? 0 : value > 255 ? 255 : value;
        }
      break;
  }
#undef P
}

// ============================================================================
// Transform blocks
// ============================================================================
int tx_type_of(int mode) {
  switch (mode) {
    case V: case D117: case D63: return 1;
    case H: case D153: case D207: return 2;
    case D135: case TM: return 3;
    default: return 0;
  }
}

struct TxbResult {
  long sse;
  int eob;
  int rate;
  int levels[1024];
};

// Rate of the transform unit when every coefficient cost of the tables is 0,
// as the md_tq cases tie the unit's cost port: the signs and the extra bits
// of the CAT tokens, which are coded at fixed probabilities.
int bit_cost(int prob) { return (int)std::lround(256.0 * (8.0 - std::log2((double)prob))); }

int coef_rate_zero_costs(const int *levels, int count) {
  static const int kBase[6] = {5, 7, 11, 19, 35, 67};
  static const int kBits[6] = {1, 2, 3, 4, 5, 14};
  static const int kProbs[6][14] = {{159},
                                    {165, 145},
                                    {173, 148, 140},
                                    {176, 155, 140, 135},
                                    {180, 157, 141, 134, 130},
                                    {254, 254, 254, 252, 249, 243, 230, 196, 177, 153, 140, 133, 130, 129}};
  long rate = 0;
  for (int i = 0; i < count; i++) {
    int a = levels[i] < 0 ? -levels[i] : levels[i];
    if (a == 0) continue;
    rate += 256;
    if (a < 5) continue;
    int cat = a >= 67 ? 5 : a >= 35 ? 4 : a >= 19 ? 3 : a >= 11 ? 2 : a >= 7 ? 1 : 0;
    int value = a - kBase[cat];
    for (int b = 0; b < kBits[cat]; b++) {
      int bit = (value >> (kBits[cat] - 1 - b)) & 1;
      int p = kProbs[cat][b];
      rate += bit ? bit_cost(256 - p) : bit_cost(p);
    }
  }
  return rate > (1 << 20) - 1 ? (1 << 20) - 1 : (int)rate;
}

// Plane coordinates are frame coordinates of the plane
TxbResult run_txb(int plane, int size, int x, int y, int mode, bool above_right, int tx_type, int nz_ctx) {
  Frame &f = frame;
  int ss = plane ? 1 : 0;
  int edge_w = (8 * f.mi_cols) >> ss;
  int edge_h = (8 * f.mi_rows) >> ss;
  int sb_size = 64 >> ss;
  int stride = f.stride[plane];
  bool have_top = y > 0;
  bool have_left = x > (tile_left_px >> ss);
  (void)sb_size;
  int above[64] = {0}, left[32] = {0}, corner = 0;
  int above_count = 0, left_count = 0;
  if (have_top) {
    int need = size + (above_right ? 4 : 0);
    above_count = need < edge_w - x ? need : edge_w - x;
    for (int i = 0; i < above_count; i++) above[i] = f.rec[plane][(y - 1) * stride + x + i];
  }
  if (have_left) {
    left_count = size < edge_h - y ? size : edge_h - y;
    for (int i = 0; i < left_count; i++) left[i] = f.rec[plane][(y + i) * stride + x - 1];
  }
  if (have_top && have_left) corner = f.rec[plane][(y - 1) * stride + x - 1];
  int pred[1024];
  predict(mode, size, above, above_count, left, left_count, corner, pred);
  if (getenv("MD_REF_DEBUG")) fprintf(stderr, "REF txb p%d x%d y%d n%d mode %d nz %d\n", plane, x, y, size, mode, nz_ctx);
  TxbResult result;
  result.sse = 0;
  result.eob = 0;
  result.rate = 0;
  if (use_tq_ref) {
    for (int i = 0; i < size * size; i++)
      tq_ref_set(i, f.src[plane][(y + i / size) * stride + x + i % size], pred[i]);
    tq_ref_encode(size == 4 ? 0 : size == 8 ? 1 : size == 16 ? 2 : 3, tx_type, block_qindex);
    for (int i = 0; i < size * size; i++) {
      result.levels[i] = tq_ref_level(i);
      f.rec[plane][(y + i / size) * stride + x + i % size] = (uint8_t)tq_ref_recon(i);
    }
    result.eob = tq_ref_eob();
    result.sse = (long)tq_ref_sse();
    result.rate = coef_rate_zero_costs(result.levels, size * size);
    return result;
  }
  int shift = 1 + (block_qindex >> 6);
  for (int i = 0; i < size * size; i++) {
    int r = i / size, c = i % size;
    int source = f.src[plane][(y + r) * stride + x + c];
    int diff = source - pred[i];
    int level = diff >= 0 ? (diff >> shift) : -((-diff) >> shift);
    int magnitude = level < 0 ? -level : level;
    if (level != 0) result.rate += 128 + 16 * (magnitude < 31 ? magnitude : 31);
    int value = pred[i] + level * (1 << shift);
    value = value < 0 ? 0 : value > 255 ? 255 : value;
    f.rec[plane][(y + r) * stride + x + c] = (uint8_t)value;
    result.levels[i] = level;
    if (level != 0) result.eob = i + 1;
    result.sse += (long)(source - value) * (source - value);
  }
  result.rate += 64 + 1500 * nz_ctx;
  return result;
}

// Nonzero flags as one candidate sees them: the committed flags, then those
// of its own earlier transform blocks
struct NzView {
  std::vector<int> above[3];
  int left[3][16];
};

NzView nz_view() {
  NzView view;
  for (int plane = 0; plane < 3; plane++) {
    view.above[plane] = frame.above_nz[plane];
    memcpy(view.left[plane], frame.left_nz[plane], sizeof(view.left[plane]));
  }
  return view;
}

int nz_ctx_of(NzView &view, int plane, int size, int px, int py, int sb_row, int eob_after) {
  Frame &f = frame;
  int ss = plane ? 1 : 0;
  int x4 = px / 4, y4 = py / 4, n4 = size / 4;
  int max_x4 = (2 * f.mi_cols) >> ss, max_y4 = (2 * f.mi_rows) >> ss;
  int sb_y4 = sb_row * (16 >> ss);
  int above = 0, left = 0;
  for (int i = 0; i < n4; i++) {
    if (x4 + i < max_x4) above |= view.above[plane][x4 + i];
    if (y4 + i < max_y4) left |= view.left[plane][(y4 - sb_y4) + i];
  }
  if (eob_after >= 0)
    for (int i = 0; i < n4; i++) {
      if (x4 + i < max_x4) view.above[plane][x4 + i] = eob_after > 0;
      if (y4 + i < max_y4) view.left[plane][(y4 - sb_y4) + i] = eob_after > 0;
    }
  return above + left;
}

// ============================================================================
// Blocks
// ============================================================================
struct Region {
  int plane, x, y, w, h;
  std::vector<uint8_t> pixels;
};

Region save(int plane, int x, int y, int w, int h) {
  Region region{plane, x, y, w, h, {}};
  for (int r = 0; r < h; r++)
    for (int c = 0; c < w; c++) region.pixels.push_back(frame.rec[plane][(y + r) * frame.stride[plane] + x + c]);
  return region;
}

void restore(const Region &region) {
  int i = 0;
  for (int r = 0; r < region.h; r++)
    for (int c = 0; c < region.w; c++)
      frame.rec[region.plane][(region.y + r) * frame.stride[region.plane] + region.x + c] = region.pixels[i++];
}

int morton4(int row4, int col4) {
  int value = 0;
  for (int bit = 0; bit < 4; bit++) {
    value |= ((col4 >> bit) & 1) << (2 * bit);
    value |= ((row4 >> bit) & 1) << (2 * bit + 1);
  }
  return value;
}

struct SbCtx {
  int sb_col, sb_row, index;
  SbOut *out;
};

int cand_word(const SbCtx &sb, int addr) { return frame.cand[sb.index * 512 + addr]; }

// Final transform block: item, levels and nonzero contexts
void emit_txb(SbCtx &sb, int plane, int size, int px, int py, int tx_type, const TxbResult &res,
              std::vector<Item> &txb_items) {
  Frame &f = frame;
  int ss = plane ? 1 : 0;
  int x4 = px / 4, y4 = py / 4, n4 = size / 4;
  int max_x4 = (2 * f.mi_cols) >> ss, max_y4 = (2 * f.mi_rows) >> ss;
  int sb_x4 = sb.sb_col * (16 >> ss), sb_y4 = sb.sb_row * (16 >> ss);
  int above = 0, left = 0;
  for (int i = 0; i < n4; i++) {
    if (x4 + i < max_x4) above |= f.above_nz[plane][x4 + i];
    if (y4 + i < max_y4) left |= f.left_nz[plane][(y4 - sb_y4) + i];
  }
  for (int i = 0; i < n4; i++) {
    if (x4 + i < max_x4) f.above_nz[plane][x4 + i] = res.eob > 0;
    if (y4 + i < max_y4) f.left_nz[plane][(y4 - sb_y4) + i] = res.eob > 0;
  }
  int row4 = y4 - sb_y4, col4 = x4 - sb_x4;
  if (getenv("MD_REF_DEBUG")) fprintf(stderr, "REF final p%d x4 %d y4 %d eob %d ctx %d%d\n", plane, x4, y4, res.eob, above, left);
  Item item = blank();
  put_bits(item, 0, 2, 2);
  put_bits(item, 2, 4, row4);
  put_bits(item, 6, 4, col4);
  put_bits(item, 10, 2, plane);
  put_bits(item, 12, 2, size == 4 ? 0 : size == 8 ? 1 : size == 16 ? 2 : 3);
  put_bits(item, 14, 2, tx_type);
  put_bits(item, 16, 2, above + left);
  put_bits(item, 18, 11, res.eob);
  txb_items.push_back(item);
  int base = plane == 0 ? 0 : plane == 1 ? 4096 : 5120;
  int start = base + 16 * morton4(row4, col4);
  for (int i = 0; i < size * size; i++) sb.out->coef[start + i] = res.levels[i];
}

void code_block(SbCtx &sb, int level, bool split4, int mi_r, int mi_c) {
  Frame &f = frame;
  int size = split4 ? 8 : 64 >> level;
  int bx = sb.sb_col * 64 + mi_c * 8, by = sb.sb_row * 64 + mi_r * 8;
  int luma_tx = split4 ? 4 : (size == 64 ? 32 : size);
  int uv_tx = split4 ? 4 : (size == 64 ? 32 : size / 2);
  int span = split4 ? 1 : 8 >> level;
  int edge_w = 8 * f.mi_cols, edge_h = 8 * f.mi_rows;
  std::vector<Item> txb_items;
  bool any_nz = false;
  int ywin[4] = {0, 0, 0, 0};
  int seg = roi_count > 0 ? seg_of(by / 8, bx / 8) : 0;
  block_qindex = roi_count > 0 ? seg_qindex[seg] : f.qindex;
  seg_blocks[seg]++;

  // candidate words
  int cand_level = split4 ? 4 : level;
  static const int luma_base[5] = {340, 336, 320, 256, 0};
  static const int chroma_base[4] = {428, 424, 408, 344};
  auto cand_index = [&](int lvl, int row_px, int col_px) {
    int cell = 64 >> lvl;
    int side = 1 << lvl;
    return (row_px / cell) * side + (col_px / cell);
  };
  int sb_px_r = mi_r * 8, sb_px_c = mi_c * 8;
  int c4_of = 2 * (sb.sb_col * 8 + mi_c), r4_of = 2 * mi_r;

  // luma
  int subs = split4 ? 4 : 1;
  for (int sub = 0; sub < subs; sub++) {
    int ox = split4 ? bx + 4 * (sub & 1) : bx;
    int oy = split4 ? by + 4 * (sub >> 1) : by;
    int word;
    if (split4)
      word = cand_word(sb, luma_base[4] + cand_index(4, sb_px_r + 4 * (sub >> 1), sb_px_c + 4 * (sub & 1)));
    else
      word = cand_word(sb, luma_base[cand_level] + cand_index(cand_level, sb_px_r, sb_px_c));
    int cands[3] = {word & 15, (word >> 4) & 15, (word >> 8) & 15};
    int region_w = split4 ? 4 : size, region_h = region_w;
    int above_mode = f.above_mode[c4_of + (split4 ? (sub & 1) : 0)];
    int left_mode = f.left_mode[(r4_of + (split4 ? (sub >> 1) : 0)) & 15];
    if (split4 && (sub >> 1)) above_mode = ywin[sub - 2];
    if (split4 && (sub & 1)) left_mode = ywin[sub - 1];
    int ctx_base = 18432 + (above_mode * 10 + left_mode) * 16;
    Region saved = save(0, ox, oy, region_w, region_h);
    uint64_t best = 0;
    int best_k = 0;
    for (int k = 0; k <= 3; k++) {
      restore(saved);
      int mode = k < 3 ? cands[k] : cands[best_k];
      long sse = 0;
      int64_t rate = md_ref_cost(ctx_base + mode);
      NzView view = nz_view();
      int per_side = region_w / luma_tx;
      for (int ty = 0; ty < per_side; ty++)
        for (int tx = 0; tx < per_side; tx++) {
          int x = ox + tx * luma_tx, y = oy + ty * luma_tx;
          if (x >= edge_w || y >= edge_h) continue;
          bool above_right = split4 && !(sub & 1);
          int nz = nz_ctx_of(view, 0, luma_tx, x, y, sb.sb_row, -1);
          if (size == 64) pass_nz_log.push_back(nz);
          TxbResult res = run_txb(0, luma_tx, x, y, mode, above_right, luma_tx == 32 ? 0 : tx_type_of(mode), nz);
          nz_ctx_of(view, 0, luma_tx, x, y, sb.sb_row, res.eob);
          sse += res.sse;
          rate += res.rate;
          if (k == 3) {
            if (res.eob) any_nz = true;
            emit_txb(sb, 0, luma_tx, x, y, luma_tx == 32 ? 0 : tx_type_of(mode), res, txb_items);
          }
        }
      uint64_t cost = rd_cost(rate, sse, rdmult_of(block_qindex));
      if (k < 3 && (k == 0 || cost < best)) {
        best = cost;
        best_k = k;
      }
    }
    ywin[sub] = cands[best_k];
  }
  if (!split4) ywin[1] = ywin[2] = ywin[3] = ywin[0];

  // chroma
  int uv_level = split4 ? 3 : level;
  int word = cand_word(sb, chroma_base[uv_level] + cand_index(uv_level, sb_px_r, sb_px_c));
  int uvc[3] = {word & 15, (word >> 4) & 15, (word >> 8) & 15};
  int cx = bx / 2, cy = by / 2;
  Region saved_u = save(1, cx, cy, uv_tx, uv_tx), saved_v = save(2, cx, cy, uv_tx, uv_tx);
  uint64_t best = 0;
  int best_k = 0;
  for (int k = 0; k <= 3; k++) {
    restore(saved_u);
    restore(saved_v);
    int mode = k < 3 ? uvc[k] : uvc[best_k];
    long sse = 0;
    int64_t rate = md_ref_cost(20032 + ywin[split4 ? 3 : 0] * 16 + mode);
    NzView view = nz_view();
    for (int plane = 1; plane <= 2; plane++) {
      int nz = nz_ctx_of(view, plane, uv_tx, cx, cy, sb.sb_row, -1);
      if (size == 64) pass_nz_log.push_back(plane * 4 + nz);
      TxbResult res = run_txb(plane, uv_tx, cx, cy, mode, false, 0, nz);
      sse += res.sse;
      rate += res.rate;
      if (k == 3) {
        if (res.eob) any_nz = true;
        emit_txb(sb, plane, uv_tx, cx, cy, 0, res, txb_items);
      }
    }
    uint64_t cost = rd_cost(rate, sse, rdmult_of(block_qindex));
    if (k < 3 && (k == 0 || cost < best)) {
      best = cost;
      best_k = k;
    }
  }
  int uvwin = uvc[best_k];

  // block item
  int c8 = sb.sb_col * 8 + mi_c, r8 = mi_r;
  int c4 = 2 * c8, r4 = 2 * mi_r;
  Item item = blank();
  int bsize = split4 ? 0 : level == 0 ? 12 : level == 1 ? 9 : level == 2 ? 6 : 3;
  put_bits(item, 0, 2, 1);
  put_bits(item, 2, 3, mi_r);
  put_bits(item, 5, 3, mi_c);
  put_bits(item, 8, 4, bsize);
  put_bits(item, 12, 1, any_nz ? 0 : 1);
  put_bits(item, 13, 2, f.above_skip[c8] + f.left_skip[r8]);
  put_bits(item, 15, 2, luma_tx == 4 ? 0 : luma_tx == 8 ? 1 : luma_tx == 16 ? 2 : 3);
  put_bits(item, 17, 4, uvwin);
  for (int i = 0; i < 4; i++) put_bits(item, 21 + 4 * i, 4, ywin[i]);
  put_bits(item, 69, 3, seg);
  int above_modes[4] = {f.above_mode[c4], 0, 0, 0}, left_modes[4] = {f.left_mode[r4], 0, 0, 0};
  if (split4) {
    above_modes[1] = f.above_mode[c4 + 1];
    left_modes[1] = ywin[0];
    above_modes[2] = ywin[0];
    left_modes[2] = f.left_mode[r4 + 1];
    above_modes[3] = ywin[1];
    left_modes[3] = ywin[2];
  }
  for (int i = 0; i < 4; i++) {
    put_bits(item, 37 + 4 * i, 4, above_modes[i]);
    put_bits(item, 53 + 4 * i, 4, left_modes[i]);
  }
  sb.out->items.push_back(item);
  if (any_nz)
    for (auto &t : txb_items) sb.out->items.push_back(t);

  // contexts
  static const int part_value[5] = {0x0, 0x8, 0xC, 0xE, 0xF};
  for (int i = 0; i < span; i++) {
    f.above_part[c8 + i] = part_value[split4 ? 4 : level];
    f.left_part[(mi_r + i) & 7] = part_value[split4 ? 4 : level];
    f.above_skip[c8 + i] = any_nz ? 0 : 1;
    f.left_skip[(mi_r + i) & 7] = any_nz ? 0 : 1;
  }
  for (int i = 0; i < 2 * span; i++) {
    f.above_mode[c4 + i] = split4 ? ((i & 1) ? ywin[3] : ywin[2]) : ywin[0];
    f.left_mode[(r4 + i) & 15] = split4 ? ((i & 1) ? ywin[3] : ywin[1]) : ywin[0];
  }
  // filter information
  for (int r = mi_r; r < mi_r + span && r < 8; r++)
    for (int c = mi_c; c < mi_c + span && c < 8; c++) {
      int mi_row = sb.sb_row * 8 + r, mi_col = sb.sb_col * 8 + c;
      if (mi_row < f.mi_rows && mi_col < f.mi_cols)
        sb.out->lfi[r * 8 + c] = (f.lf_level << 7) |
                                 ((luma_tx == 4 ? 0 : luma_tx == 8 ? 1 : luma_tx == 16 ? 2 : 3) << 4) | bsize;
    }
  (void)r8;
}

void walk(SbCtx &sb, int level, int mi_r, int mi_c) {
  Frame &f = frame;
  int mi_row = sb.sb_row * 8 + mi_r, mi_col = sb.sb_col * 8 + mi_c;
  if (mi_row >= f.mi_rows || mi_col >= f.mi_cols) return;
  int span = 8 >> level, hbs = span / 2;
  bool has_rows = mi_row + hbs < f.mi_rows, has_cols = mi_col + hbs < f.mi_cols;
  bool none = level >= f.fixed_level && has_rows && has_cols && one_segment(mi_row, mi_col, span);
  int above = (f.above_part[mi_col] >> (3 - level)) & 1;
  int left = (f.left_part[mi_r & 7] >> (3 - level)) & 1;
  Item item = blank();
  put_bits(item, 0, 2, 0);
  put_bits(item, 2, 3, mi_r);
  put_bits(item, 5, 3, mi_c);
  put_bits(item, 8, 2, level);
  put_bits(item, 10, 2, none ? 0 : 3);
  put_bits(item, 12, 2, has_rows && has_cols ? 0 : has_cols ? 1 : has_rows ? 2 : 3);
  put_bits(item, 14, 4, level * 4 + above + 2 * left);
  sb.out->items.push_back(item);
  if (none) {
    code_block(sb, level, false, mi_r, mi_c);
  } else if (level == 3) {
    code_block(sb, 3, true, mi_r, mi_c);
  } else {
    int half = span / 2;
    walk(sb, level + 1, mi_r, mi_c);
    walk(sb, level + 1, mi_r, mi_c + half);
    walk(sb, level + 1, mi_r + half, mi_c);
    walk(sb, level + 1, mi_r + half, mi_c + half);
  }
}

}  // namespace

// ============================================================================
// DPI entry points
// ============================================================================
extern "C" void md_ref_tiles(int log2) { tile_log2 = log2; }
extern "C" void md_ref_roi(int index, int x0, int y0, int x1, int y1) {
  roi_rect[index] = {x0, y0, x1, y1};
  if (index + 1 > roi_count) roi_count = index + 1;
}
extern "C" void md_ref_seg_qindex(int seg, int qindex) { seg_qindex[seg] = qindex; }
extern "C" int md_ref_seg_blocks(int seg) { return seg_blocks[seg]; }
extern "C" void md_ref_smooth(int on) { smooth = on != 0; }
extern "C" int md_ref_pass_nz_count() { return (int)pass_nz_log.size(); }
extern "C" int md_ref_pass_nz(int index) { return pass_nz_log[index]; }

// Made-up cost table, the same for the testbench's table model
extern "C" int md_ref_cost(int addr) {
  uint32_t value = (uint32_t)addr * 2654435761u;
  value ^= value >> 15;
  value *= 2246822519u;
  value ^= value >> 13;
  return (int)(16 + value % 3000);
}

extern "C" int md_ref_setup(int width, int height, int fixed_level, int qindex, int lf_level, int seed, int corner,
                            int real_tq) {
  Frame &f = frame;
  use_tq_ref = real_tq != 0;
  if (use_tq_ref && !tq_ref_encode) {
    fprintf(stderr, "md_ref: the transform reference is not linked\n");
    return -1;
  }
  rng_state = (uint32_t)seed * 2654435761u + 1;
  f.width = width;
  f.height = height;
  f.mi_cols = (width + 7) / 8;
  f.mi_rows = (height + 7) / 8;
  f.sb_cols = (f.mi_cols + 7) / 8;
  f.sb_rows = (f.mi_rows + 7) / 8;
  f.fixed_level = fixed_level;
  f.qindex = qindex;
  f.lf_level = lf_level;
  for (int plane = 0; plane < 3; plane++) {
    int ss = plane ? 1 : 0;
    f.stride[plane] = (f.sb_cols * 64 >> ss) + 64;
    f.rows[plane] = f.sb_rows * 64 >> ss;
    f.src[plane].assign(f.stride[plane] * f.rows[plane], 0);
    f.rec[plane].assign(f.stride[plane] * f.rows[plane], 0);
    int pw = (width + ss) >> ss, ph = (height + ss) >> ss;
    // smooth gradient with texture, then edge replication past the frame
    int gx = rng() % 5 - 2, gy = rng() % 5 - 2, base = 60 + rng() % 120;
    for (int y = 0; y < f.rows[plane]; y++)
      for (int x = 0; x < f.stride[plane]; x++) {
        int sx = x < pw ? x : pw - 1, sy = y < ph ? y : ph - 1;
        int value = base + gx * sx + gy * sy;
        if (!smooth) value += (int)((sx * 7 + sy * 13 + plane * 5) % 23) - 11;
        if (((sx / 8) + (sy / 8)) % (smooth ? 17 : 5) == 0) value += (int)(rng() % 60) - 30;
        f.src[plane][y * f.stride[plane] + x] = (uint8_t)(value < 0 ? 0 : value > 255 ? 255 : value);
      }
    // replicate the last column and row exactly
    for (int y = 0; y < f.rows[plane]; y++)
      for (int x = 0; x < f.stride[plane]; x++) {
        int sx = x < pw ? x : pw - 1, sy = y < ph ? y : ph - 1;
        f.src[plane][y * f.stride[plane] + x] = f.src[plane][sy * f.stride[plane] + sx];
      }
  }
  int sbs = f.sb_cols * f.sb_rows;
  f.cand.assign(sbs * 512, 0);
  for (int sb = 0; sb < sbs; sb++)
    for (int addr = 0; addr < 432; addr++) {
      int modes[3] = {(int)(rng() % 10), (int)(rng() % 10), (int)(rng() % 10)};
      f.cand[sb * 512 + addr] = modes[0] | (modes[1] << 4) | (modes[2] << 8) | ((int)(rng() % 4096) << 12);
    }
  if (corner) {
    // Top-left blocks of every SB try only modes that read the above-left pixel
    static const int corner_modes[4] = {TM, D135, D117, D153};
    static const int top_left[9] = {340, 336, 320, 256, 0, 428, 424, 408, 344};
    for (int sb = 0; sb < sbs; sb++)
      for (int i = 0; i < 9; i++) {
        int mode = corner_modes[(sb + i) % 4];
        f.cand[sb * 512 + top_left[i]] = mode | (mode << 4) | (mode << 8);
      }
  }
  f.out.assign(sbs, SbOut());
  pass_nz_log.clear();
  f.above_part.assign(f.sb_cols * 8, 0);
  f.above_skip.assign(f.sb_cols * 8, 0);
  f.above_mode.assign(f.sb_cols * 16, DC);
  for (int plane = 0; plane < 3; plane++) f.above_nz[plane].assign(f.sb_cols * 16, 0);
  for (int sb_row = 0; sb_row < f.sb_rows; sb_row++) {
    for (int sb_col = 0; sb_col < f.sb_cols; sb_col++) {
      int index = sb_row * f.sb_cols + sb_col;
      SbOut &out = f.out[index];
      out.coef.assign(6144, -100000);
      for (int i = 0; i < 64; i++) out.lfi[i] = -1;
      bool tile_start = false;
      for (int t = 0; t < (1 << tile_log2); t++)
        if (((t * f.sb_cols) >> tile_log2) == sb_col) tile_start = true;
      if (tile_start) tile_left_px = sb_col * 64;
      if (tile_start) {
        memset(f.left_part, 0, sizeof(f.left_part));
        memset(f.left_skip, 0, sizeof(f.left_skip));
        for (int i = 0; i < 16; i++) f.left_mode[i] = DC;
        memset(f.left_nz, 0, sizeof(f.left_nz));
      }
      SbCtx sb{sb_col, sb_row, index, &out};
      walk(sb, 0, 0, 0);
      Item end = blank();
      put_bits(end, 0, 2, 3);
      out.items.push_back(end);
      for (int plane = 0; plane < 3; plane++) {
        int ss = plane ? 1 : 0, size = 64 >> ss;
        int edge_w = (8 * f.mi_cols) >> ss, edge_h = (8 * f.mi_rows) >> ss;
        for (int r = 0; r < size; r++)
          for (int c = 0; c < size; c++) {
            int x = sb_col * size + c, y = sb_row * size + r;
            out.recon[plane][r][c] = (x < edge_w && y < edge_h) ? f.rec[plane][y * f.stride[plane] + x] : -1;
          }
      }
    }
  }
  return sbs;
}

extern "C" int md_ref_src(int sb, int word, int part) {
  Frame &f = frame;
  int sb_col = sb % f.sb_cols, sb_row = sb / f.sb_cols;
  uint32_t value = 0;
  for (int byte = 0; byte < 4; byte++) {
    int lane = part * 4 + byte;
    int pixel;
    if (word < 256) {
      int r = word / 4, c = (word % 4) * 16 + lane;
      pixel = f.src[0][(sb_row * 64 + r) * f.stride[0] + sb_col * 64 + c];
    } else {
      int w = word - 256, r = w / 4, c = (w % 4) * 8 + lane / 2;
      int plane = 1 + (lane & 1);
      pixel = f.src[plane][(sb_row * 32 + r) * f.stride[plane] + sb_col * 32 + c];
    }
    value |= (uint32_t)pixel << (8 * byte);
  }
  return (int)value;
}

extern "C" int md_ref_cand(int sb, int addr) { return (int)frame.cand[sb * 512 + (addr & 511)]; }
extern "C" int md_ref_item_count(int sb) { return (int)frame.out[sb].items.size(); }
extern "C" int md_ref_item(int sb, int index, int part) { return (int)frame.out[sb].items[index].word[part]; }
extern "C" int md_ref_coef(int sb, int index) { return frame.out[sb].coef[index]; }
extern "C" int md_ref_lfi(int sb, int index) { return frame.out[sb].lfi[index]; }
extern "C" int md_ref_recon(int sb, int plane, int row, int col) { return frame.out[sb].recon[plane][row][col]; }
