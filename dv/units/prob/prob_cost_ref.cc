// =============================================================================
// prob_cost_ref.cc : bit-cost table reference for the unit test
// =============================================================================

#include <cmath>
#include <cstdint>

#include "../bsw/vp9_tables.h"

namespace {

// Flat offsets of the context, as the probability engine lays it out
constexpr int kOfsCoef = 12;
constexpr int kOfsSkip = 1740;
constexpr int kOfsYMode = 1796;
constexpr int kOfsUvMode = 1832;
constexpr int kOfsPartition = 1922;
constexpr int kOfsInterMode = 1743;
constexpr int kOfsIntraInter = 1772;
constexpr int kOfsSingleRef = 1781;
constexpr int kOfsMvJoint = 1970;
constexpr int kOfsMvSign = 1973;
constexpr int kOfsMvClass = 1975;
constexpr int kOfsMvClass0 = 1995;
constexpr int kOfsMvBits = 1997;
constexpr int kOfsMvClass0Fp = 2017;
constexpr int kOfsMvFp = 2029;

uint8_t g_ctx[2048];
bool g_intra = true;

int BitCost(int prob) {
  if (prob == 0) prob = 1;
  return static_cast<int>(std::floor(256.0 * (8.0 - std::log2(static_cast<double>(prob))) + 0.5));
}

int Zero(int prob) { return BitCost(prob); }
int One(int prob) { return BitCost(256 - prob); }

// A path is a list of (node, bit) pairs
struct Step {
  int node;
  int bit;
};

int PathCost(const uint8_t* probs, const Step* steps, int count) {
  int total = 0;
  for (int i = 0; i < count; ++i) {
    total += steps[i].bit ? One(probs[steps[i].node]) : Zero(probs[steps[i].node]);
  }
  return total;
}

// Intra mode tree paths, specification mode order
int ModeCost(const uint8_t* probs, int mode) {
  static const Step kDc[] = {{0, 0}};
  static const Step kV[] = {{0, 1}, {1, 1}, {2, 0}};
  static const Step kH[] = {{0, 1}, {1, 1}, {2, 1}, {3, 0}, {4, 0}};
  static const Step kD45[] = {{0, 1}, {1, 1}, {2, 1}, {3, 1}, {6, 0}};
  static const Step kD135[] = {{0, 1}, {1, 1}, {2, 1}, {3, 0}, {4, 1}, {5, 0}};
  static const Step kD117[] = {{0, 1}, {1, 1}, {2, 1}, {3, 0}, {4, 1}, {5, 1}};
  static const Step kD153[] = {{0, 1}, {1, 1}, {2, 1}, {3, 1}, {6, 1}, {7, 1}, {8, 0}};
  static const Step kD207[] = {{0, 1}, {1, 1}, {2, 1}, {3, 1}, {6, 1}, {7, 1}, {8, 1}};
  static const Step kD63[] = {{0, 1}, {1, 1}, {2, 1}, {3, 1}, {6, 1}, {7, 0}};
  static const Step kTm[] = {{0, 1}, {1, 0}};
  switch (mode) {
    case 0: return PathCost(probs, kDc, 1);
    case 1: return PathCost(probs, kV, 3);
    case 2: return PathCost(probs, kH, 5);
    case 3: return PathCost(probs, kD45, 5);
    case 4: return PathCost(probs, kD135, 6);
    case 5: return PathCost(probs, kD117, 6);
    case 6: return PathCost(probs, kD153, 7);
    case 7: return PathCost(probs, kD207, 7);
    case 8: return PathCost(probs, kD63, 6);
    default: return PathCost(probs, kTm, 2);
  }
}

void YModeProbs(int ctx, uint8_t* probs) {
  for (int node = 0; node < 9; ++node) {
    // Inter frames: size group 1 in every context row
    probs[node] = g_intra ? vp9t_kf_y_mode[ctx * 9 + node] : g_ctx[kOfsYMode + 9 + node];
  }
}

void UvModeProbs(int y_mode, uint8_t* probs) {
  for (int node = 0; node < 9; ++node) {
    probs[node] = g_intra ? vp9t_kf_uv_mode[y_mode * 9 + node] : g_ctx[kOfsUvMode + y_mode * 9 + node];
  }
}

void PartitionProbs(int ctx, uint8_t* probs) {
  for (int node = 0; node < 3; ++node) {
    probs[node] = g_intra ? vp9t_kf_partition[ctx * 3 + node] : g_ctx[kOfsPartition + ctx * 3 + node];
  }
}

// Trees of four leaves on a chain of three nodes (joint, class0_fp, fp)
int ChainCost(const uint8_t* probs, int leaf) {
  static const Step kLeaf[4][3] = {{{0, 0}}, {{0, 1}, {1, 0}}, {{0, 1}, {1, 1}, {2, 0}}, {{0, 1}, {1, 1}, {2, 1}}};
  static const int kLen[4] = {1, 2, 3, 3};
  return PathCost(probs, kLeaf[leaf], kLen[leaf]);
}

// Inter mode tree, NEARESTMV 0, NEARMV 1, ZEROMV 2, NEWMV 3
int InterModeCost(const uint8_t* probs, int mode) {
  static const int kLeaf[4] = {1, 2, 0, 3};
  return ChainCost(probs, kLeaf[mode]);
}

// MV class tree
int ClassCost(const uint8_t* probs, int mv_class) {
  static const Step kPaths[11][7] = {
      {{0, 0}},
      {{0, 1}, {1, 0}},
      {{0, 1}, {1, 1}, {2, 0}, {3, 0}},
      {{0, 1}, {1, 1}, {2, 0}, {3, 1}},
      {{0, 1}, {1, 1}, {2, 1}, {4, 0}, {5, 0}},
      {{0, 1}, {1, 1}, {2, 1}, {4, 0}, {5, 1}},
      {{0, 1}, {1, 1}, {2, 1}, {4, 1}, {6, 0}},
      {{0, 1}, {1, 1}, {2, 1}, {4, 1}, {6, 1}, {7, 0}, {8, 0}},
      {{0, 1}, {1, 1}, {2, 1}, {4, 1}, {6, 1}, {7, 0}, {8, 1}},
      {{0, 1}, {1, 1}, {2, 1}, {4, 1}, {6, 1}, {7, 1}, {9, 0}},
      {{0, 1}, {1, 1}, {2, 1}, {4, 1}, {6, 1}, {7, 1}, {9, 1}},
  };
  static const int kLen[11] = {1, 2, 4, 4, 5, 5, 5, 7, 7, 7, 7};
  return PathCost(probs, kPaths[mv_class], kLen[mv_class]);
}

int BinCost(int prob, int bit) { return bit ? One(prob) : Zero(prob); }

// Entries of the inter map, written from the address table of the document
int InterEntry(int addr) {
  if (addr >= 20352 && addr < 20380) {
    int ctx = (addr - 20352) / 4;
    return InterModeCost(&g_ctx[kOfsInterMode + 3 * ctx], (addr - 20352) % 4);
  }
  if (addr >= 20384 && addr < 20388) return ChainCost(&g_ctx[kOfsMvJoint], addr - 20384);
  if (addr >= 20416 && addr < 20544) {
    int comp = (addr - 20416) / 64;
    int r = (addr - 20416) % 64;
    if (r < 2) return BinCost(g_ctx[kOfsMvSign + comp], r);
    if (r < 13) return ClassCost(&g_ctx[kOfsMvClass + 10 * comp], r - 2);
    if (r < 15) return BinCost(g_ctx[kOfsMvClass0 + comp], r - 13);
    if (r >= 16 && r < 24) {
      int d = (r - 16) / 4;
      return ChainCost(&g_ctx[kOfsMvClass0Fp + 6 * comp + 3 * d], (r - 16) % 4);
    }
    if (r >= 24 && r < 28) return ChainCost(&g_ctx[kOfsMvFp + 3 * comp], r - 24);
    if (r >= 32 && r < 52) {
      int bit = (r - 32) / 2;
      return BinCost(g_ctx[kOfsMvBits + 10 * comp + bit], (r - 32) % 2);
    }
    return 0;
  }
  if (addr >= 20544 && addr < 20552) {
    return BinCost(g_ctx[kOfsIntraInter + (addr - 20544) / 2], (addr - 20544) % 2);
  }
  if (addr >= 20552 && addr < 20562) {
    return BinCost(g_ctx[kOfsSingleRef + 2 * ((addr - 20552) / 2)], (addr - 20552) % 2);
  }
  if (addr >= 20562 && addr < 20572) {
    return BinCost(g_ctx[kOfsSingleRef + 2 * ((addr - 20562) / 2) + 1], (addr - 20562) % 2);
  }
  return 0;
}

}  // namespace

extern "C" void prob_cost_ref_set(int index, int value) {
  if (index >= 0 && index < 2048) g_ctx[index] = static_cast<uint8_t>(value);
}

extern "C" void prob_cost_ref_frame(int intra) { g_intra = intra != 0; }

extern "C" int prob_cost_ref_bit(int prob) { return BitCost(prob); }

// Entry at an address of the mode decision map, 0 where none is defined
extern "C" int prob_cost_ref_md(int addr) {
  uint8_t probs[11];
  if (addr >= 18432 && addr < 20032) {
    int ctx = (addr - 18432) / 16;
    int mode = (addr - 18432) % 16;
    if (mode >= 10) return 0;
    YModeProbs(ctx, probs);
    return ModeCost(probs, mode);
  }
  if (addr >= 20032 && addr < 20192) {
    int y_mode = (addr - 20032) / 16;
    int mode = (addr - 20032) % 16;
    if (mode >= 10) return 0;
    UvModeProbs(y_mode, probs);
    return ModeCost(probs, mode);
  }
  if (addr >= 20192 && addr < 20256) {
    int ctx = (addr - 20192) / 4;
    int part = (addr - 20192) % 4;
    PartitionProbs(ctx, probs);
    static const Step kNone[] = {{0, 0}};
    static const Step kHorz[] = {{0, 1}, {1, 0}};
    static const Step kVert[] = {{0, 1}, {1, 1}, {2, 0}};
    static const Step kSplit[] = {{0, 1}, {1, 1}, {2, 1}};
    switch (part) {
      case 0: return PathCost(probs, kNone, 1);
      case 1: return PathCost(probs, kHorz, 2);
      case 2: return PathCost(probs, kVert, 3);
      default: return PathCost(probs, kSplit, 3);
    }
  }
  if (addr >= 20256 && addr < 20262) {
    int ctx = (addr - 20256) / 2;
    int bit = (addr - 20256) % 2;
    int prob = g_ctx[kOfsSkip + ctx];
    return bit ? One(prob) : Zero(prob);
  }
  if (addr >= 20288 && addr < 20352) {
    int ctx = (addr - 20288) / 4;
    int edge = (addr - 20288) % 4;
    PartitionProbs(ctx, probs);
    int node = (edge < 2) ? 1 : 2;
    return (edge & 1) ? One(probs[node]) : Zero(probs[node]);
  }
  if (addr >= 20352) return g_intra ? 0 : InterEntry(addr);
  return 0;
}

// Component of a coefficient context: 0 eob, 1 more, 2 zero, 3 nonzero,
// 4 one, 5 above_one, 6 to 14 tail of TWO to CAT6
extern "C" int prob_cost_ref_coef(int slice, int band, int ctx, int field) {
  int flat = ((slice * 6 + band) * 6 + ctx) * 3;
  uint8_t probs[11];
  probs[0] = g_ctx[kOfsCoef + flat];
  probs[1] = g_ctx[kOfsCoef + flat + 1];
  probs[2] = g_ctx[kOfsCoef + flat + 2];
  for (int node = 0; node < 8; ++node) {
    probs[3 + node] = vp9t_pareto[(probs[2] - 1) * 8 + node];
  }
  static const Step kTails[9][4] = {
      {{3, 0}, {4, 0}},
      {{3, 0}, {4, 1}, {5, 0}},
      {{3, 0}, {4, 1}, {5, 1}},
      {{3, 1}, {6, 0}, {7, 0}},
      {{3, 1}, {6, 0}, {7, 1}},
      {{3, 1}, {6, 1}, {8, 0}, {9, 0}},
      {{3, 1}, {6, 1}, {8, 0}, {9, 1}},
      {{3, 1}, {6, 1}, {8, 1}, {10, 0}},
      {{3, 1}, {6, 1}, {8, 1}, {10, 1}},
  };
  static const int kTailLen[9] = {2, 3, 3, 3, 3, 4, 4, 4, 4};
  switch (field) {
    case 0: return Zero(probs[0]);
    case 1: return One(probs[0]);
    case 2: return Zero(probs[1]);
    case 3: return One(probs[1]);
    case 4: return Zero(probs[2]);
    case 5: return One(probs[2]);
    default: return PathCost(probs, kTails[field - 6], kTailLen[field - 6]);
  }
}
