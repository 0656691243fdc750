// ============================================================================
// wv_model_delta.cc : compressed-header probability updates
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "wv_model.h"
#include "wv_model_bool.h"

namespace wv {

// ----------------------------------------------------------------------------
// Delta coding of one probability
// ----------------------------------------------------------------------------

static const int kDiffUpdateProb = 252;

// The decoder's inverse map: 7 + 13k first, then every other value from 1
// to 253 in order, and 253 once more
static const uint8_t *inv_map_table() {
    static uint8_t table[255];
    static bool built = false;
    if (!built) {
        int n = 0;
        for (int k = 0; k < 20; k++) {
            table[n++] = static_cast<uint8_t>(7 + 13 * k);
        }
        for (int v = 1; v <= 253; v++) {
            if ((v - 7) % 13 != 0) {
                table[n++] = static_cast<uint8_t>(v);
            }
        }
        table[n++] = 253;
        built = true;
    }
    return table;
}

static int inv_recenter_nonneg(int v, int m) {
    if (v > 2 * m) {
        return v;
    }
    return (v & 1) ? m - ((v + 1) >> 1) : m + (v >> 1);
}

// The probability the decoder derives from coded index d and the old value
int delta_decode(int d, int old_prob) {
    const int v = inv_map_table()[d];
    const int m = old_prob - 1;
    if (2 * m <= 255) {
        return 1 + inv_recenter_nonneg(v, m);
    }
    return 255 - inv_recenter_nonneg(v, 254 - m);
}

// Index the decoder maps back to new_prob, found by trying every index
int delta_index(int new_prob, int old_prob) {
    for (int d = 0; d < 254; d++) {
        if (delta_decode(d, old_prob) == new_prob) {
            return d;
        }
    }
    std::fprintf(stderr, "wv_model: no delta index for %d from %d\n", new_prob, old_prob);
    std::abort();
}

// Bits of the term-subexp code of index d, all at probability 128
int delta_bits(int d) {
    if (d < 16) return 5;
    if (d < 32) return 6;
    if (d < 64) return 8;
    return (d - 64 < 65) ? 10 : 11;
}

static void put_term_subexp(BoolEncoder &coder, int d) {
    if (d < 16) {
        coder.put(0, 128);
        coder.put_literal(d, 4);
        return;
    }
    coder.put(1, 128);
    if (d < 32) {
        coder.put(0, 128);
        coder.put_literal(d - 16, 4);
        return;
    }
    coder.put(1, 128);
    if (d < 64) {
        coder.put(0, 128);
        coder.put_literal(d - 32, 5);
        return;
    }
    coder.put(1, 128);
    const int v = d - 64;
    if (v < 65) {
        coder.put_literal(v, 7);
    } else {
        coder.put_literal((v + 65) >> 1, 7);
        coder.put((v + 65) & 1, 128);
    }
}

static void put_diff_update(BoolEncoder &coder, int old_prob, int new_prob) {
    if (old_prob == new_prob) {
        coder.put(0, kDiffUpdateProb);
        return;
    }
    coder.put(1, kDiffUpdateProb);
    put_term_subexp(coder, delta_index(new_prob, old_prob));
}

// ----------------------------------------------------------------------------
// Update choice
// ----------------------------------------------------------------------------

// Cost of a zero at probability p in 1/256 bit
int zero_cost(int p) {
    static int table[256];
    static bool built = false;
    if (!built) {
        table[0] = 0;
        for (int q = 1; q < 256; q++) {
            table[q] = static_cast<int>(std::lround(-256.0 * std::log2(q / 256.0)));
        }
        built = true;
    }
    return table[p];
}

int count_probability(uint32_t n0, uint32_t n1) {
    const uint64_t den = static_cast<uint64_t>(n0) + n1;
    if (den == 0) {
        return 128;
    }
    const uint64_t raw = (256 * static_cast<uint64_t>(n0) + den / 2) / den;
    return static_cast<int>(std::min<uint64_t>(255, std::max<uint64_t>(1, raw)));
}

// Gain of updating old_prob to the count-derived value, in 1/256 bit. The
// flag of 1 costs C(4) - C(252) = 1530 over a flag of 0.
int64_t update_gain(int old_prob, uint32_t n0, uint32_t n1, int &new_prob) {
    const int kFlagCost = 1530;
    new_prob = count_probability(n0, n1);
    if (new_prob == old_prob) {
        return 0;
    }
    const int d = delta_index(new_prob, old_prob);
    return static_cast<int64_t>(n0) * (zero_cost(old_prob) - zero_cost(new_prob)) +
           static_cast<int64_t>(n1) * (zero_cost(256 - old_prob) - zero_cost(256 - new_prob)) -
           kFlagCost - 256 * delta_bits(d);
}

// A motion vector probability is sent as seven bits w and read back as
// 2 * w + 1, so the candidate is the count-derived value made odd
int64_t mv_update_gain(int old_prob, uint32_t n0, uint32_t n1, int &new_prob) {
    const int kFlagCost = 1530;
    const int kLiteralCost = 1792;
    new_prob = count_probability(n0, n1) | 1;
    if (new_prob == old_prob) {
        return 0;
    }
    return static_cast<int64_t>(n0) * (zero_cost(old_prob) - zero_cost(new_prob)) +
           static_cast<int64_t>(n1) * (zero_cost(256 - old_prob) - zero_cost(256 - new_prob)) -
           kFlagCost - kLiteralCost;
}

// Inter-frame entries in the order of the compressed header
const std::vector<int> &inter_header_offsets() {
    static std::vector<int> order;
    if (order.empty()) {
        auto range = [&](int first, int last) {
            for (int offset = first; offset <= last; offset++) {
                order.push_back(offset);
            }
        };
        range(1743, 1763);      // inter mode
        range(1772, 1775);      // intra_inter
        range(1781, 1790);      // single_ref
        range(1796, 1831);      // y mode
        for (int bsl = 3; bsl >= 0; bsl--) {
            range(kProbOfsPartition + 12 * bsl, kProbOfsPartition + 12 * bsl + 11);
        }
        range(1970, 1972);      // MV joint
        for (int c = 0; c < 2; c++) {
            order.push_back(1973 + c);
            range(1975 + 10 * c, 1984 + 10 * c);
            order.push_back(1995 + c);
            range(1997 + 10 * c, 2006 + 10 * c);
        }
        for (int c = 0; c < 2; c++) {
            range(2017 + 6 * c, 2022 + 6 * c);
            range(2029 + 3 * c, 2031 + 3 * c);
        }
    }
    return order;
}

// Coefficient pairs by node: (f3, f4 - f3), (f0, f1 + f2), (f1, f2)
void coef_branch_counts(const std::vector<uint32_t> &counts, int word, int node, uint32_t &n0,
                        uint32_t &n1) {
    const uint32_t *f = &counts[word * kCountFields];
    if (node == 0) {
        n0 = f[3];
        n1 = f[4] - f[3];
    } else if (node == 1) {
        n0 = f[0];
        n1 = f[1] + f[2];
    } else {
        n0 = f[1];
        n1 = f[2];
    }
}

void choose_updates(const ProbContext &loaded, const std::vector<uint32_t> &counts, bool inter,
                    ProbUpdates &updates) {
    // The 396 update flags of 0 of one transform size cost 396 * C(252)
    const int64_t kSizeFlagCost = 2376;
    updates.inter = inter ? 1 : 0;
    updates.before = loaded;
    updates.after = loaded;

    for (int tx = 0; tx < 4; tx++) {
        int64_t savings = 0;
        for (int pass = 0; pass < 2; pass++) {
            for (int ptype = 0; ptype < 2; ptype++) {
                for (int ref = 0; ref < 2; ref++) {
                    for (int band = 0; band < 6; band++) {
                        for (int ctx = 0; ctx < (band == 0 ? 3 : 6); ctx++) {
                            const int word = (((tx * 2 + ptype) * 2 + ref) * 6 + band) * 6 + ctx;
                            const uint8_t *old_probs = loaded.coef[tx][ptype][ref][band][ctx];
                            uint8_t *new_probs = updates.after.coef[tx][ptype][ref][band][ctx];
                            for (int node = 0; node < 3; node++) {
                                uint32_t n0 = 0;
                                uint32_t n1 = 0;
                                int value = 0;
                                coef_branch_counts(counts, word, node, n0, n1);
                                const int64_t gain = update_gain(old_probs[node], n0, n1, value);
                                if (value == old_probs[node] || gain <= 0) {
                                    continue;
                                }
                                if (pass == 0) {
                                    savings += gain;
                                } else {
                                    new_probs[node] = static_cast<uint8_t>(value);
                                }
                            }
                        }
                    }
                }
            }
            updates.coef_update[tx] = savings > kSizeFlagCost ? 1 : 0;
            if (!updates.coef_update[tx]) {
                break;
            }
        }
    }

    for (int k = 0; k < 3; k++) {
        const uint32_t *f = &counts[(kCountSkipWord + k) * kCountFields];
        int value = 0;
        const int old_prob = loaded.skip[k];
        const int64_t gain = update_gain(old_prob, f[0], f[1], value);
        if (value != old_prob && gain > 0) {
            updates.after.skip[k] = static_cast<uint8_t>(value);
        }
    }
    if (!inter) {
        return;
    }

    // Every inter-frame probability is decided on its own gain
    std::vector<BranchPair> pairs;
    inter_branch_counts(counts, pairs);
    for (int offset : inter_header_offsets()) {
        const int old_prob = loaded.at(offset)[0];
        const uint32_t n0 = static_cast<uint32_t>(pairs[offset].n0);
        const uint32_t n1 = static_cast<uint32_t>(pairs[offset].n1);
        int value = 0;
        const int64_t gain = is_mv_offset(offset) ? mv_update_gain(old_prob, n0, n1, value)
                                                  : update_gain(old_prob, n0, n1, value);
        if (value != old_prob && gain > 0) {
            updates.after.at(offset)[0] = static_cast<uint8_t>(value);
        }
    }
}

// ----------------------------------------------------------------------------
// Compressed header
// ----------------------------------------------------------------------------

std::vector<uint8_t> compressed_header(const ProbUpdates &updates) {
    BoolEncoder coder;
    coder.put_literal(3, 2);    // tx_mode ALLOW_32X32
    coder.put(0, 128);          // not TX_MODE_SELECT

    for (int tx = 0; tx < 4; tx++) {
        coder.put(updates.coef_update[tx], 128);
        if (!updates.coef_update[tx]) {
            continue;
        }
        for (int ptype = 0; ptype < 2; ptype++) {
            for (int ref = 0; ref < 2; ref++) {
                for (int band = 0; band < 6; band++) {
                    for (int ctx = 0; ctx < (band == 0 ? 3 : 6); ctx++) {
                        const uint8_t *old_probs = updates.before.coef[tx][ptype][ref][band][ctx];
                        const uint8_t *new_probs = updates.after.coef[tx][ptype][ref][band][ctx];
                        for (int node = 0; node < 3; node++) {
                            put_diff_update(coder, old_probs[node], new_probs[node]);
                        }
                    }
                }
            }
        }
    }

    for (int k = 0; k < 3; k++) {
        put_diff_update(coder, updates.before.skip[k], updates.after.skip[k]);
    }

    // Inter-frame groups. reference_select and the filter updates are absent.
    if (updates.inter) {
        for (int offset : inter_header_offsets()) {
            const int old_prob = updates.before.at(offset)[0];
            const int new_prob = updates.after.at(offset)[0];
            if (!is_mv_offset(offset)) {
                put_diff_update(coder, old_prob, new_prob);
            } else if (old_prob == new_prob) {
                coder.put(0, kDiffUpdateProb);
            } else {
                coder.put(1, kDiffUpdateProb);
                coder.put_literal(new_prob >> 1, 7);
            }
        }
    }

    if (!coder.finish()) {
        std::fprintf(stderr, "wv_model: the header flush dropped a nonzero byte\n");
        std::abort();
    }
    return coder.bytes();
}

}  // namespace wv
