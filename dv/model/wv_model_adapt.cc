// ============================================================================
// wv_model_adapt.cc : adaptation of the inter-frame probability groups
// ============================================================================

#include <vector>

#include "wv_model.h"

namespace wv {

// ----------------------------------------------------------------------------
// Flat offsets of the groups, Probability Engine Unit, section 2
// ----------------------------------------------------------------------------

static const int kOfsInterMode  = 1743;
static const int kOfsIntraInter = 1772;
static const int kOfsSingleRef  = 1781;
static const int kOfsYMode      = 1796;
static const int kOfsUvMode     = 1832;
static const int kOfsPartition  = 1922;
static const int kOfsMvJoint    = 1970;
static const int kOfsMvSign     = 1973;
static const int kOfsMvClass    = 1975;
static const int kOfsMvClass0   = 1995;
static const int kOfsMvBits     = 1997;
static const int kOfsMvClass0Fp = 2017;
static const int kOfsMvFp       = 2029;

// Count words, Tokenizer and counts, section 5
static const int kWordPartition = 579;
static const int kWordYMode     = 595;
static const int kWordUvMode    = 603;
static const int kWordIntraInter = 625;
static const int kWordSingleRef = 629;
static const int kWordInterMode = 639;
static const int kWordMvJoint   = 646;
static const int kWordMvComp    = 647;

// ----------------------------------------------------------------------------
// Trees as (zero leaves, one leaves) per node, leaves as bit masks
// ----------------------------------------------------------------------------

struct TreeNode {
    unsigned zero;
    unsigned one;
};

static unsigned leaves(std::initializer_list<int> list) {
    unsigned mask = 0;
    for (int leaf : list) {
        mask |= 1u << leaf;
    }
    return mask;
}

enum { kDc, kV, kH, kD45, kD135, kD117, kD153, kD207, kD63, kTm };

static const std::vector<TreeNode> &intra_mode_tree() {
    static const std::vector<TreeNode> tree = {
        {leaves({kDc}), leaves({kV, kH, kD45, kD135, kD117, kD153, kD207, kD63, kTm})},
        {leaves({kTm}), leaves({kV, kH, kD45, kD135, kD117, kD153, kD207, kD63})},
        {leaves({kV}), leaves({kH, kD45, kD135, kD117, kD153, kD207, kD63})},
        {leaves({kH, kD135, kD117}), leaves({kD45, kD153, kD207, kD63})},
        {leaves({kH}), leaves({kD135, kD117})},
        {leaves({kD135}), leaves({kD117})},
        {leaves({kD45}), leaves({kD153, kD207, kD63})},
        {leaves({kD63}), leaves({kD153, kD207})},
        {leaves({kD153}), leaves({kD207})},
    };
    return tree;
}

static const std::vector<TreeNode> &four_tree() {
    static const std::vector<TreeNode> tree = {
        {leaves({0}), leaves({1, 2, 3})},
        {leaves({1}), leaves({2, 3})},
        {leaves({2}), leaves({3})},
    };
    return tree;
}

// NEARESTMV 0, NEARMV 1, ZEROMV 2, NEWMV 3
static const std::vector<TreeNode> &inter_mode_tree() {
    static const std::vector<TreeNode> tree = {
        {leaves({2}), leaves({0, 1, 3})},
        {leaves({0}), leaves({1, 3})},
        {leaves({1}), leaves({3})},
    };
    return tree;
}

static const std::vector<TreeNode> &mv_class_tree() {
    static const std::vector<TreeNode> tree = {
        {leaves({0}), leaves({1, 2, 3, 4, 5, 6, 7, 8, 9, 10})},
        {leaves({1}), leaves({2, 3, 4, 5, 6, 7, 8, 9, 10})},
        {leaves({2, 3}), leaves({4, 5, 6, 7, 8, 9, 10})},
        {leaves({2}), leaves({3})},
        {leaves({4, 5}), leaves({6, 7, 8, 9, 10})},
        {leaves({4}), leaves({5})},
        {leaves({6}), leaves({7, 8, 9, 10})},
        {leaves({7, 8}), leaves({9, 10})},
        {leaves({7}), leaves({8})},
        {leaves({9}), leaves({10})},
    };
    return tree;
}

// ----------------------------------------------------------------------------
// Merge
// ----------------------------------------------------------------------------

static uint8_t merge_mode(uint8_t pre, uint64_t n0, uint64_t n1) {
    const uint64_t kCountSat = 20;
    const uint64_t kUpdateFactor = 128;
    const uint64_t den = n0 + n1;
    if (den == 0) {
        return pre;
    }
    uint64_t raw = (n0 * 256 + den / 2) / den;
    raw = raw < 1 ? 1 : (raw > 255 ? 255 : raw);
    const uint64_t factor = kUpdateFactor * (den < kCountSat ? den : kCountSat) / kCountSat;
    return static_cast<uint8_t>((pre * (256 - factor) + raw * factor + 128) >> 8);
}

// Leaf counts of symbol values spread five to a count word
static std::vector<uint64_t> leaf_counts(const std::vector<uint32_t> &counts, int first_word,
                                         int symbols) {
    std::vector<uint64_t> result(symbols);
    for (int v = 0; v < symbols; v++) {
        result[v] = counts[(first_word + v / 5) * kCountFields + v % 5];
    }
    return result;
}

static void merge_tree(const std::vector<TreeNode> &tree, const uint8_t *pre,
                       const std::vector<uint64_t> &leaf, uint8_t *out) {
    for (size_t node = 0; node < tree.size(); node++) {
        uint64_t n0 = 0;
        uint64_t n1 = 0;
        for (size_t v = 0; v < leaf.size(); v++) {
            n0 += (tree[node].zero >> v) & 1 ? leaf[v] : 0;
            n1 += (tree[node].one >> v) & 1 ? leaf[v] : 0;
        }
        out[node] = merge_mode(pre[node], n0, n1);
    }
}

static void merge_binary(const std::vector<uint32_t> &counts, int word, int field, const uint8_t *pre,
                         uint8_t *out) {
    out[0] = merge_mode(pre[0], counts[word * kCountFields + field],
                        counts[word * kCountFields + field + 1]);
}

// ----------------------------------------------------------------------------
// Inter-frame groups
// ----------------------------------------------------------------------------

// pre and out are flat contexts. Only the bytes of the adapted groups are
// written.
void adapt_inter_groups(const uint8_t *pre, const std::vector<uint32_t> &counts, uint8_t *out) {
    for (int k = 0; k < 3; k++) {
        merge_binary(counts, kCountSkipWord + k, 0, pre + kProbOfsSkip + k, out + kProbOfsSkip + k);
    }
    for (int k = 0; k < 4; k++) {
        merge_binary(counts, kWordIntraInter + k, 0, pre + kOfsIntraInter + k, out + kOfsIntraInter + k);
    }
    for (int k = 0; k < 5; k++) {
        for (int node = 0; node < 2; node++) {
            const int offset = kOfsSingleRef + 2 * k + node;
            merge_binary(counts, kWordSingleRef + 2 * k + node, 0, pre + offset, out + offset);
        }
    }
    for (int k = 0; k < 7; k++) {
        merge_tree(inter_mode_tree(), pre + kOfsInterMode + 3 * k,
                   leaf_counts(counts, kWordInterMode + k, 4), out + kOfsInterMode + 3 * k);
    }
    for (int group = 0; group < 4; group++) {
        merge_tree(intra_mode_tree(), pre + kOfsYMode + 9 * group,
                   leaf_counts(counts, kWordYMode + 2 * group, 10), out + kOfsYMode + 9 * group);
    }
    for (int y = 0; y < 10; y++) {
        merge_tree(intra_mode_tree(), pre + kOfsUvMode + 9 * y,
                   leaf_counts(counts, kWordUvMode + 2 * y, 10), out + kOfsUvMode + 9 * y);
    }
    for (int k = 0; k < 16; k++) {
        merge_tree(four_tree(), pre + kOfsPartition + 3 * k, leaf_counts(counts, kWordPartition + k, 4),
                   out + kOfsPartition + 3 * k);
    }
    merge_tree(four_tree(), pre + kOfsMvJoint, leaf_counts(counts, kWordMvJoint, 4), out + kOfsMvJoint);

    for (int c = 0; c < 2; c++) {
        const int base = kWordMvComp + 13 * c;
        merge_binary(counts, base, 0, pre + kOfsMvSign + c, out + kOfsMvSign + c);
        merge_tree(mv_class_tree(), pre + kOfsMvClass + 10 * c, leaf_counts(counts, base + 1, 11),
                   out + kOfsMvClass + 10 * c);
        merge_binary(counts, base + 4, 0, pre + kOfsMvClass0 + c, out + kOfsMvClass0 + c);
        for (int j = 0; j < 10; j++) {
            merge_binary(counts, base + 5 + j / 2, 2 * (j % 2), pre + kOfsMvBits + 10 * c + j,
                         out + kOfsMvBits + 10 * c + j);
        }
        for (int v = 0; v < 2; v++) {
            const int offset = kOfsMvClass0Fp + 6 * c + 3 * v;
            merge_tree(four_tree(), pre + offset, leaf_counts(counts, base + 10 + v, 4), out + offset);
        }
        merge_tree(four_tree(), pre + kOfsMvFp + 3 * c, leaf_counts(counts, base + 12, 4),
                   out + kOfsMvFp + 3 * c);
    }
}

// ----------------------------------------------------------------------------
// Branch counts of the inter-frame groups, by flat offset
// ----------------------------------------------------------------------------

static void tree_pairs(const std::vector<TreeNode> &tree, const std::vector<uint64_t> &leaf,
                       BranchPair *out) {
    for (size_t node = 0; node < tree.size(); node++) {
        out[node] = {0, 0};
        for (size_t v = 0; v < leaf.size(); v++) {
            out[node].n0 += (tree[node].zero >> v) & 1 ? leaf[v] : 0;
            out[node].n1 += (tree[node].one >> v) & 1 ? leaf[v] : 0;
        }
    }
}

static BranchPair field_pair(const std::vector<uint32_t> &counts, int word, int field) {
    return {counts[word * kCountFields + field], counts[word * kCountFields + field + 1]};
}

void inter_branch_counts(const std::vector<uint32_t> &counts, std::vector<BranchPair> &pairs) {
    pairs.assign(kProbCtxSize, {0, 0});
    for (int k = 0; k < 3; k++) {
        pairs[kProbOfsSkip + k] = field_pair(counts, kCountSkipWord + k, 0);
    }
    for (int k = 0; k < 4; k++) {
        pairs[kOfsIntraInter + k] = field_pair(counts, kWordIntraInter + k, 0);
    }
    for (int k = 0; k < 10; k++) {
        pairs[kOfsSingleRef + k] = field_pair(counts, kWordSingleRef + k, 0);
    }
    for (int k = 0; k < 7; k++) {
        tree_pairs(inter_mode_tree(), leaf_counts(counts, kWordInterMode + k, 4),
                   &pairs[kOfsInterMode + 3 * k]);
    }
    for (int group = 0; group < 4; group++) {
        tree_pairs(intra_mode_tree(), leaf_counts(counts, kWordYMode + 2 * group, 10),
                   &pairs[kOfsYMode + 9 * group]);
    }
    for (int y = 0; y < 10; y++) {
        tree_pairs(intra_mode_tree(), leaf_counts(counts, kWordUvMode + 2 * y, 10),
                   &pairs[kOfsUvMode + 9 * y]);
    }
    for (int k = 0; k < 16; k++) {
        tree_pairs(four_tree(), leaf_counts(counts, kWordPartition + k, 4), &pairs[kOfsPartition + 3 * k]);
    }
    tree_pairs(four_tree(), leaf_counts(counts, kWordMvJoint, 4), &pairs[kOfsMvJoint]);
    for (int c = 0; c < 2; c++) {
        const int base = kWordMvComp + 13 * c;
        pairs[kOfsMvSign + c] = field_pair(counts, base, 0);
        tree_pairs(mv_class_tree(), leaf_counts(counts, base + 1, 11), &pairs[kOfsMvClass + 10 * c]);
        pairs[kOfsMvClass0 + c] = field_pair(counts, base + 4, 0);
        for (int j = 0; j < 10; j++) {
            pairs[kOfsMvBits + 10 * c + j] = field_pair(counts, base + 5 + j / 2, 2 * (j % 2));
        }
        for (int v = 0; v < 2; v++) {
            tree_pairs(four_tree(), leaf_counts(counts, base + 10 + v, 4),
                       &pairs[kOfsMvClass0Fp + 6 * c + 3 * v]);
        }
        tree_pairs(four_tree(), leaf_counts(counts, base + 12, 4), &pairs[kOfsMvFp + 3 * c]);
    }
}

}  // namespace wv
