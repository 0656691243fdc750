// =============================================================================
// me_ref.cc : motion estimation reference for the unit testbench
// =============================================================================

#include <svdpi.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../../model/wv_model_me.h"

namespace {

// =============================================================================
// Stimulus
// =============================================================================
struct Random {
  uint64_t state = 1;

  uint32_t next() {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    return static_cast<uint32_t>(state >> 33);
  }

  int range(int low, int high) { return low + static_cast<int>(next() % uint32_t(high - low + 1)); }
};

struct Frame {
  int width = 0;
  int height = 0;
  int sb_cols = 0;
  int sb_rows = 0;
  bool ready = false;
  std::vector<uint8_t> luma;     // padded to the SB grid
  std::vector<uint8_t> chroma;   // interleaved U and V, padded likewise
  wv::MeReference refs[wv::kMeRefs];
  std::vector<wv::MeFieldEntry> field;
  wv::MeFrameParams params;
  wv::MotionSearch search;
  wv::MeBank bank;
};

Frame g_frame;
Random g_random;
bool g_subpel = true;

// Smooth texture, sampled at a quarter-pel offset
uint8_t smooth(double x, double y, int plane) {
  const double value = 128.0 + 50.0 * std::sin(0.21 * x + 0.07 * y + plane) +
                       40.0 * std::sin(0.05 * x - 0.17 * y + 1.3) + 20.0 * std::cos(0.11 * (x + y));
  return static_cast<uint8_t>(std::lround(std::fmin(255.0, std::fmax(0.0, value))));
}

// References hold arbitrary bytes past their edges, which the unit must never use
void build_reference(wv::MeReference &ref, int kind, double pan_row, double pan_col) {
  ref.init(g_frame.width, g_frame.height);
  for (uint8_t &byte : ref.bytes) byte = static_cast<uint8_t>(g_random.next());
  for (int y = 0; y < ref.height; y++)
    for (int x = 0; x < ref.width; x++)
      ref.luma(x, y) = kind == 0 ? static_cast<uint8_t>(g_random.next())
                                 : smooth(x - pan_col, y - pan_row, 0);
  const int pairs = (ref.width + 1) / 2;
  for (int y = 0; y < (ref.height + 1) / 2; y++)
    for (int i = 0; i < 2 * pairs; i++)
      ref.chroma(i, y) = kind == 0 ? static_cast<uint8_t>(g_random.next())
                                   : smooth((i >> 1) - pan_col / 2, y - pan_row / 2, 1 + (i & 1));
}

void build_source(int kind) {
  const int padded_width = 64 * g_frame.sb_cols;
  const int padded_height = 64 * g_frame.sb_rows;
  g_frame.luma.assign(size_t(padded_width) * padded_height, 0);
  g_frame.chroma.assign(size_t(padded_width) * padded_height / 2, 0);
  for (int y = 0; y < g_frame.height; y++)
    for (int x = 0; x < g_frame.width; x++)
      g_frame.luma[size_t(y) * padded_width + x] =
          kind == 0 ? static_cast<uint8_t>(g_random.next()) : smooth(x, y, 0);
  const int pairs = (g_frame.width + 1) / 2;
  const int chroma_rows = (g_frame.height + 1) / 2;
  for (int y = 0; y < chroma_rows; y++)
    for (int i = 0; i < 2 * pairs; i++)
      g_frame.chroma[size_t(y) * padded_width + i] =
          kind == 0 ? static_cast<uint8_t>(g_random.next()) : smooth(i >> 1, y, 1 + (i & 1));

  // Replicate the last column and row, as the source bank does
  for (int y = 0; y < padded_height; y++)
    for (int x = 0; x < padded_width; x++) {
      const int sy = std::min(y, g_frame.height - 1), sx = std::min(x, g_frame.width - 1);
      g_frame.luma[size_t(y) * padded_width + x] = g_frame.luma[size_t(sy) * padded_width + sx];
    }
  for (int y = 0; y < padded_height / 2; y++)
    for (int i = 0; i < padded_width; i++) {
      const int sy = std::min(y, chroma_rows - 1);
      const int si = i < 2 * pairs ? i : 2 * pairs - 2 + (i & 1);
      g_frame.chroma[size_t(y) * padded_width + i] = g_frame.chroma[size_t(sy) * padded_width + si];
    }
}

void pack(const uint8_t *bytes, int count, svBitVecVal *data) {
  for (int w = 0; w < count / 4; w++) {
    data[w] = 0;
    for (int b = 0; b < 4; b++) data[w] |= svBitVecVal(bytes[4 * w + b]) << (8 * b);
  }
}

}  // namespace

// =============================================================================
// DPI entry points
// =============================================================================
extern "C" {

// kind 0 gives random pixels everywhere, kind 1 a smooth picture that each
// reference holds panned by its own quarter-pel vector. Returns 0, or 1 when
// the frame cannot be built.
int me_ref_frame_dpi(int width, int height, int kind, int seed, int qindex, int ref_enable,
                     int use_prev_mvs) {
  g_frame = Frame();
  if (width < 16 || height < 16 || width > 4096 || height > 2304 || (width & 1) || (height & 1) ||
      qindex < 0 || qindex > 255) {
    std::printf("me_ref_frame_dpi: frame %dx%d qindex %d refused\n", width, height, qindex);
    return 1;
  }
  g_random.state = uint64_t(uint32_t(seed)) * 2654435761ull + 12345;
  g_frame.width = width;
  g_frame.height = height;
  g_frame.sb_cols = (width + 63) / 64;
  g_frame.sb_rows = (height + 63) / 64;

  // Pans in quarter pels, inside each reference's search range
  static const int kPanRows[wv::kMeRefs] = {24, 12, 12};
  static const int kPanCols[wv::kMeRefs] = {48, 12, 12};
  int pan_row[wv::kMeRefs], pan_col[wv::kMeRefs];
  for (int r = 0; r < wv::kMeRefs; r++) {
    pan_row[r] = g_random.range(-4 * kPanRows[r], 4 * kPanRows[r]);
    pan_col[r] = g_random.range(-4 * kPanCols[r], 4 * kPanCols[r]);
    build_reference(g_frame.refs[r], kind, pan_row[r] / 4.0, pan_col[r] / 4.0);
  }
  build_source(kind);

  // Previous MV field, near the LAST pan for the smooth picture
  const int mi_cols = 8 * g_frame.sb_cols, mi_rows = 8 * g_frame.sb_rows;
  g_frame.field.assign(size_t(mi_cols) * mi_rows, wv::MeFieldEntry());
  for (wv::MeFieldEntry &entry : g_frame.field) {
    entry.ref_frame = g_random.range(0, 3);
    if (kind == 0) {
      entry.mv_row = g_random.range(-400, 400);
      entry.mv_col = g_random.range(-400, 400);
    } else {
      entry.mv_row = 2 * pan_row[0] + g_random.range(-16, 16);
      entry.mv_col = 2 * pan_col[0] + g_random.range(-16, 16);
    }
  }

  g_frame.params.width = width;
  g_frame.params.height = height;
  g_frame.params.qindex = qindex;
  g_frame.params.ref_enable = ref_enable & 7;
  g_frame.params.inter = true;
  g_frame.params.use_prev_mvs = use_prev_mvs != 0;
  const wv::MeReference *refs[wv::kMeRefs] = {&g_frame.refs[0], &g_frame.refs[1], &g_frame.refs[2]};
  std::string error;
  if (!g_frame.search.start_frame(g_frame.params, refs, &g_frame.field, error)) {
    std::printf("me_ref_frame_dpi: %s\n", error.c_str());
    return 1;
  }
  g_frame.ready = true;
  return 0;
}

// 16 bytes of a reference in the recon layout, plane 0 luma and 1 chroma
void me_ref_ref_word_dpi(int ref, int plane, int x16, int y, svBitVecVal *data) {
  uint8_t bytes[16] = {};
  if (ref >= 0 && ref < wv::kMeRefs && g_frame.ready) {
    const wv::MeReference &picture = g_frame.refs[ref];
    const int rows = plane == 0 ? picture.plane_rows() : picture.plane_rows() / 2;
    if (x16 >= 0 && 16 * x16 < picture.stride() && y >= 0 && y < rows)
      for (int i = 0; i < 16; i++)
        bytes[i] = plane == 0 ? picture.luma(16 * x16 + i, y) : picture.chroma(16 * x16 + i, y);
  }
  pack(bytes, 16, data);
}

// Source bank word: luma rows at row * 4 + column / 16, chroma from word 256
void me_ref_src_word_dpi(int sb_col, int sb_row, int word, svBitVecVal *data) {
  uint8_t bytes[16] = {};
  if (g_frame.ready && sb_col >= 0 && sb_col < g_frame.sb_cols && sb_row >= 0 &&
      sb_row < g_frame.sb_rows && word >= 0 && word < 384) {
    const int stride = 64 * g_frame.sb_cols;
    const bool chroma = word >= 256;
    const int index = chroma ? word - 256 : word;
    const int row = (chroma ? 32 : 64) * sb_row + index / 4;
    const int column = 64 * sb_col + 16 * (index % 4);
    const std::vector<uint8_t> &plane = chroma ? g_frame.chroma : g_frame.luma;
    for (int i = 0; i < 16; i++) bytes[i] = plane[size_t(row) * stride + column + i];
  }
  pack(bytes, 16, data);
}

// MV field entry: row and column in eighth pels, then the reference frame
void me_ref_mvf_entry_dpi(int mi_col, int mi_row, svBitVecVal *data) {
  uint8_t bytes[8] = {};
  const int mi_cols = 8 * g_frame.sb_cols;
  if (g_frame.ready && mi_col >= 0 && mi_col < mi_cols && mi_row >= 0 &&
      mi_row < 8 * g_frame.sb_rows) {
    const wv::MeFieldEntry &entry = g_frame.field[size_t(mi_row) * mi_cols + mi_col];
    bytes[0] = uint8_t(entry.mv_row);
    bytes[1] = uint8_t(entry.mv_row >> 8);
    bytes[2] = uint8_t(entry.mv_col);
    bytes[3] = uint8_t(entry.mv_col >> 8);
    bytes[4] = uint8_t(entry.ref_frame);
  }
  pack(bytes, 8, data);
}

// Runs the model on the next SB in raster order. Returns 0, or 1 with the
// model's reason printed.
int me_ref_sb_dpi(int sb_col, int sb_row) {
  if (!g_frame.ready) {
    std::printf("me_ref_sb_dpi: no frame\n");
    return 1;
  }
  uint8_t source[64 * 64];
  const int stride = 64 * g_frame.sb_cols;
  for (int y = 0; y < 64; y++)
    for (int x = 0; x < 64; x++)
      source[y * 64 + x] = g_frame.luma[size_t(64 * sb_row + y) * stride + 64 * sb_col + x];
  g_frame.search.set_subpel(g_subpel);
  std::string error;
  if (!g_frame.search.search_sb(sb_row, sb_col, source, g_frame.bank, error)) {
    std::printf("me_ref_sb_dpi: SB (%d, %d): %s\n", sb_row, sb_col, error.c_str());
    return 1;
  }
  return 0;
}

// With enable 0 every block keeps its integer vector and cost. Holds for
// every later frame. Returns 0.
int me_ref_subpel_dpi(int enable) {
  g_subpel = enable != 0;
  return 0;
}

// Expected candidate entry of the last SB, vector in eighth pels. Returns
// the valid bit.
int me_ref_entry_dpi(int ref, int index, int *mv_row, int *mv_col, int *cost) {
  *mv_row = 0;
  *mv_col = 0;
  *cost = 0;
  if (ref < 0 || ref >= wv::kMeRefs || index < 0 || index >= wv::kMeBankRefs) return 0;
  const wv::MeCandidate &entry = g_frame.bank.entry[ref][index];
  *mv_row = entry.mv_row;
  *mv_col = entry.mv_col;
  *cost = entry.cost;
  return entry.valid ? 1 : 0;
}

// Fill command index of strip g of a reference (luma rows, then chroma
// rows), with its offset from the recon buffer's base. Returns 1, or 0 past
// the last command.
int me_ref_fill_cmd_dpi(int ref, int strip, int index, long long *offset, int *beats) {
  *offset = 0;
  *beats = 0;
  if (!g_frame.ready || ref < 0 || ref >= wv::kMeRefs || !g_frame.search.searched(ref)) return 0;
  const wv::MeWindow &window = g_frame.search.window(ref);
  if (strip < 0 || strip >= window.strips()) return 0;
  std::vector<wv::MeFillCommand> commands;
  window.strip_commands(strip, commands);
  if (index < 0 || index >= static_cast<int>(commands.size())) return 0;
  *offset = static_cast<long long>(commands[index].offset);
  *beats = commands[index].beats;
  return 1;
}

// Span of a mode decision read: 72 bytes of one row through the clamp,
// byte i in bits 8i + 7 to 8i
void me_ref_span_dpi(int ref, int plane, int x, int y, svBitVecVal *data) {
  uint8_t bytes[wv::kMeSpanBytes] = {};
  if (g_frame.ready && ref >= 0 && ref < wv::kMeRefs) {
    const wv::MeReference &picture = g_frame.refs[ref];
    for (int i = 0; i < wv::kMeSpanBytes; i++) {
      if (plane == 0) {
        const int cx = std::min(std::max(x + i, 0), picture.width - 1);
        const int cy = std::min(std::max(y, 0), picture.height - 1);
        bytes[i] = picture.luma(cx, cy);
      } else {
        const int pair = std::min(std::max((x >> 1) + i / 2, 0), (picture.width + 1) / 2 - 1);
        const int cy = std::min(std::max(y, 0), (picture.height + 1) / 2 - 1);
        bytes[i] = picture.chroma(2 * pair + (i & 1), cy);
      }
    }
  }
  pack(bytes, wv::kMeSpanBytes, data);
}
}
