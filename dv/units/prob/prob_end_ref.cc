// =============================================================================
// prob_end_ref.cc : frame-end reference written from the unit document
// =============================================================================

#include <cmath>
#include <cstdint>
#include <initializer_list>
#include <vector>

namespace {

constexpr int kCtxBytes = 2048;
constexpr int kCountWords = 1024;
constexpr int kCoefOfs = 12;
constexpr int kSkipOfs = 1740;

std::vector<int> g_pre(kCtxBytes, 0);
std::vector<int> g_cur(kCtxBytes, 0);
std::vector<int> g_pend(kCtxBytes, 0);
std::vector<int> g_upd(kCtxBytes, 0);
std::vector<int64_t> g_count(kCountWords * 5, 0);
int g_upd_tx[4] = {0, 0, 0, 0};

int cost(int prob) { return static_cast<int>(std::lround(-256.0 * std::log2(prob / 256.0))); }

int derived(int64_t zeros, int64_t ones) {
  int64_t total = zeros + ones;
  if (total == 0) return 128;
  int64_t value = (256 * zeros + total / 2) / total;
  if (value < 1) value = 1;
  if (value > 255) value = 255;
  return static_cast<int>(value);
}

// Position of r in the specification's inverse map table
int update_code(int old_prob, int new_prob) {
  int m;
  int x;
  if (old_prob <= 128) {
    m = old_prob - 1;
    x = new_prob - 1;
  } else {
    m = 255 - old_prob;
    x = 255 - new_prob;
  }
  int r;
  if (x > 2 * m) {
    r = x;
  } else if (x >= m) {
    r = 2 * (x - m);
  } else {
    r = 2 * (m - x) - 1;
  }
  std::vector<int> table;
  for (int step = 0; step < 20; step++) table.push_back(7 + 13 * step);
  for (int value = 1; value <= 254; value++) {
    if (value % 13 != 7) table.push_back(value);
  }
  for (int code = 0; code < static_cast<int>(table.size()); code++) {
    if (table[code] == r) return code;
  }
  return -1;
}

int code_length(int code) {
  if (code < 16) return 5;
  if (code < 32) return 6;
  if (code < 64) return 8;
  if (code < 129) return 10;
  return 11;
}

struct Pair {
  int64_t zeros;
  int64_t ones;
};

int64_t field(int word, int index) { return g_count[word * 5 + index]; }

Pair coef_pair(int word, int node) {
  if (node == 0) return {field(word, 3), field(word, 4) - field(word, 3)};
  if (node == 1) return {field(word, 0), field(word, 1) + field(word, 2)};
  return {field(word, 1), field(word, 2)};
}

struct Choice {
  bool candidate;
  int value;
  int code;
  int64_t gain;
};

Choice choose(int old_prob, Pair pair) {
  Choice choice{false, derived(pair.zeros, pair.ones), 0, 0};
  if (choice.value == old_prob) return choice;
  choice.code = update_code(old_prob, choice.value);
  choice.gain = pair.zeros * (cost(old_prob) - cost(choice.value)) +
                pair.ones * (cost(256 - old_prob) - cost(256 - choice.value)) - 1530 -
                256 * code_length(choice.code);
  choice.candidate = choice.gain > 0;
  return choice;
}

int adapt(int old_prob, Pair pair, int update_factor, int saturation = 24) {
  int64_t total = pair.zeros + pair.ones;
  int64_t saturated = total < saturation ? total : saturation;
  int64_t factor = update_factor * saturated / saturation;
  int target = derived(pair.zeros, pair.ones);
  return static_cast<int>((old_prob * (256 - factor) + target * factor + 128) >> 8);
}

// Leaf counts of a tree group: leaf l is field l mod 5 of word first + l / 5
int64_t leaf(int first, int index) { return field(first + index / 5, index % 5); }

Pair tree_pair(int first, std::initializer_list<int> zeros, std::initializer_list<int> ones) {
  Pair pair{0, 0};
  for (int index : zeros) pair.zeros += leaf(first, index);
  for (int index : ones) pair.ones += leaf(first, index);
  return pair;
}

// How the compressed header of an inter frame codes a probability
enum Coding { kNotCoded, kDiffCoded, kLiteral7 };

// The 7-bit update of a motion vector probability: only odd values are sent
Choice choose_mv(int old_prob, Pair pair) {
  int value = derived(pair.zeros, pair.ones) | 1;
  Choice choice{false, value, value >> 1, 0};
  if (value == old_prob) return choice;
  choice.gain = pair.zeros * (cost(old_prob) - cost(value)) +
                pair.ones * (cost(256 - old_prob) - cost(256 - value)) - 1530 - 7 * 256;
  choice.candidate = choice.gain > 0;
  return choice;
}

// Every probability past the coefficients with its counts and its coding,
// from the unit document's tables
template <typename Visit>
void inter_groups(Visit visit) {
  Coding coding = kDiffCoded;
  auto set = [&](int offset, Pair pair) { visit(offset, pair, coding); };
  auto four_leaves = [&](int offset, int word) {
    set(offset, tree_pair(word, {0}, {1, 2, 3}));
    set(offset + 1, tree_pair(word, {1}, {2, 3}));
    set(offset + 2, tree_pair(word, {2}, {3}));
  };
  // DC 0, V 1, H 2, D45 3, D135 4, D117 5, D153 6, D207 7, D63 8, TM 9
  auto intra_modes = [&](int offset, int word) {
    set(offset + 0, tree_pair(word, {0}, {1, 2, 3, 4, 5, 6, 7, 8, 9}));
    set(offset + 1, tree_pair(word, {9}, {1, 2, 3, 4, 5, 6, 7, 8}));
    set(offset + 2, tree_pair(word, {1}, {2, 3, 4, 5, 6, 7, 8}));
    set(offset + 3, tree_pair(word, {2, 4, 5}, {3, 6, 7, 8}));
    set(offset + 4, tree_pair(word, {2}, {4, 5}));
    set(offset + 5, tree_pair(word, {4}, {5}));
    set(offset + 6, tree_pair(word, {3}, {6, 7, 8}));
    set(offset + 7, tree_pair(word, {8}, {6, 7}));
    set(offset + 8, tree_pair(word, {6}, {7}));
  };
  for (int ctx = 0; ctx < 7; ctx++) {
    int offset = 1743 + 3 * ctx;
    int word = 639 + ctx;
    set(offset, tree_pair(word, {2}, {0, 1, 3}));
    set(offset + 1, tree_pair(word, {0}, {1, 3}));
    set(offset + 2, tree_pair(word, {1}, {3}));
  }
  for (int ctx = 0; ctx < 4; ctx++) set(1772 + ctx, tree_pair(625 + ctx, {0}, {1}));
  for (int index = 0; index < 10; index++) set(1781 + index, tree_pair(629 + index, {0}, {1}));
  for (int group = 0; group < 4; group++) intra_modes(1796 + 9 * group, 595 + 2 * group);
  coding = kNotCoded;
  for (int y_mode = 0; y_mode < 10; y_mode++) intra_modes(1832 + 9 * y_mode, 603 + 2 * y_mode);
  coding = kDiffCoded;
  for (int ctx = 0; ctx < 16; ctx++) four_leaves(1922 + 3 * ctx, 579 + ctx);
  coding = kLiteral7;
  four_leaves(1970, 646);
  for (int comp = 0; comp < 2; comp++) {
    int base = 647 + 13 * comp;
    set(1973 + comp, tree_pair(base, {0}, {1}));
    int classes = 1975 + 10 * comp;
    int word = base + 1;
    set(classes + 0, tree_pair(word, {0}, {1, 2, 3, 4, 5, 6, 7, 8, 9, 10}));
    set(classes + 1, tree_pair(word, {1}, {2, 3, 4, 5, 6, 7, 8, 9, 10}));
    set(classes + 2, tree_pair(word, {2, 3}, {4, 5, 6, 7, 8, 9, 10}));
    set(classes + 3, tree_pair(word, {2}, {3}));
    set(classes + 4, tree_pair(word, {4, 5}, {6, 7, 8, 9, 10}));
    set(classes + 5, tree_pair(word, {4}, {5}));
    set(classes + 6, tree_pair(word, {6}, {7, 8, 9, 10}));
    set(classes + 7, tree_pair(word, {7, 8}, {9, 10}));
    set(classes + 8, tree_pair(word, {7}, {8}));
    set(classes + 9, tree_pair(word, {9}, {10}));
    set(1995 + comp, tree_pair(base + 4, {0}, {1}));
    for (int bit = 0; bit < 10; bit++) {
      int f = 2 * (bit % 2);
      set(1997 + 10 * comp + bit, {field(base + 5 + bit / 2, f), field(base + 5 + bit / 2, f + 1)});
    }
    for (int index = 0; index < 2; index++) four_leaves(2017 + 6 * comp + 3 * index, base + 10 + index);
    four_leaves(2029 + 3 * comp, base + 12);
  }
}

}  // namespace

extern "C" void per_set_pre(int index, int value) { g_pre[index] = value; }

extern "C" void per_set_count(int word, int index, int value) {
  g_count[word * 5 + index] = static_cast<uint32_t>(value);
}

extern "C" void per_clear_counts() {
  for (auto &count : g_count) count = 0;
}

extern "C" void per_run(int adaptation, int after_key, int inter) {
  int update_factor = after_key ? 128 : 112;
  g_cur = g_pre;
  for (auto &entry : g_upd) entry = 0;

  // Coefficient probabilities by transform size
  for (int tx = 0; tx < 4; tx++) {
    int64_t savings = 0;
    std::vector<int> offsets;
    std::vector<Choice> choices;
    for (int ptype = 0; ptype < 2; ptype++) {
      for (int ref = 0; ref < 2; ref++) {
        for (int band = 0; band < 6; band++) {
          for (int ctx = 0; ctx < (band == 0 ? 3 : 6); ctx++) {
            int word = (((tx * 2 + ptype) * 2 + ref) * 6 + band) * 6 + ctx;
            for (int node = 0; node < 3; node++) {
              int offset = kCoefOfs + 3 * word + node;
              Choice choice = choose(g_pre[offset], coef_pair(word, node));
              if (choice.candidate) savings += choice.gain;
              offsets.push_back(offset);
              choices.push_back(choice);
            }
          }
        }
      }
    }
    g_upd_tx[tx] = savings > 396 * cost(252);
    for (size_t i = 0; i < offsets.size(); i++) {
      if (g_upd_tx[tx] && choices[i].candidate) {
        g_cur[offsets[i]] = choices[i].value;
        g_upd[offsets[i]] = 256 | choices[i].code;
      }
    }
  }

  // Skip probabilities
  for (int ctx = 0; ctx < 3; ctx++) {
    int offset = kSkipOfs + ctx;
    Choice choice = choose(g_pre[offset], {field(576 + ctx, 0), field(576 + ctx, 1)});
    if (choice.candidate) {
      g_cur[offset] = choice.value;
      g_upd[offset] = 256 | choice.code;
    }
  }

  // Mode and motion vector probabilities of inter frames
  if (inter) {
    inter_groups([](int offset, Pair pair, Coding coding) {
      if (coding == kNotCoded) return;
      Choice choice =
          coding == kLiteral7 ? choose_mv(g_pre[offset], pair) : choose(g_pre[offset], pair);
      if (choice.candidate) {
        g_cur[offset] = choice.value;
        g_upd[offset] = 256 | choice.code;
      }
    });
  }

  // Pending context
  g_pend = g_cur;
  if (adaptation) {
    for (int word = 0; word < 576; word++) {
      int band = (word / 6) % 6;
      int ctx = word % 6;
      if (band == 0 && ctx >= 3) continue;
      for (int node = 0; node < 3; node++) {
        int offset = kCoefOfs + 3 * word + node;
        g_pend[offset] = adapt(g_pre[offset], coef_pair(word, node), update_factor);
      }
    }
    if (inter) {
      for (int ctx = 0; ctx < 3; ctx++) {
        g_pend[kSkipOfs + ctx] = adapt(g_pre[kSkipOfs + ctx], tree_pair(576 + ctx, {0}, {1}), 128, 20);
      }
      inter_groups([](int offset, Pair pair, Coding) {
        g_pend[offset] = adapt(g_pre[offset], pair, 128, 20);
      });
    }
  }
}

extern "C" int per_cur(int index) { return g_cur[index]; }
extern "C" int per_pend(int index) { return g_pend[index]; }
extern "C" int per_upd(int index) { return g_upd[index]; }
extern "C" int per_upd_tx(int size) { return g_upd_tx[size]; }

// Decoder side of an update, as the decoder's update_prob reads it, for the
// writer test
extern "C" int per_inv_remap(int code, int old_prob) {
  std::vector<int> table;
  for (int step = 0; step < 20; step++) table.push_back(7 + 13 * step);
  for (int value = 1; value <= 254; value++) {
    if (value % 13 != 7) table.push_back(value);
  }
  table.push_back(253);
  int v = table[code];
  auto inv_recenter = [](int value, int m) {
    if (value > 2 * m) return value;
    return (value & 1) ? m - ((value + 1) >> 1) : m + (value >> 1);
  };
  return old_prob <= 128 ? 1 + inv_recenter(v, old_prob - 1) : 255 - inv_recenter(v, 255 - old_prob);
}

// Frame probabilities before the updates, for the compressed-header test
extern "C" int per_pre(int index) { return g_pre[index]; }
