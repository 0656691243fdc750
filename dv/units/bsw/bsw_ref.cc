// =============================================================================
// bsw_ref.cc : reference header writer and frame parser for the writer test
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <filesystem>
#include <string>
#include <vector>

#include "vp9_tables.h"

namespace {

// -----------------------------------------------------------------------------
// Frame configuration as the testbench sets it
// -----------------------------------------------------------------------------
struct FrameCfg {
  int frame_type = 0;  // 0 key, 1 inter, 2 intra-only
  int show_frame = 1;
  int error_res = 0;
  int reset_ctx = 0;
  int refresh_ctx = 0;
  int frame_parallel = 1;
  int frame_ctx_idx = 0;
  int width = 64;
  int height = 64;
  int tile_cols_log2 = 0;
  int refresh_flags = 0xFF;
  int ref_slot[3] = {0, 1, 2};
  int lf_level = 0;
  int base_q = 60;
  int seg_enable = 0;
  int seg_q[8] = {0};
};

FrameCfg g_cfg;
std::vector<uint8_t> g_frame;
std::vector<std::vector<uint8_t>> g_kept;  // earlier frames of the next IVF file
std::vector<std::vector<uint32_t>> g_records(8);

// -----------------------------------------------------------------------------
// Uncompressed header, written field by field from the specification
// -----------------------------------------------------------------------------
struct BitWriter {
  std::vector<uint8_t> bytes;
  int bit_count = 0;

  void put(uint32_t value, int bits) {
    for (int i = bits - 1; i >= 0; i--) {
      if ((bit_count & 7) == 0) bytes.push_back(0);
      if ((value >> i) & 1) bytes.back() |= static_cast<uint8_t>(0x80 >> (bit_count & 7));
      bit_count++;
    }
  }
};

std::vector<uint8_t> ref_uncompressed_header(const FrameCfg &c, int chdr_bytes) {
  BitWriter w;
  bool key = c.frame_type == 0;
  bool intra_only = c.frame_type == 2;
  w.put(2, 2);  // frame_marker
  w.put(0, 1);  // profile_low_bit
  w.put(0, 1);  // profile_high_bit
  w.put(0, 1);  // show_existing_frame
  w.put(key ? 0 : 1, 1);
  w.put(c.show_frame, 1);
  w.put(c.error_res, 1);
  if (key) {
    w.put(0x49, 8);
    w.put(0x83, 8);
    w.put(0x42, 8);
    w.put(1, 3);  // color_space BT.601
    w.put(0, 1);  // color_range
    w.put(c.width - 1, 16);
    w.put(c.height - 1, 16);
    w.put(0, 1);  // render_and_frame_size_different
  } else {
    if (!c.show_frame) w.put(intra_only, 1);
    if (!c.error_res) w.put(c.reset_ctx, 2);
    if (intra_only) {
      w.put(0x49, 8);
      w.put(0x83, 8);
      w.put(0x42, 8);
      w.put(c.refresh_flags, 8);
      w.put(c.width - 1, 16);
      w.put(c.height - 1, 16);
      w.put(0, 1);
    } else {
      w.put(c.refresh_flags, 8);
      for (int i = 0; i < 3; i++) {
        w.put(c.ref_slot[i], 3);
        w.put(0, 1);  // sign bias
      }
      w.put(1, 1);  // found_ref on LAST
      w.put(0, 1);  // render_and_frame_size_different
      w.put(0, 1);  // allow_high_precision_mv
      w.put(0, 1);  // is_filter_switchable
      w.put(1, 2);  // EIGHTTAP
    }
  }
  if (!c.error_res) {
    w.put(c.refresh_ctx, 1);
    w.put(c.frame_parallel, 1);
  }
  w.put((key || intra_only || c.error_res) ? 0 : c.frame_ctx_idx, 2);
  w.put(c.lf_level, 6);
  w.put(0, 3);  // sharpness
  w.put(0, 1);  // mode_ref_delta_enabled
  w.put(c.base_q, 8);
  w.put(0, 1);
  w.put(0, 1);
  w.put(0, 1);
  w.put(c.seg_enable, 1);
  if (c.seg_enable) {
    w.put(1, 1);  // update_map
    for (int i = 0; i < 7; i++) {
      w.put(1, 1);
      w.put(128, 8);
    }
    w.put(0, 1);  // temporal_update
    w.put(1, 1);  // update_data
    w.put(1, 1);  // abs_or_delta_update
    for (int s = 0; s < 8; s++) {
      w.put(1, 1);
      w.put(c.seg_q[s], 8);
      w.put(0, 1);
      w.put(0, 1);
      w.put(0, 1);
      w.put(0, 1);
    }
  }
  int sb_cols = (((c.width + 7) >> 3) + 7) >> 3;
  int min_log2 = 0;
  while ((64 << min_log2) < sb_cols) min_log2++;
  int max_log2 = 1;
  while ((sb_cols >> max_log2) >= 4) max_log2++;
  max_log2--;
  int log2 = min_log2;
  while (log2 < max_log2) {
    if (log2 < c.tile_cols_log2) {
      w.put(1, 1);
      log2++;
    } else {
      w.put(0, 1);
      break;
    }
  }
  w.put(0, 1);  // tile_rows_log2
  w.put(chdr_bytes, 16);
  return w.bytes;
}

// -----------------------------------------------------------------------------
// Boolean decoder from the specification
// -----------------------------------------------------------------------------
struct BoolDecoder {
  const uint8_t *data = nullptr;
  size_t size = 0;
  size_t bit_pos = 0;
  long max_bits = 0;
  unsigned value = 0;
  unsigned range = 255;

  int read_bit() {
    size_t byte = bit_pos >> 3;
    int bit = byte < size ? (data[byte] >> (7 - (bit_pos & 7))) & 1 : 0;
    bit_pos++;
    return bit;
  }

  bool init(const uint8_t *bytes, size_t count) {
    data = bytes;
    size = count;
    bit_pos = 0;
    value = 0;
    for (int i = 0; i < 8; i++) value = (value << 1) | read_bit();
    range = 255;
    max_bits = 8 * static_cast<long>(count) - 8;
    return read(128) == 0;  // marker bit
  }

  int read(int prob) {
    unsigned split = 1 + (((range - 1) * static_cast<unsigned>(prob)) >> 8);
    int bit = 0;
    if (value < split) {
      range = split;
    } else {
      range -= split;
      value -= split;
      bit = 1;
    }
    while (range < 128) {
      value = (value << 1) | read_bit();
      range <<= 1;
      max_bits--;
    }
    return bit;
  }

  int tree(const int8_t *nodes, const uint8_t *probs) {
    int index = 0;
    do {
      index = nodes[index + read(probs[index >> 1])];
    } while (index > 0);
    return -index;
  }

  bool padding_ok() {
    if (max_bits < 0) return false;
    for (long i = 0; i < max_bits; i++) {
      if (read_bit()) return false;
    }
    return true;
  }
};

// Trees in the specification's layout, leaves as negative values
const int8_t kIntraModeTree[18] = {0, 2, -9, 4, -1, 6, 8, 12, -2, 10, -4, -5, -3, 14, -8, 16, -6, -7};
const int8_t kPartitionTree[6] = {0, 2, -1, 4, -2, -3};
const int8_t kSegmentTree[14] = {2, 4, 6, 8, 10, 12, 0, -1, -2, -3, -4, -5, -6, -7};
// Inter modes numbered NEARESTMV 0, NEARMV 1, ZEROMV 2, NEWMV 3
const int8_t kInterModeTree[6] = {-2, 2, 0, 4, -1, -3};
const int8_t kMvJointTree[6] = {0, 2, -1, 4, -2, -3};
const int8_t kMvClassTree[20] = {0, 2, -1, 4, 6, 8, -2, -3, 10, 12, -4, -5, -6, 14, 16, 18, -7, -8, -9, -10};
const int8_t kMvFpTree[6] = {0, 2, -1, 4, -2, -3};

// Inter symbols decoded over all frames: reference, inter mode, joint, and
// class by sign of each component
struct InterSeen {
  bool ref[4] = {};
  bool mode[4] = {};
  bool joint[4] = {};
  bool component[2][11][2] = {};
};
InterSeen g_inter_seen;

int g_errors = 0;

// Probabilities the tiles are coded with: the default context with the
// compressed header's updates applied
uint8_t g_probs[2048];
int g_updates = 0;
int g_code_classes = 0;  // bit per code length seen: 5, 6, 8, 10 and 11 bits

void fail(const std::string &what) {
  if (g_errors < 10) std::printf("bsw_ref: %s\n", what.c_str());
  g_errors++;
}

// A vector component as the decoder reads it with allow_high_precision_mv 0
int read_mv_component(BoolDecoder &d, int comp) {
  int sign = d.read(g_probs[VP9T_OFS_MV_SIGN + comp]);
  int mv_class = d.tree(kMvClassTree, &g_probs[VP9T_OFS_MV_CLASS + 10 * comp]);
  int magnitude;
  if (mv_class) {
    int integer = 0;
    for (int bit = 0; bit < mv_class; bit++) {
      integer |= d.read(g_probs[VP9T_OFS_MV_BITS + 10 * comp + bit]) << bit;
    }
    int fraction = d.tree(kMvFpTree, &g_probs[VP9T_OFS_MV_FP + 3 * comp]);
    magnitude = ((integer << 3) | (fraction << 1) | 1) + (8 << mv_class);
  } else {
    int integer = d.read(g_probs[VP9T_OFS_MV_CLASS0 + comp]);
    int fraction = d.tree(kMvFpTree, &g_probs[VP9T_OFS_MV_CLASS0_FP + 6 * comp + 3 * integer]);
    magnitude = (integer << 3) | (fraction << 1) | 1;
  }
  g_inter_seen.component[comp][mv_class][sign] = true;
  return sign ? -(magnitude + 1) : magnitude + 1;
}

// Coefficient token as the decoder reads it, returning the level
int read_coef(BoolDecoder &d, int ctx, bool skip_eob_check, bool *eob) {
  const uint8_t *p = &g_probs[VP9T_OFS_COEF + ctx * 3];
  *eob = false;
  if (!skip_eob_check && !d.read(p[0])) {
    *eob = true;
    return 0;
  }
  if (!d.read(p[1])) return 0;
  if (!d.read(p[2])) return 1;
  const uint8_t *m = &vp9t_pareto[(p[2] - 1) * 8];
  int level;
  if (!d.read(m[0])) {
    if (!d.read(m[1])) return 2;
    return 3 + d.read(m[2]);
  }
  if (!d.read(m[3])) {
    if (!d.read(m[4])) return 5 + d.read(159);
    level = 7 + (d.read(165) << 1);
    return level + d.read(145);
  }
  static const int cat3[3] = {173, 148, 140};
  static const int cat4[4] = {176, 155, 140, 135};
  static const int cat5[5] = {180, 157, 141, 134, 130};
  static const int cat6[14] = {254, 254, 254, 252, 249, 243, 230, 196, 177, 153, 140, 133, 130, 129};
  const int *probs;
  int count;
  if (!d.read(m[5])) {
    if (!d.read(m[6])) {
      level = 11;
      probs = cat3;
      count = 3;
    } else {
      level = 19;
      probs = cat4;
      count = 4;
    }
  } else if (!d.read(m[7])) {
    level = 35;
    probs = cat5;
    count = 5;
  } else {
    level = 67;
    probs = cat6;
    count = 14;
  }
  int extra = 0;
  for (int i = 0; i < count; i++) extra = (extra << 1) | d.read(probs[i]);
  return level + extra;
}

void check_tile(int tile, const uint8_t *data, size_t size) {
  BoolDecoder d;
  if (!d.init(data, size)) fail("tile " + std::to_string(tile) + " marker bit set");
  size_t index = 0;
  for (uint32_t rec : g_records[tile]) {
    int kind = rec & 0xF;
    int ctx = (rec >> 4) & 0xFFF;
    int value = rec >> 16;
    int got = -1;
    bool eob = false;
    bool inter = g_cfg.frame_type == 1;
    switch (kind) {
      case 0:
        continue;
      case 1: {
        const uint8_t *p = inter ? &g_probs[VP9T_OFS_PARTITION + (ctx & 15) * 3]
                                 : &vp9t_kf_partition[(ctx & 15) * 3];
        int code = (ctx >> 4) & 3;
        if (code == 0) got = d.tree(kPartitionTree, p);
        else if (code == 1) got = d.read(p[1]) ? 3 : 1;
        else got = d.read(p[2]) ? 3 : 2;
        value &= 3;
        break;
      }
      case 2:
        got = d.read(g_probs[VP9T_OFS_SKIP + (ctx & 3)]);
        value &= 1;
        break;
      case 3:
        got = d.tree(kIntraModeTree, &vp9t_kf_y_mode[(ctx & 127) * 9]);
        value &= 15;
        break;
      case 4:
        got = d.tree(kIntraModeTree, inter ? &g_probs[VP9T_OFS_UV_MODE + (ctx & 15) * 9]
                                           : &vp9t_kf_uv_mode[(ctx & 15) * 9]);
        value &= 15;
        break;
      case 9:
        got = d.tree(kIntraModeTree, &g_probs[VP9T_OFS_Y_MODE + (ctx & 3) * 9]);
        value &= 15;
        break;
      case 10:
        got = d.read(g_probs[VP9T_OFS_INTRA_INTER + (ctx & 3)]);
        value &= 1;
        break;
      case 11: {
        int node0 = d.read(g_probs[VP9T_OFS_SINGLE_REF + 2 * (ctx & 7)]);
        got = 1;
        if (node0) got = d.read(g_probs[VP9T_OFS_SINGLE_REF + 2 * ((ctx >> 3) & 7) + 1]) ? 3 : 2;
        value &= 3;
        g_inter_seen.ref[got] = true;
        break;
      }
      case 12:
        got = d.tree(kInterModeTree, &g_probs[VP9T_OFS_INTER_MODE + 3 * (ctx & 7)]);
        value &= 3;
        g_inter_seen.mode[got] = true;
        break;
      case 13:
        if ((ctx & 3) == 0) {
          got = d.tree(kMvJointTree, &g_probs[VP9T_OFS_MV_JOINT]);
          value &= 3;
          g_inter_seen.joint[got] = true;
        } else {
          got = read_mv_component(d, (ctx & 3) - 1);
          value = int16_t(value);
        }
        break;
      case 5: {
        static const uint8_t tree_probs[7] = {128, 128, 128, 128, 128, 128, 128};
        got = d.tree(kSegmentTree, tree_probs);
        value &= 7;
        break;
      }
      case 6: {
        int level = read_coef(d, ctx & 1023, (ctx >> 10) & 1, &eob);
        if (eob) {
          fail("tile " + std::to_string(tile) + " record " + std::to_string(index) +
               " decoded an end of block");
          return;
        }
        int sign = level ? d.read(128) : 0;
        got = level;
        if (level && sign != ((ctx >> 11) & 1)) {
          fail("tile " + std::to_string(tile) + " record " + std::to_string(index) + " sign");
        }
        break;
      }
      case 7:
        read_coef(d, ctx & 1023, false, &eob);
        got = eob ? value : -1;
        break;
      case 8:
        if (!d.padding_ok()) fail("tile " + std::to_string(tile) + " padding not zero");
        return;
      default:
        fail("unknown record kind");
        return;
    }
    if (got != value) {
      fail("tile " + std::to_string(tile) + " record " + std::to_string(index) + " kind " +
           std::to_string(kind) + " decoded " + std::to_string(got) + ", coded " +
           std::to_string(value));
      return;
    }
    index++;
  }
}

// Update code as the decoder's decode_term_subexp reads it
int read_update_code(BoolDecoder &d) {
  auto literal = [&d](int bits) {
    int value = 0;
    while (bits--) value = (value << 1) | d.read(128);
    return value;
  };
  if (!d.read(128)) return literal(4);
  if (!d.read(128)) return literal(4) + 16;
  if (!d.read(128)) return literal(5) + 32;
  int code = literal(7);
  if (code >= 65) code = (code << 1) - 65 + d.read(128);
  return code + 64;
}

}  // namespace

extern "C" int per_cur(int index);
extern "C" int per_upd_tx(int size);
extern "C" int per_inv_remap(int code, int old_prob);

namespace {

void check_entry(int offset);

// Reads one update entry and checks the new value against the frame-end
// reference
void read_entry(BoolDecoder &d, int offset, int *updates) {
  int old_prob = g_probs[offset];
  if (d.read(252)) {
    int code = read_update_code(d);
    g_code_classes |= code < 16 ? 1 : code < 32 ? 2 : code < 64 ? 4 : code < 129 ? 8 : 16;
    g_probs[offset] = static_cast<uint8_t>(per_inv_remap(code, old_prob));
    (*updates)++;
  }
  check_entry(offset);
}

// Motion vector probabilities are sent as 7-bit values
void read_mv_entry(BoolDecoder &d, int offset, int *updates) {
  if (d.read(252)) {
    int value = 0;
    for (int i = 0; i < 7; i++) value = (value << 1) | d.read(128);
    g_probs[offset] = static_cast<uint8_t>((value << 1) | 1);
    (*updates)++;
  }
  check_entry(offset);
}

// Inter-frame groups after the skip probabilities, in the decoder's order.
// Every sign bias is 0 and the filter is fixed, so no interpolation,
// compound or reference_select entries are coded, and
// allow_high_precision_mv 0 leaves out the high-precision bits.
int read_inter_entries(BoolDecoder &d, int *updates) {
  int entries = 0;
  auto entry = [&](int offset) {
    read_entry(d, offset, updates);
    entries++;
  };
  auto mv_entry = [&](int offset) {
    read_mv_entry(d, offset, updates);
    entries++;
  };
  for (int i = 0; i < 21; i++) entry(VP9T_OFS_INTER_MODE + i);
  for (int i = 0; i < 4; i++) entry(VP9T_OFS_INTRA_INTER + i);
  for (int i = 0; i < 10; i++) entry(VP9T_OFS_SINGLE_REF + i);
  for (int i = 0; i < 36; i++) entry(VP9T_OFS_Y_MODE + i);
  for (int level = 3; level >= 0; level--) {
    for (int i = 0; i < 12; i++) entry(VP9T_OFS_PARTITION + 12 * level + i);
  }
  for (int i = 0; i < 3; i++) mv_entry(VP9T_OFS_MV_JOINT + i);
  for (int comp = 0; comp < 2; comp++) {
    mv_entry(VP9T_OFS_MV_SIGN + comp);
    for (int i = 0; i < 10; i++) mv_entry(VP9T_OFS_MV_CLASS + 10 * comp + i);
    mv_entry(VP9T_OFS_MV_CLASS0 + comp);
    for (int i = 0; i < 10; i++) mv_entry(VP9T_OFS_MV_BITS + 10 * comp + i);
  }
  for (int comp = 0; comp < 2; comp++) {
    for (int i = 0; i < 6; i++) mv_entry(VP9T_OFS_MV_CLASS0_FP + 6 * comp + i);
    for (int i = 0; i < 3; i++) mv_entry(VP9T_OFS_MV_FP + 3 * comp + i);
  }
  return entries;
}

void check_entry(int offset) {
  if (g_probs[offset] != per_cur(offset)) {
    fail("probability " + std::to_string(offset) + " decodes to " +
         std::to_string(g_probs[offset]) + ", expected " + std::to_string(per_cur(offset)));
  }
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI entry points
// -----------------------------------------------------------------------------
extern "C" void bsw_ref_cfg(int frame_type, int show_frame, int error_res, int reset_ctx,
                            int refresh_ctx, int frame_parallel, int frame_ctx_idx, int width,
                            int height, int tile_cols_log2, int refresh_flags, int lf_level,
                            int base_q, int seg_enable, int seg_q_low, int seg_q_high) {
  g_cfg = FrameCfg();
  g_cfg.frame_type = frame_type;
  g_cfg.show_frame = show_frame;
  g_cfg.error_res = error_res;
  g_cfg.reset_ctx = reset_ctx;
  g_cfg.refresh_ctx = refresh_ctx;
  g_cfg.frame_parallel = frame_parallel;
  g_cfg.frame_ctx_idx = frame_ctx_idx;
  g_cfg.width = width;
  g_cfg.height = height;
  g_cfg.tile_cols_log2 = tile_cols_log2;
  g_cfg.refresh_flags = refresh_flags;
  g_cfg.lf_level = lf_level;
  g_cfg.base_q = base_q;
  g_cfg.seg_enable = seg_enable;
  for (int s = 0; s < 4; s++) {
    g_cfg.seg_q[s] = (seg_q_low >> (8 * s)) & 0xFF;
    g_cfg.seg_q[s + 4] = (seg_q_high >> (8 * s)) & 0xFF;
  }
  g_frame.clear();
  for (auto &tile : g_records) tile.clear();
}

extern "C" void bsw_ref_slots(int last, int golden, int altref) {
  g_cfg.ref_slot[0] = last;
  g_cfg.ref_slot[1] = golden;
  g_cfg.ref_slot[2] = altref;
}

// Keeps the frame just checked as the first of the next IVF file
extern "C" void bsw_ref_keep() { g_kept.push_back(g_frame); }

extern "C" void bsw_ref_record(int tile, int record) {
  g_records[tile & 7].push_back(static_cast<uint32_t>(record));
}

extern "C" void bsw_ref_byte(int value) { g_frame.push_back(static_cast<uint8_t>(value)); }

// Parses the frame back and returns the number of mismatches
extern "C" int bsw_ref_check() {
  g_errors = 0;
  // The header size field sits in the last two bytes before the alignment
  std::vector<uint8_t> probe = ref_uncompressed_header(g_cfg, 0);
  size_t uhdr_bytes = probe.size();
  if (g_frame.size() < uhdr_bytes + 1) {
    fail("frame shorter than its header");
    return g_errors;
  }
  int trailing = static_cast<int>(uhdr_bytes * 8) - 0;
  (void)trailing;
  // Find the coded header size by trying the reference writer
  int chdr_bytes = -1;
  for (int size = 1; size < 4096 && chdr_bytes < 0; size++) {
    std::vector<uint8_t> ref = ref_uncompressed_header(g_cfg, size);
    bool same = true;
    for (size_t i = 0; i < ref.size(); i++) same = same && ref[i] == g_frame[i];
    if (same) chdr_bytes = size;
  }
  if (chdr_bytes < 0) {
    fail("uncompressed header differs from the reference writer");
    std::printf("bsw_ref: frame starts");
    for (size_t i = 0; i < uhdr_bytes && i < g_frame.size(); i++) std::printf(" %02x", g_frame[i]);
    std::printf("\nbsw_ref: reference   ");
    std::vector<uint8_t> ref = ref_uncompressed_header(g_cfg, 0);
    for (uint8_t value : ref) std::printf(" %02x", value);
    std::printf(" (size field zero)\n");
    return g_errors;
  }

  // Compressed header: tx_mode ALLOW_32X32 and no updates
  size_t pos = uhdr_bytes;
  BoolDecoder d;
  if (!d.init(&g_frame[pos], chdr_bytes)) fail("compressed header marker bit set");
  int tx_mode = d.read(128) << 1;
  tx_mode |= d.read(128);
  if (tx_mode == 3) tx_mode += d.read(128);
  if (tx_mode != 3) {
    fail("tx_mode is not ALLOW_32X32");
    std::printf("bsw_ref: header %zu bytes, compressed header %d bytes:", uhdr_bytes, chdr_bytes);
    for (size_t i = uhdr_bytes; i < uhdr_bytes + chdr_bytes && i < g_frame.size(); i++) {
      std::printf(" %02x", g_frame[i]);
    }
    std::printf("\n");
  }
  for (int index = 0; index < 2048; index++) {
    g_probs[index] = index < static_cast<int>(sizeof(vp9t_default_ctx)) ? vp9t_default_ctx[index] : 0;
  }
  int updates = 0;
  for (int tx = 0; tx <= 3; tx++) {
    int update_probs = d.read(128);
    if (update_probs != per_upd_tx(tx)) fail("update_probs of size " + std::to_string(tx));
    if (!update_probs) continue;
    for (int ptype = 0; ptype < 2; ptype++) {
      for (int ref = 0; ref < 2; ref++) {
        for (int band = 0; band < 6; band++) {
          for (int ctx = 0; ctx < (band == 0 ? 3 : 6); ctx++) {
            int word = (((tx * 2 + ptype) * 2 + ref) * 6 + band) * 6 + ctx;
            for (int node = 0; node < 3; node++) {
              read_entry(d, VP9T_OFS_COEF + 3 * word + node, &updates);
            }
          }
        }
      }
    }
  }
  for (int i = 0; i < 3; i++) read_entry(d, VP9T_OFS_SKIP + i, &updates);
  if (g_cfg.frame_type == 1) {
    int entries = read_inter_entries(d, &updates);
    if (entries != 184) fail("inter groups of " + std::to_string(entries) + " entries");
  }
  g_updates += updates;
  if (!d.padding_ok()) fail("compressed header padding not zero");
  pos += chdr_bytes;

  // Tiles with their size markers
  int tiles = 1 << g_cfg.tile_cols_log2;
  for (int tile = 0; tile < tiles; tile++) {
    size_t size;
    if (tile == tiles - 1) {
      size = g_frame.size() - pos;
    } else {
      if (pos + 4 > g_frame.size()) {
        fail("frame ends inside a tile size");
        return g_errors;
      }
      size = (size_t{g_frame[pos]} << 24) | (size_t{g_frame[pos + 1]} << 16) |
             (size_t{g_frame[pos + 2]} << 8) | g_frame[pos + 3];
      pos += 4;
    }
    if (pos + size > g_frame.size()) {
      fail("tile runs past the frame");
      return g_errors;
    }
    check_tile(tile, &g_frame[pos], size);
    pos += size;
  }
  return g_errors;
}

// Updates read from every compressed header so far
// Inter symbols that no frame has decoded yet: references, inter modes,
// joints and class 0 to 10 by sign of each component
extern "C" int bsw_ref_inter_missing() {
  int missing = 0;
  for (int ref = 1; ref < 4; ref++) missing += !g_inter_seen.ref[ref];
  for (int v = 0; v < 4; v++) missing += !g_inter_seen.mode[v] + !g_inter_seen.joint[v];
  for (int comp = 0; comp < 2; comp++) {
    for (int mv_class = 0; mv_class < 11; mv_class++) {
      for (int sign = 0; sign < 2; sign++) missing += !g_inter_seen.component[comp][mv_class][sign];
    }
  }
  return missing;
}

extern "C" int bsw_ref_updates() { return g_updates; }
extern "C" int bsw_ref_code_classes() { return g_code_classes; }

// Writes the frame as a one-frame IVF file
extern "C" int bsw_ref_write_ivf(const char *path) {
  std::error_code error;
  std::filesystem::create_directories(std::filesystem::path(path).parent_path(), error);
  FILE *file = std::fopen(path, "wb");
  if (!file) return 1;
  uint8_t header[32] = {'D', 'K', 'I', 'F', 0, 0, 32, 0, 'V', 'P', '9', '0'};
  header[12] = g_cfg.width & 0xFF;
  header[13] = g_cfg.width >> 8;
  header[14] = g_cfg.height & 0xFF;
  header[15] = g_cfg.height >> 8;
  header[16] = 30;
  header[20] = 1;
  header[24] = 1;
  g_kept.push_back(g_frame);
  header[24] = static_cast<uint8_t>(g_kept.size());
  std::fwrite(header, 1, 32, file);
  for (size_t index = 0; index < g_kept.size(); index++) {
    const std::vector<uint8_t> &frame = g_kept[index];
    uint8_t frame_header[12] = {0};
    uint32_t size = static_cast<uint32_t>(frame.size());
    for (int i = 0; i < 4; i++) frame_header[i] = (size >> (8 * i)) & 0xFF;
    frame_header[4] = static_cast<uint8_t>(index);
    std::fwrite(frame_header, 1, 12, file);
    std::fwrite(frame.data(), 1, frame.size(), file);
  }
  g_kept.clear();
  std::fclose(file);
  return 0;
}

// Decodes the IVF file with ffmpeg and checks that it gives the given number
// of frames and that every sample equals value
extern "C" int bsw_ref_ffmpeg_flat(const char *ivf, const char *yuv, int frames, int value) {
  std::string cmd = std::string("ffmpeg -nostdin -v error -y -i ") + ivf +
                    " -f rawvideo -pix_fmt yuv420p " + yuv;
  if (std::system(cmd.c_str()) != 0) {
    std::printf("bsw_ref: ffmpeg failed on %s\n", ivf);
    return 1;
  }
  FILE *file = std::fopen(yuv, "rb");
  if (!file) return 2;
  size_t expect = static_cast<size_t>(g_cfg.width) * g_cfg.height * 3 / 2 * frames;
  std::vector<uint8_t> pixels(expect + 1);
  size_t got = std::fread(pixels.data(), 1, pixels.size(), file);
  std::fclose(file);
  if (got != expect) {
    std::printf("bsw_ref: ffmpeg gave %zu bytes, expected %zu\n", got, expect);
    return 3;
  }
  for (size_t i = 0; i < expect; i++) {
    if (pixels[i] != value) {
      std::printf("bsw_ref: sample %zu is %d, expected %d\n", i, pixels[i], value);
      return 4;
    }
  }
  return 0;
}
