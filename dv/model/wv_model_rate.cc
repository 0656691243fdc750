// ============================================================================
// wv_model_rate.cc : rate of coded blocks from the cost tables
// ============================================================================

#include <algorithm>
#include <cstdlib>

#include "wv_model.h"
#include "wv_model_md.h"

namespace wv {

// ----------------------------------------------------------------------------
// Coefficient rate of one transform block
// ----------------------------------------------------------------------------

static int band_of(int tx_size, int position) {
    static const int kBand4x4[16] = {0, 1, 1, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 5, 5, 5};
    if (tx_size == kTx4x4) {
        return kBand4x4[position];
    }
    if (position == 0) return 0;
    if (position <= 2) return 1;
    if (position <= 5) return 2;
    if (position <= 9) return 3;
    if (position <= 20) return 4;
    return 5;
}

static int energy_class(int level) {
    level = std::abs(level);
    if (level <= 2) return level;
    if (level <= 4) return 3;
    if (level <= 10) return 4;
    return 5;
}

// Sign and extra bits of a level, which the table entries leave out
static int level_bits_rate(int level) {
    static const int kCatBase[6] = {5, 7, 11, 19, 35, 67};
    static const int kCatBits[6] = {1, 2, 3, 4, 5, 14};
    static const uint8_t kCatProbs[6][14] = {
        {159},
        {165, 145},
        {173, 148, 140},
        {176, 155, 140, 135},
        {180, 157, 141, 134, 130},
        {254, 254, 254, 252, 249, 243, 230, 196, 177, 153, 140, 133, 130, 129},
    };
    const int magnitude = std::abs(level);
    if (magnitude == 0) {
        return 0;
    }
    int rate = 256;
    const int token = token_of_level(magnitude);
    if (token >= 5) {
        const int cat = token - 5;
        const int extra = magnitude - kCatBase[cat];
        for (int b = 0; b < kCatBits[cat]; b++) {
            rate += bit_cost(kCatProbs[cat][b], (extra >> (kCatBits[cat] - 1 - b)) & 1);
        }
    }
    return rate;
}

int64_t txb_rate(const CostTables &costs, const int16_t *level, int tx_size, int tx_type,
                 int plane, int nz_ctx, int eob, int is_inter) {
    const int count = 16 << (2 * tx_size);
    const ScanOrder &order = scan_order(tx_size, tx_type);
    const int base = (tx_size * 2 + (plane ? 1 : 0)) * 2 + is_inter;

    auto context_at = [&](int c) {
        if (c == 0) {
            return nz_ctx;
        }
        const int a = order.neighbors[2 * c];
        const int b = order.neighbors[2 * c + 1];
        return (1 + energy_class(level[a]) + energy_class(level[b])) >> 1;
    };

    int64_t rate = 0;
    for (int c = 0; c < eob; c++) {
        const int value = level[order.scan[c]];
        const int ctx = (base * 6 + band_of(tx_size, c)) * 6 + context_at(c);
        const bool after_zero = c > 0 && level[order.scan[c - 1]] == 0;
        const int token = token_of_level(value);
        rate += costs.at(kCostCoefBase + ctx * 32 + (after_zero ? 17 : 1) + token);
        rate += level_bits_rate(value);
    }
    if (eob < count) {
        const int ctx = (base * 6 + band_of(tx_size, eob)) * 6 + context_at(eob);
        rate += costs.at(kCostCoefBase + ctx * 32);
    }
    return std::min<int64_t>(rate, kTxbRateMax);
}

// ----------------------------------------------------------------------------
// Rate of coded items
// ----------------------------------------------------------------------------

// Nodes at a frame edge take the edge entries, and a node with neither rows
// nor columns codes nothing
int md_partition_rate(const CostTables &costs, const Item &part) {
    switch (part.part_code) {
    case 0:
        return costs.at(kCostPartitionBase + part.part_ctx * 4 + part.partition);
    case 1:
        return costs.at(kCostPartitionEdgeBase + part.part_ctx * 4 +
                        (part.partition == kPartSplit ? 1 : 0));
    case 2:
        return costs.at(kCostPartitionEdgeBase + part.part_ctx * 4 +
                        (part.partition == kPartSplit ? 3 : 2));
    default:
        return 0;
    }
}

}  // namespace wv

// ----------------------------------------------------------------------------
// C entry point for unit testbenches
// ----------------------------------------------------------------------------

extern "C" {

// Rate field of the transform unit for one block under the keyframe tables,
// levels in raster order. Returns -1 for a field out of range.
int wv_model_txb_rate(int tx_size, int tx_type, int plane, int nz_ctx, int is_inter,
                      const short *levels) {
    static wv::CostTables tables;
    static bool built = false;
    if (!built) {
        wv::init_tables();
        wv::ProbContext context;
        context.set_defaults();
        tables.build(context);
        built = true;
    }
    if (tx_size < 0 || tx_size > 3 || tx_type < 0 || tx_type > 3 || nz_ctx < 0 || nz_ctx > 2 ||
        is_inter < 0 || is_inter > 1) {
        return -1;
    }
    const int count = 16 << (2 * tx_size);
    const wv::ScanOrder &order = wv::scan_order(tx_size, tx_type);
    int eob = 0;
    for (int c = count - 1; c >= 0; c--) {
        if (levels[order.scan[c]] != 0) {
            eob = c + 1;
            break;
        }
    }
    return static_cast<int>(wv::txb_rate(tables, reinterpret_cast<const int16_t *>(levels),
                                         tx_size, tx_type, plane, nz_ctx, eob, is_inter));
}

}
