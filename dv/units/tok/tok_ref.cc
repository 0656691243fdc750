// =============================================================================
// tok_ref.cc : reference tokenizer and random superblock contents
// =============================================================================

#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <random>
#include <vector>

#include "svdpi.h"
#include "tok_scan_tables.h"

namespace {

// -----------------------------------------------------------------------------
// Syntax element kinds and constants
// -----------------------------------------------------------------------------
enum { KIND_PART = 0, KIND_BLOCK = 1, KIND_TXB = 2, KIND_SB_END = 3 };
enum {
  SYM_PAD = 0, SYM_PARTITION = 1, SYM_SKIP = 2, SYM_KF_Y_MODE = 3, SYM_UV_MODE = 4,
  SYM_SEG_ID = 5, SYM_COEF = 6, SYM_EOB = 7, SYM_TILE_END = 8, SYM_Y_MODE = 9,
  SYM_INTRA_INTER = 10, SYM_REF_FRAME = 11, SYM_INTER_MODE = 12, SYM_MV = 13
};
enum { REF_LAST = 1, REF_ALTREF = 3 };
enum { NEWMV = 3 };
enum { BLOCK_4X4 = 0, BLOCK_4X8 = 1, BLOCK_8X4 = 2 };
constexpr int kCountWords = 1024;
constexpr int kCoefWords = 192;

struct Item {
  uint32_t word[4];
};

struct Superblock {
  std::vector<Item> items;
  int16_t coef[kCoefWords * 32];
};

struct Frame {
  int sb_cols = 0;
  int sb_rows = 0;
  int tile_log2 = 0;
  int seg_enable = 0;
  int inter = 0;
  std::vector<Superblock> sbs;
  std::vector<std::vector<uint32_t>> tile_recs;  // beats flattened, four a beat
  uint32_t counts[kCountWords][5];
};

Frame frame;
std::mt19937 rng;

// Inter stimulus seen over all frames: references, modes, joints, and
// class by sign by component of the vector differences
struct InterCover {
  bool ref[4] = {};
  bool mode[4] = {};
  bool joint[4] = {};
  bool component[2][11][2] = {};
};
InterCover cover;
int class_cursor[2] = {};

int rand_range(int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

void put_bits(Item &item, int low, int width, uint32_t value) {
  for (int bit = 0; bit < width; bit++) {
    int pos = low + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1u) item.word[pos / 32] |= mask;
    else item.word[pos / 32] &= ~mask;
  }
}

uint32_t get_bits(const Item &item, int low, int width) {
  uint32_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = low + bit;
    value |= ((item.word[pos / 32] >> (pos % 32)) & 1u) << bit;
  }
  return value;
}

// -----------------------------------------------------------------------------
// Random superblock contents
// -----------------------------------------------------------------------------
int random_level() {
  int pick = rand_range(0, 99);
  int magnitude;
  if (pick < 40) magnitude = 0;
  else if (pick < 65) magnitude = 1;
  else if (pick < 75) magnitude = 2;
  else if (pick < 85) magnitude = rand_range(3, 10);
  else if (pick < 95) magnitude = rand_range(11, 70);
  else magnitude = rand_range(71, 3000);
  return rand_range(0, 1) ? -magnitude : magnitude;
}

const int *scan_table(int tx_size, int tx_type) {
  int sel = 0;
  if (tx_size != 3) {
    if (tx_type == 1) sel = 1;       // row scan
    else if (tx_type == 2) sel = 2;  // column scan
  }
  static const int *const tables[4][3] = {
      {scan_4x4_default, scan_4x4_row, scan_4x4_col},
      {scan_8x8_default, scan_8x8_row, scan_8x8_col},
      {scan_16x16_default, scan_16x16_row, scan_16x16_col},
      {scan_32x32_default, scan_32x32_default, scan_32x32_default}};
  return tables[tx_size][sel];
}

// Transform blocks are stored whole, in raster order, from 16 times the
// Morton index (row bit above column bit) of their first 4x4 unit.
int coef_offset(int plane, int row4, int col4, int rc) {
  int base = plane == 0 ? 0 : (plane == 1 ? 4096 : 5120);
  int morton = 0;
  for (int bit = 0; bit < 4; bit++) {
    morton |= ((col4 >> bit) & 1) << (2 * bit);
    morton |= ((row4 >> bit) & 1) << (2 * bit + 1);
  }
  return base + 16 * morton + rc;
}

void add_txb(Superblock &sb) {
  Item item = {};
  int plane = rand_range(0, 3) == 0 ? rand_range(1, 2) : 0;
  int tx_size = rand_range(0, plane == 0 ? 3 : 2);
  int side = 4 << tx_size;
  int units = (plane == 0 ? 64 : 32) / 4;
  int step = side / 4;
  int row4 = rand_range(0, units / step - 1) * step;
  int col4 = rand_range(0, units / step - 1) * step;
  int tx_type = rand_range(0, 3);
  int size = side * side;
  int eob;
  int pick = rand_range(0, 9);
  if (pick == 0) eob = 0;
  else if (pick == 1) eob = size;
  else if (pick < 6) eob = rand_range(1, size < 24 ? size : 24);
  else eob = rand_range(1, size);

  const int *scan = scan_table(tx_size, tx_type);
  for (int pos = 0; pos < size; pos++) {
    int rc = scan[pos];
    int level = 0;
    if (pos < eob) {
      level = random_level();
      if (pos == eob - 1 && level == 0) level = rand_range(0, 1) ? 1 : -3;
    }
    sb.coef[coef_offset(plane, row4, col4, rc)] = int16_t(level);
  }

  put_bits(item, 0, 2, KIND_TXB);
  put_bits(item, 2, 4, row4);
  put_bits(item, 6, 4, col4);
  put_bits(item, 10, 2, plane);
  put_bits(item, 12, 2, tx_size);
  put_bits(item, 14, 2, tx_type);
  put_bits(item, 16, 2, rand_range(0, 2));
  put_bits(item, 18, 11, eob);
  sb.items.push_back(item);
}

// A vector difference component, even, in eighth pels. The class of each
// component walks through 0 to 9 and the sign flips every ten, so that twenty
// components reach every pair. The item holds 14 bits, so class 9 stays below
// 8192 when positive.
int random_component(int comp) {
  int mv_class = class_cursor[comp] % 10;
  bool negative = (class_cursor[comp] / 10) % 2;
  class_cursor[comp]++;
  int integer = rand_range(0, mv_class == 0 ? 1 : (1 << mv_class) - 1);
  int fraction = rand_range(0, 3);
  int base = mv_class == 0 ? 0 : 8 << mv_class;
  int magnitude = base + ((integer << 3) | (fraction << 1) | 1) + 1;
  if (!negative && magnitude > 8191) magnitude -= 2;
  return negative ? -magnitude : magnitude;
}

// Half the blocks of 8x8 and larger become inter blocks, with no modes coded
void add_inter_fields(Item &block) {
  if (rand_range(0, 2) == 0) return;
  int ref = rand_range(1, 3);
  int pick = rand_range(0, 5);
  int mode = pick < 3 ? NEWMV : pick - 3;
  put_bits(block, 17, 4, 0);
  put_bits(block, 21, 48, 0);
  put_bits(block, 72, 2, ref);
  int row = 0;
  int col = 0;
  if (mode == NEWMV) {
    int joint = rand_range(0, 3);
    if (joint & 2) row = random_component(0);
    if (joint & 1) col = random_component(1);
  }
  put_bits(block, 74, 14, uint32_t(col) & 0x3fff);
  put_bits(block, 88, 14, uint32_t(row) & 0x3fff);
  put_bits(block, 104, 2, mode);
  put_bits(block, 106, 3, rand_range(0, 6));
  put_bits(block, 109, 3, rand_range(0, 4));
  put_bits(block, 112, 3, rand_range(0, 4));
}

void add_block(Superblock &sb) {
  Item part = {};
  put_bits(part, 0, 2, KIND_PART);
  put_bits(part, 2, 3, rand_range(0, 7));
  put_bits(part, 5, 3, rand_range(0, 7));
  put_bits(part, 8, 2, rand_range(0, 3));
  put_bits(part, 10, 2, rand_range(0, 3));
  put_bits(part, 12, 2, rand_range(0, 3));
  put_bits(part, 14, 4, rand_range(0, 15));
  sb.items.push_back(part);

  Item block = {};
  int bsize = rand_range(0, 3) == 0 ? rand_range(0, 2) : rand_range(3, 12);
  int skip = rand_range(0, 4) == 0;
  put_bits(block, 0, 2, KIND_BLOCK);
  put_bits(block, 2, 3, rand_range(0, 3) == 0 ? 0 : rand_range(0, 7));
  put_bits(block, 5, 3, rand_range(0, 3) == 0 ? 0 : rand_range(0, 7));
  put_bits(block, 8, 4, bsize);
  put_bits(block, 12, 1, skip);
  put_bits(block, 13, 2, rand_range(0, 2));
  put_bits(block, 15, 2, rand_range(0, 3));
  put_bits(block, 17, 4, rand_range(0, 9));
  for (int sub = 0; sub < 4; sub++) {
    put_bits(block, 21 + 4 * sub, 4, rand_range(0, 9));
    put_bits(block, 37 + 4 * sub, 4, rand_range(0, 9));
    put_bits(block, 53 + 4 * sub, 4, rand_range(0, 9));
  }
  put_bits(block, 69, 3, rand_range(0, 7));
  put_bits(block, 72, 2, rand_range(0, 4) == 0 ? rand_range(1, 3) : 0);
  put_bits(block, 102, 1, rand_range(0, 2) == 0);
  put_bits(block, 103, 1, rand_range(0, 2) == 0);
  if (frame.inter && bsize > BLOCK_8X4) add_inter_fields(block);
  sb.items.push_back(block);

  if (!skip) {
    int count = rand_range(1, 5);
    for (int txb = 0; txb < count; txb++) add_txb(sb);
  }
}

// -----------------------------------------------------------------------------
// Reference tokenization
// -----------------------------------------------------------------------------
int energy(int level) {
  if (level <= 2) return level;
  if (level <= 4) return 3;
  if (level <= 10) return 4;
  return 5;
}

int band(int tx_size, int pos) {
  static const int band_4x4[16] = {0, 1, 1, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 5, 5, 5};
  if (tx_size == 0) return band_4x4[pos];
  if (pos == 0) return 0;
  if (pos <= 2) return 1;
  if (pos <= 5) return 2;
  if (pos <= 9) return 3;
  if (pos <= 20) return 4;
  return 5;
}

uint32_t record(int kind, int ctx, int value) {
  return uint32_t(kind) | (uint32_t(ctx) << 4) | (uint32_t(value) << 16);
}

void count(int word, int field) { frame.counts[word][field]++; }

int sign_extend14(uint32_t value) { return (value & 0x2000) ? int(value) - 0x4000 : int(value); }

// A component split as the tokenizer document gives it, and its counts
void tokenize_component(int comp, int value, std::vector<uint32_t> &out) {
  out.push_back(record(SYM_MV, 1 + comp, uint32_t(value) & 0xffff));
  int negative = value < 0;
  int z = (negative ? -value : value) - 1;
  int mv_class = 0;
  if (z >= 16) {
    int top = 0;
    while ((z >> (top + 1)) != 0) top++;
    mv_class = top - 3;
  }
  int offset = mv_class == 0 ? z : z - (1 << (mv_class + 3));
  int integer = offset >> 3;
  int fraction = (offset >> 1) & 3;
  int base = 647 + 13 * comp;
  count(base, negative);
  count(base + 1 + mv_class / 5, mv_class % 5);
  if (mv_class == 0) {
    count(base + 4, integer);
    count(base + 10 + integer, fraction);
  } else {
    for (int bit = 0; bit < mv_class; bit++) {
      count(base + 5 + bit / 2, 2 * (bit % 2) + ((integer >> bit) & 1));
    }
    count(base + 12, fraction);
  }
  cover.component[comp][mv_class][negative] = true;
}

void tokenize_inter(const Item &item, int ref, std::vector<uint32_t> &out) {
  int p1 = get_bits(item, 109, 3);
  int p2 = get_bits(item, 112, 3);
  int mode = get_bits(item, 104, 2);
  int mode_ctx = get_bits(item, 106, 3);
  out.push_back(record(SYM_REF_FRAME, p1 | (p2 << 3), ref));
  count(629 + 2 * p1, ref != REF_LAST);
  if (ref != REF_LAST) count(630 + 2 * p2, ref == REF_ALTREF);
  out.push_back(record(SYM_INTER_MODE, mode_ctx, mode));
  count(639 + mode_ctx, mode);
  cover.ref[ref] = true;
  cover.mode[mode] = true;
  if (mode != NEWMV) return;
  int row = sign_extend14(get_bits(item, 88, 14));
  int col = sign_extend14(get_bits(item, 74, 14));
  int joint = 2 * (row != 0) + (col != 0);
  out.push_back(record(SYM_MV, 0, joint));
  count(646, joint);
  cover.joint[joint] = true;
  if (row != 0) tokenize_component(0, row, out);
  if (col != 0) tokenize_component(1, col, out);
}

void tokenize_txb(const Superblock &sb, const Item &item, int ref, std::vector<uint32_t> &out) {
  int row4 = get_bits(item, 2, 4);
  int col4 = get_bits(item, 6, 4);
  int plane = get_bits(item, 10, 2);
  int tx_size = get_bits(item, 12, 2);
  int tx_type = get_bits(item, 14, 2);
  int nz_ctx = get_bits(item, 16, 2);
  int eob = get_bits(item, 18, 11);
  int side = 4 << tx_size;
  int size = side * side;
  const int *scan = scan_table(tx_size, tx_type);
  bool row_scan = tx_size != 3 && tx_type == 1;
  bool col_scan = tx_size != 3 && tx_type == 2;
  std::vector<int> cache(size, 0);
  bool previous_zero = false;

  for (int pos = 0; pos <= eob && pos < size; pos++) {
    int rc = scan[pos];
    int row = rc / side;
    int col = rc % side;
    int ctx;
    if (pos == 0) {
      ctx = nz_ctx;
    } else {
      int above = (row - 1) * side + col;
      int left = row * side + col - 1;
      int first, second;
      if (row > 0 && col > 0) {
        if (row_scan) first = second = left;
        else if (col_scan) first = second = above;
        else { first = above; second = left; }
      } else if (row > 0) {
        first = second = above;
      } else {
        first = second = left;
      }
      ctx = (1 + cache[first] + cache[second]) >> 1;
    }
    int index = ((((tx_size * 2 + (plane != 0)) * 2 + ref) * 6 + band(tx_size, pos)) * 6) + ctx;
    if (pos == eob) {
      out.push_back(record(SYM_EOB, index, 0));
      count(index, 3);
      count(index, 4);
      break;
    }
    int level = sb.coef[coef_offset(plane, row4, col4, rc)];
    int magnitude = level < 0 ? -level : level;
    bool skip_eob = pos > 0 && previous_zero;
    out.push_back(record(SYM_COEF, index | (skip_eob << 10) | ((level < 0) << 11), magnitude));
    count(index, magnitude > 2 ? 2 : magnitude);
    if (!skip_eob) count(index, 4);
    cache[rc] = energy(magnitude);
    previous_zero = magnitude == 0;
  }
}

// Size group of the y mode probabilities in an inter frame
int size_group(int bsize) {
  if (bsize <= BLOCK_8X4) return 0;
  if (bsize <= 5) return 1;   // 8x8, 8x16, 16x8
  if (bsize <= 8) return 2;   // 16x16, 16x32, 32x16
  return 3;
}

// intra_inter context: a and l are the neighbours' intra flags, counted only
// where the neighbour is available
int intra_inter_ctx(bool have_above, bool have_left, int above_intra, int left_intra) {
  if (have_above && have_left) {
    int sum = above_intra + left_intra;
    return sum == 2 ? 3 : sum;
  }
  if (have_above) return 2 * above_intra;
  if (have_left) return 2 * left_intra;
  return 0;
}

void tokenize_sb(const Superblock &sb, int sb_row, bool tile_first, bool tile_last, bool tile_end,
                 std::vector<uint32_t> &out) {
  int ref = 0;
  for (const Item &item : sb.items) {
    int kind = get_bits(item, 0, 2);
    if (kind == KIND_PART) {
      int partition = get_bits(item, 10, 2);
      int code = get_bits(item, 12, 2);
      int ctx = get_bits(item, 14, 4);
      if (code != 3) out.push_back(record(SYM_PARTITION, ctx | (code << 4), partition));
      count(579 + ctx, partition);
    } else if (kind == KIND_BLOCK) {
      int bsize = get_bits(item, 8, 4);
      int skip = get_bits(item, 12, 1);
      int skip_ctx = get_bits(item, 13, 2);
      int uv_mode = get_bits(item, 17, 4);
      int seg_id = get_bits(item, 69, 3);
      int mi_row = get_bits(item, 2, 3);
      int mi_col = get_bits(item, 5, 3);
      int ref_frame = get_bits(item, 72, 2);
      ref = ref_frame != 0;
      if (frame.seg_enable) {
        out.push_back(record(SYM_SEG_ID, 0, seg_id));
        count(623 + seg_id / 5, seg_id % 5);
      }
      out.push_back(record(SYM_SKIP, skip_ctx, skip));
      count(576 + skip_ctx, skip);
      if (frame.inter) {
        bool have_above = sb_row > 0 || mi_row > 0;
        bool have_left = !tile_first || mi_col > 0;
        int ctx = intra_inter_ctx(have_above, have_left, !get_bits(item, 102, 1),
                                  !get_bits(item, 103, 1));
        out.push_back(record(SYM_INTRA_INTER, ctx, ref));
        count(625 + ctx, ref);
        if (ref) {
          tokenize_inter(item, ref_frame, out);
          continue;
        }
      }
      std::vector<int> subs;
      if (bsize == BLOCK_4X4) subs = {0, 1, 2, 3};
      else if (bsize == BLOCK_4X8) subs = {0, 1};
      else if (bsize == BLOCK_8X4) subs = {0, 2};
      else subs = {0};
      for (int sub : subs) {
        int mode = get_bits(item, 21 + 4 * sub, 4);
        int above = get_bits(item, 37 + 4 * sub, 4);
        int left = get_bits(item, 53 + 4 * sub, 4);
        if (frame.inter) {
          int group = size_group(bsize);
          out.push_back(record(SYM_Y_MODE, group, mode));
          count(595 + group * 2 + mode / 5, mode % 5);
        } else {
          out.push_back(record(SYM_KF_Y_MODE, above * 10 + left, mode));
        }
      }
      int y_mode = get_bits(item, 21 + 4 * (bsize <= BLOCK_8X4 ? 3 : 0), 4);
      out.push_back(record(SYM_UV_MODE, y_mode, uv_mode));
      count(603 + y_mode * 2 + uv_mode / 5, uv_mode % 5);
    } else if (kind == KIND_TXB) {
      tokenize_txb(sb, item, ref, out);
    } else {
      if (tile_end) out.push_back(record(SYM_TILE_END, 0, 0));
      if (tile_last) {
        while (out.size() % 4) out.push_back(record(SYM_PAD, 0, 0));
      }
      return;
    }
  }
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI entry points
// -----------------------------------------------------------------------------
extern "C" int tok_ref_frame(int seed, int sb_cols, int sb_rows, int tile_log2, int seg_enable,
                             int inter, int max_blocks) {
  rng.seed(uint32_t(seed));
  frame = Frame();
  frame.sb_cols = sb_cols;
  frame.sb_rows = sb_rows;
  frame.tile_log2 = tile_log2;
  frame.seg_enable = seg_enable;
  frame.inter = inter;
  std::memset(frame.counts, 0, sizeof(frame.counts));
  int tiles = 1 << tile_log2;
  frame.tile_recs.assign(8, {});

  for (int row = 0; row < sb_rows; row++) {
    for (int col = 0; col < sb_cols; col++) {
      Superblock sb;
      std::memset(sb.coef, 0, sizeof(sb.coef));
      int blocks = rand_range(1, max_blocks);
      for (int block = 0; block < blocks; block++) add_block(sb);
      Item end = {};
      put_bits(end, 0, 2, KIND_SB_END);
      sb.items.push_back(end);
      frame.sbs.push_back(sb);

      int tile = 0;
      for (int t = 1; t < tiles; t++) {
        if (col >= (t * sb_cols) >> tile_log2) tile = t;
      }
      int tile_start_col = (tile * sb_cols) >> tile_log2;
      int tile_end_col = ((tile + 1) * sb_cols) >> tile_log2;
      bool tile_last = col + 1 == tile_end_col;
      bool tile_end = tile_last && row == sb_rows - 1;
      tokenize_sb(frame.sbs.back(), row, col == tile_start_col, tile_last, tile_end,
                  frame.tile_recs[tile]);
    }
  }
  return int(frame.sbs.size());
}

extern "C" int tok_ref_item_count(int sb) { return int(frame.sbs[sb].items.size()); }

extern "C" void tok_ref_item(int sb, int index, svBitVecVal *item) {
  for (int word = 0; word < 4; word++) item[word] = frame.sbs[sb].items[index].word[word];
}

extern "C" void tok_ref_coef_word(int sb, int word, svBitVecVal *data) {
  for (int lane = 0; lane < 32; lane += 2) {
    uint32_t low = uint16_t(frame.sbs[sb].coef[word * 32 + lane]);
    uint32_t high = uint16_t(frame.sbs[sb].coef[word * 32 + lane + 1]);
    data[lane / 2] = low | (high << 16);
  }
}

extern "C" int tok_ref_beats(int tile) { return int(frame.tile_recs[tile].size() / 4); }

extern "C" int tok_ref_rec(int tile, int index) { return int(frame.tile_recs[tile][index]); }

extern "C" int tok_ref_count(int word, int field) { return int(frame.counts[word][field]); }

// Pairs of the inter stimulus not yet seen: references, modes, joints and
// class 0 to 9 by sign by component
extern "C" int tok_ref_inter_missing() {
  int missing = 0;
  for (int ref = 1; ref < 4; ref++) missing += !cover.ref[ref];
  for (int value = 0; value < 4; value++) missing += !cover.mode[value] + !cover.joint[value];
  for (int comp = 0; comp < 2; comp++) {
    for (int mv_class = 0; mv_class < 10; mv_class++) {
      for (int sign = 0; sign < 2; sign++) missing += !cover.component[comp][mv_class][sign];
    }
  }
  return missing;
}
