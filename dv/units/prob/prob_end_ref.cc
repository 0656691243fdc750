// =============================================================================
// prob_end_ref.cc : frame-end reference written from the unit document
// =============================================================================

#include <cmath>
#include <cstdint>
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

int adapt(int old_prob, Pair pair, int update_factor) {
  int64_t total = pair.zeros + pair.ones;
  int64_t saturated = total < 24 ? total : 24;
  int64_t factor = update_factor * saturated / 24;
  int target = derived(pair.zeros, pair.ones);
  return static_cast<int>((old_prob * (256 - factor) + target * factor + 128) >> 8);
}

}  // namespace

extern "C" void per_set_pre(int index, int value) { g_pre[index] = value; }

extern "C" void per_set_count(int word, int index, int value) {
  g_count[word * 5 + index] = static_cast<uint32_t>(value);
}

extern "C" void per_clear_counts() {
  for (auto &count : g_count) count = 0;
}

extern "C" void per_run(int adaptation, int after_key) {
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
