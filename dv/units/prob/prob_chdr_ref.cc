// =============================================================================
// prob_chdr_ref.cc : compressed header parsed back in the decoder's order
// =============================================================================

#include <cstdio>
#include <vector>

extern "C" int per_pre(int index);
extern "C" int per_cur(int index);
extern "C" int per_upd_tx(int size);

namespace {

struct Bin {
  int value;
  int prob;
};

std::vector<Bin> g_bins;
size_t g_next = 0;
int g_errors = 0;
int g_probs[2048];
int g_mode_updates = 0;
int g_mv_updates = 0;
int g_coef_updates = 0;

void fail(const char *what) {
  g_errors++;
  if (g_errors < 10) std::printf("prob_chdr_ref: %s (bin %zu)\n", what, g_next);
}

// One bin, with the probability the decoder reads it at
int read(int prob) {
  if (g_next >= g_bins.size()) {
    fail("header ends early");
    return 0;
  }
  Bin bin = g_bins[g_next++];
  if (bin.prob != prob) fail("bin coded at the wrong probability");
  return bin.value;
}

int literal(int bits) {
  int value = 0;
  for (int i = 0; i < bits; i++) value = (value << 1) | read(128);
  return value;
}

int inv_recenter_nonneg(int v, int m) {
  if (v > 2 * m) return v;
  return (v & 1) ? m - ((v + 1) >> 1) : m + (v >> 1);
}

// Decoder's inverse map: the coarse steps 7 + 13k, then the rest, then 253
int inv_map(int index) {
  std::vector<int> table;
  for (int k = 0; k < 20; k++) table.push_back(7 + 13 * k);
  for (int v = 1; v < 255; v++) {
    if ((v - 7) % 13 != 0 || v < 7) table.push_back(v);
  }
  table.push_back(253);
  return table[index];
}

int term_subexp() {
  if (!read(128)) return literal(4);
  if (!read(128)) return literal(4) + 16;
  if (!read(128)) return literal(5) + 32;
  int v = literal(7);
  if (v < 65) return v + 64;
  return (v << 1) - 65 + read(128) + 64;
}

void diff_update(int offset, int *counter) {
  if (!read(252)) return;
  int delta = term_subexp();
  int v = inv_map(delta);
  int m = g_probs[offset];
  g_probs[offset] = (m <= 128) ? 1 + inv_recenter_nonneg(v, m - 1)
                               : 255 - inv_recenter_nonneg(v, 255 - m);
  (*counter)++;
}

void mv_update(int offset) {
  if (!read(252)) return;
  g_probs[offset] = (literal(7) << 1) | 1;
  g_mv_updates++;
}

}  // namespace

extern "C" void pcr_clear() {
  g_bins.clear();
  g_next = 0;
}

extern "C" void pcr_bin(int value, int prob) { g_bins.push_back({value, prob}); }

// Parses the bins of one frame and compares the result with P_cur
extern "C" int pcr_check(int inter) {
  g_errors = 0;
  g_next = 0;
  for (int i = 0; i < 2048; i++) g_probs[i] = per_pre(i);

  if (read(128) != 0) fail("marker bit set");
  if (literal(2) != 3 || read(128) != 0) fail("tx_mode is not ALLOW_32X32");

  for (int tx = 0; tx < 4; tx++) {
    int update = read(128);
    if (update != per_upd_tx(tx)) fail("update_probs differs");
    if (!update) continue;
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < 2; j++)
        for (int k = 0; k < 6; k++)
          for (int l = 0; l < (k == 0 ? 3 : 6); l++)
            for (int m = 0; m < 3; m++)
              diff_update(12 + 3 * ((((tx * 2 + i) * 2 + j) * 6 + k) * 6 + l) + m, &g_coef_updates);
  }
  for (int i = 0; i < 3; i++) diff_update(1740 + i, &g_coef_updates);

  if (inter) {
    for (int i = 0; i < 7; i++)
      for (int j = 0; j < 3; j++) diff_update(1743 + 3 * i + j, &g_mode_updates);
    for (int i = 0; i < 4; i++) diff_update(1772 + i, &g_mode_updates);
    for (int i = 0; i < 5; i++) {
      diff_update(1781 + 2 * i, &g_mode_updates);
      diff_update(1781 + 2 * i + 1, &g_mode_updates);
    }
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < 9; j++) diff_update(1796 + 9 * i + j, &g_mode_updates);
    // The decoder walks partition levels from 8x8, stored here as bsl 3
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < 4; j++)
        for (int k = 0; k < 3; k++) diff_update(1922 + 3 * ((3 - i) * 4 + j) + k, &g_mode_updates);
    for (int i = 0; i < 3; i++) mv_update(1970 + i);
    for (int c = 0; c < 2; c++) {
      mv_update(1973 + c);
      for (int j = 0; j < 10; j++) mv_update(1975 + 10 * c + j);
      mv_update(1995 + c);
      for (int j = 0; j < 10; j++) mv_update(1997 + 10 * c + j);
    }
    for (int c = 0; c < 2; c++) {
      for (int j = 0; j < 2; j++)
        for (int k = 0; k < 3; k++) mv_update(2017 + 6 * c + 3 * j + k);
      for (int j = 0; j < 3; j++) mv_update(2029 + 3 * c + j);
    }
  }
  if (g_next != g_bins.size()) fail("bins left after the header");

  for (int i = 0; i < 2048; i++) {
    if (g_probs[i] != per_cur(i)) {
      g_errors++;
      if (g_errors < 10) {
        std::printf("prob_chdr_ref: probability %d parsed as %d, P_cur %d\n", i, g_probs[i],
                    per_cur(i));
      }
    }
  }
  return g_errors;
}

extern "C" int pcr_mode_updates() { return g_mode_updates; }
extern "C" int pcr_mv_updates() { return g_mv_updates; }
extern "C" int pcr_coef_updates() { return g_coef_updates; }
