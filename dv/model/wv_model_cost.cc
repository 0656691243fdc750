// ============================================================================
// wv_model_cost.cc : bit-cost tables from the frame's probabilities
// ============================================================================

#include <cmath>
#include <cstring>

#include "wv_model.h"

namespace wv {

// ----------------------------------------------------------------------------
// Cost of one bool
// ----------------------------------------------------------------------------

int bit_cost(int probability, int bit) {
    static int table[256];
    static bool built = false;
    if (!built) {
        table[0] = 0;
        for (int p = 1; p < 256; p++) {
            table[p] = static_cast<int>(std::lround(-256.0 * std::log2(p / 256.0)));
        }
        built = true;
    }
    return table[bit ? 256 - probability : probability];
}

// ----------------------------------------------------------------------------
// Intra mode tree
// ----------------------------------------------------------------------------

// Node i has children tree[2i] and tree[2i+1]; a value -m ends at mode m
static const int kIntraModeTree[18] = {
    -kDcPred,   2,
    -kTmPred,   4,
    -kVPred,    6,
    8,          12,
    -kHPred,    10,
    -kD135Pred, -kD117Pred,
    -kD45Pred,  14,
    -kD63Pred,  16,
    -kD153Pred, -kD207Pred,
};

static int tree_cost(const int *tree, int value, const uint8_t *probs, int node) {
    for (int bit = 0; bit < 2; bit++) {
        const int child = tree[node + bit];
        if (child <= 0) {
            if (-child == value) {
                return bit_cost(probs[node >> 1], bit);
            }
        } else {
            const int below = tree_cost(tree, value, probs, child);
            if (below >= 0) {
                return bit_cost(probs[node >> 1], bit) + below;
            }
        }
    }
    return -1;
}

int intra_mode_cost(int mode, const uint8_t *probs) {
    return tree_cost(kIntraModeTree, mode, probs, 0);
}

// ----------------------------------------------------------------------------
// Coefficient tokens
// ----------------------------------------------------------------------------

// Token t of 0 to 10 is ZERO, ONE, TWO, THREE, FOUR, CAT1 to CAT6
int token_cost(const uint8_t *p, int token, bool with_more) {
    int cost = with_more ? bit_cost(p[0], 1) : 0;
    if (token == 0) {
        return cost + bit_cost(p[1], 0);
    }
    cost += bit_cost(p[1], 1);
    if (token == 1) {
        return cost + bit_cost(p[2], 0);
    }
    cost += bit_cost(p[2], 1);
    const uint8_t *q = kModelPareto8[p[2]];
    if (token <= 4) {
        cost += bit_cost(q[0], 0);
        if (token == 2) {
            return cost + bit_cost(q[1], 0);
        }
        return cost + bit_cost(q[1], 1) + bit_cost(q[2], token == 4);
    }
    cost += bit_cost(q[0], 1);
    const int cat = token - 5;
    if (cat <= 1) {
        return cost + bit_cost(q[3], 0) + bit_cost(q[4], cat);
    }
    cost += bit_cost(q[3], 1);
    if (cat <= 3) {
        return cost + bit_cost(q[5], 0) + bit_cost(q[6], cat - 2);
    }
    return cost + bit_cost(q[5], 1) + bit_cost(q[7], cat - 4);
}

int token_of_level(int level) {
    level = level < 0 ? -level : level;
    if (level <= 4) return level;
    if (level <= 6) return 5;
    if (level <= 10) return 6;
    if (level <= 18) return 7;
    if (level <= 34) return 8;
    if (level <= 66) return 9;
    return 10;
}

// ----------------------------------------------------------------------------
// Table in the read-port address map
// ----------------------------------------------------------------------------

void CostTables::build(const ProbContext &context, bool inter) {
    entry.assign(kCostEntries, 0);

    // Coefficient contexts in the tokenizer's numbering
    for (int ctx = 0; ctx < 576; ctx++) {
        const int band_ctx = ctx % 36;
        const int group = ctx / 36;
        const uint8_t *p = context.coef[group >> 2][(group >> 1) & 1][group & 1][band_ctx / 6]
                                       [band_ctx % 6];
        entry[kCostCoefBase + ctx * 32] = static_cast<uint16_t>(bit_cost(p[0], 0));
        for (int t = 0; t < 11; t++) {
            entry[kCostCoefBase + ctx * 32 + 1 + t] = static_cast<uint16_t>(token_cost(p, t, true));
            entry[kCostCoefBase + ctx * 32 + 17 + t] = static_cast<uint16_t>(token_cost(p, t, false));
        }
    }

    // Modes: the keyframe tables, or on inter frames the frame's own with
    // size group 1 in every y mode row
    for (int above = 0; above < 10; above++) {
        for (int left = 0; left < 10; left++) {
            const uint8_t *probs =
                inter ? context.at(kProbOfsYMode + 9) : kf_y_mode_probs(above, left);
            for (int m = 0; m < 10; m++) {
                entry[kCostYModeBase + (above * 10 + left) * 16 + m] =
                    static_cast<uint16_t>(intra_mode_cost(m, probs));
            }
        }
    }
    for (int y = 0; y < 10; y++) {
        for (int m = 0; m < 10; m++) {
            entry[kCostUvModeBase + y * 16 + m] =
                static_cast<uint16_t>(intra_mode_cost(
                    m, inter ? context.at(kProbOfsUvMode + 9 * y) : kf_uv_mode_probs(y)));
        }
    }

    // Partitions and skip
    auto partition_probs = [&](int ctx) {
        return inter ? context.at(kProbOfsPartition + 3 * ctx) : kKfPartitionProbs[ctx];
    };
    for (int ctx = 0; ctx < 16; ctx++) {
        const uint8_t *p = partition_probs(ctx);
        entry[kCostPartitionBase + ctx * 4 + 0] = static_cast<uint16_t>(bit_cost(p[0], 0));
        entry[kCostPartitionBase + ctx * 4 + 1] =
            static_cast<uint16_t>(bit_cost(p[0], 1) + bit_cost(p[1], 0));
        entry[kCostPartitionBase + ctx * 4 + 2] =
            static_cast<uint16_t>(bit_cost(p[0], 1) + bit_cost(p[1], 1) + bit_cost(p[2], 0));
        entry[kCostPartitionBase + ctx * 4 + 3] =
            static_cast<uint16_t>(bit_cost(p[0], 1) + bit_cost(p[1], 1) + bit_cost(p[2], 1));
    }
    for (int ctx = 0; ctx < 3; ctx++) {
        for (int s = 0; s < 2; s++) {
            entry[kCostSkipBase + ctx * 2 + s] = static_cast<uint16_t>(bit_cost(context.skip[ctx], s));
        }
    }

    // Partitions at a frame edge: one bit at node 1 or node 2
    for (int ctx = 0; ctx < 16; ctx++) {
        const uint8_t *p = partition_probs(ctx);
        entry[kCostPartitionEdgeBase + ctx * 4 + 0] = static_cast<uint16_t>(bit_cost(p[1], 0));
        entry[kCostPartitionEdgeBase + ctx * 4 + 1] = static_cast<uint16_t>(bit_cost(p[1], 1));
        entry[kCostPartitionEdgeBase + ctx * 4 + 2] = static_cast<uint16_t>(bit_cost(p[2], 0));
        entry[kCostPartitionEdgeBase + ctx * 4 + 3] = static_cast<uint16_t>(bit_cost(p[2], 1));
    }

    if (inter) {
        build_inter(context);
    }
}

// Path cost of a leaf from the bits at its nodes
static int path_cost(const TreeBits &path, const uint8_t *probs) {
    int cost = 0;
    for (int i = 0; i < path.length; i++) {
        cost += bit_cost(probs[path.node[i]], path.bit[i]);
    }
    return cost;
}

void CostTables::build_inter(const ProbContext &context) {
    auto set = [&](int address, int cost) { entry[address] = static_cast<uint16_t>(cost); };

    // Block-level terms
    for (int ctx = 0; ctx < 4; ctx++) {
        for (int v = 0; v < 2; v++) {
            set(kCostIntraInterBase + ctx * 2 + v, bit_cost(context.at(kProbOfsIntraInter)[ctx], v));
        }
    }
    for (int ctx = 0; ctx < 5; ctx++) {
        const uint8_t *p = context.at(kProbOfsSingleRef + 2 * ctx);
        for (int b = 0; b < 2; b++) {
            set(kCostSingleRef1Base + ctx * 2 + b, bit_cost(p[0], b));
            set(kCostSingleRef2Base + ctx * 2 + b, bit_cost(p[1], b));
        }
    }
    for (int ctx = 0; ctx < 7; ctx++) {
        for (int m = 0; m < 4; m++) {
            set(kCostInterModeBase + ctx * 4 + m,
                path_cost(inter_mode_bits(m), context.at(kProbOfsInterMode + 3 * ctx)));
        }
    }

    // MV joint and components
    for (int j = 0; j < 4; j++) {
        set(kCostMvJointBase + j, path_cost(four_leaf_bits(j), context.at(kProbOfsMvJoint)));
    }
    for (int c = 0; c < 2; c++) {
        const int base = kCostMvCompBase + 64 * c;
        for (int s = 0; s < 2; s++) {
            set(base + s, bit_cost(context.at(kProbOfsMvSign)[c], s));
        }
        for (int k = 0; k < 11; k++) {
            set(base + 2 + k, path_cost(mv_class_bits(k), context.at(kProbOfsMvClass + 10 * c)));
        }
        for (int d = 0; d < 2; d++) {
            set(base + 13 + d, bit_cost(context.at(kProbOfsMvClass0)[c], d));
            for (int f = 0; f < 4; f++) {
                set(base + 16 + 4 * d + f,
                    path_cost(four_leaf_bits(f), context.at(kProbOfsMvClass0Fp + 6 * c + 3 * d)));
            }
        }
        for (int f = 0; f < 4; f++) {
            set(base + 24 + f, path_cost(four_leaf_bits(f), context.at(kProbOfsMvFp + 3 * c)));
        }
        for (int j = 0; j < 10; j++) {
            for (int b = 0; b < 2; b++) {
                set(base + 32 + 2 * j + b, bit_cost(context.at(kProbOfsMvBits + 10 * c)[j], b));
            }
        }
    }
}

// Coefficient components of one context: eob, more, zero, nonzero, one,
// above_one, then the tails of TWO to CAT6 from node 3
int CostTables::coef_component(const ProbContext &context, int slice, int band, int ctx,
                               int component) {
    const uint8_t *p = context.coef[slice >> 2][(slice >> 1) & 1][slice & 1][band][ctx];
    switch (component) {
    case 0: return bit_cost(p[0], 0);
    case 1: return bit_cost(p[0], 1);
    case 2: return bit_cost(p[1], 0);
    case 3: return bit_cost(p[1], 1);
    case 4: return bit_cost(p[2], 0);
    case 5: return bit_cost(p[2], 1);
    default:
        return token_cost(p, component - 4, false) - bit_cost(p[1], 1) - bit_cost(p[2], 1);
    }
}

}  // namespace wv

// ----------------------------------------------------------------------------
// C entry point for unit testbenches
// ----------------------------------------------------------------------------

extern "C" {

static const wv::ProbContext &keyframe_context() {
    static wv::ProbContext context;
    static bool built = false;
    if (!built) {
        wv::init_tables();
        context.set_defaults();
        built = true;
    }
    return context;
}

// Entry of the mode decision cost port of a keyframe, by its address map.
// Coefficient addresses and unlisted ones read 0.
int wv_model_cost_entry(int address) {
    static wv::CostTables tables;
    if (tables.entry.empty()) {
        tables.build(keyframe_context());
    }
    if (address < wv::kCostYModeBase || address >= wv::kCostEntries) {
        return 0;
    }
    return tables.entry[address];
}

// Coefficient component of a keyframe, as the transform unit port returns it
int wv_model_cost_coef(int slice, int band, int ctx, int component) {
    if (slice < 0 || slice > 15 || band < 0 || band > 5 || ctx < 0 || ctx > 5 ||
        (band == 0 && ctx > 2) || component < 0 || component > 14) {
        return -1;
    }
    return wv::CostTables::coef_component(keyframe_context(), slice, band, ctx, component);
}

}
