// ============================================================================
// wv_model_bsw.cc : headers and tile coding from symbol records
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "wv_model.h"
#include "wv_model_bool.h"

namespace wv {

// ----------------------------------------------------------------------------
// Tree codes
// ----------------------------------------------------------------------------

// Intra mode tree: for each mode, the path as (node, bit) pairs
struct TreePath {
    int length;
    int node[9];
    int bit[9];
};

static const TreePath kIntraModePath[10] = {
    {1, {0}, {0}},                                   // DC
    {3, {0, 1, 2}, {1, 1, 0}},                       // V
    {5, {0, 1, 2, 3, 4}, {1, 1, 1, 0, 0}},           // H
    {5, {0, 1, 2, 3, 6}, {1, 1, 1, 1, 0}},           // D45
    {6, {0, 1, 2, 3, 4, 5}, {1, 1, 1, 0, 1, 0}},     // D135
    {6, {0, 1, 2, 3, 4, 5}, {1, 1, 1, 0, 1, 1}},     // D117
    {7, {0, 1, 2, 3, 6, 7, 8}, {1, 1, 1, 1, 1, 1, 0}},  // D153
    {7, {0, 1, 2, 3, 6, 7, 8}, {1, 1, 1, 1, 1, 1, 1}},  // D207
    {6, {0, 1, 2, 3, 6, 7}, {1, 1, 1, 1, 1, 0}},     // D63
    {2, {0, 1}, {1, 0}},                             // TM
};

static void put_intra_mode(BoolEncoder &coder, int mode, const uint8_t *probs) {
    const TreePath &path = kIntraModePath[mode];
    for (int i = 0; i < path.length; i++) {
        coder.put(path.bit[i], probs[path.node[i]]);
    }
}

// ----------------------------------------------------------------------------
// Inter trees and MV components
// ----------------------------------------------------------------------------

static void put_tree(BoolEncoder &coder, const TreeBits &path, const uint8_t *probs) {
    for (int i = 0; i < path.length; i++) {
        coder.put(path.bit[i], probs[path.node[i]]);
    }
}

// Sign, class, class0 bit or integer bits from the least significant, then
// the fraction. No hp bit is coded.
static void put_mv_component(BoolEncoder &coder, const ProbContext &context, int c, int value) {
    const MvComponentFields fields = mv_component_fields(value);
    coder.put(fields.sign, context.at(kProbOfsMvSign)[c]);
    put_tree(coder, mv_class_bits(fields.mv_class), context.at(kProbOfsMvClass + 10 * c));
    if (fields.mv_class == 0) {
        coder.put(fields.class0, context.at(kProbOfsMvClass0)[c]);
        put_tree(coder, four_leaf_bits(fields.fp),
                 context.at(kProbOfsMvClass0Fp + 6 * c + 3 * fields.class0));
    } else {
        for (int j = 0; j < fields.mv_class; j++) {
            coder.put((fields.bits >> j) & 1, context.at(kProbOfsMvBits + 10 * c)[j]);
        }
        put_tree(coder, four_leaf_bits(fields.fp), context.at(kProbOfsMvFp + 3 * c));
    }
}

// ----------------------------------------------------------------------------
// Coefficient tokens
// ----------------------------------------------------------------------------

struct Category {
    int base;
    int bits;
    uint8_t probs[14];
};

static const Category kCategories[6] = {
    {5, 1, {159}},
    {7, 2, {165, 145}},
    {11, 3, {173, 148, 140}},
    {19, 4, {176, 155, 140, 135}},
    {35, 5, {180, 157, 141, 134, 130}},
    {67, 14, {254, 254, 254, 252, 249, 243, 230, 196, 177, 153, 140, 133, 130, 129}},
};

static void put_coef(BoolEncoder &coder, const ProbContext &context, const SymRecord &rec) {
    const int index = rec.ctx & 0x3FF;
    const bool after_zero = (rec.ctx >> 10) & 1;
    const bool negative = (rec.ctx >> 11) & 1;
    const int band_ctx = index % 36;
    const int group = index / 36;
    const int ref = group & 1;
    const int ptype = (group >> 1) & 1;
    const int tx = group >> 2;
    const uint8_t *p = context.coef[tx][ptype][ref][band_ctx / 6][band_ctx % 6];

    if (rec.kind == kSymEob) {
        coder.put(0, p[0]);
        return;
    }
    if (!after_zero) {
        coder.put(1, p[0]);
    }
    const int level = rec.value;
    if (level == 0) {
        coder.put(0, p[1]);
        return;
    }
    coder.put(1, p[1]);
    if (level == 1) {
        coder.put(0, p[2]);
    } else {
        coder.put(1, p[2]);
        const uint8_t *q = kModelPareto8[p[2]];
        if (level <= 4) {
            coder.put(0, q[0]);
            if (level == 2) {
                coder.put(0, q[1]);
            } else {
                coder.put(1, q[1]);
                coder.put(level == 4, q[2]);
            }
        } else {
            int cat;
            if (level <= 6) cat = 0;
            else if (level <= 10) cat = 1;
            else if (level <= 18) cat = 2;
            else if (level <= 34) cat = 3;
            else if (level <= 66) cat = 4;
            else cat = 5;
            coder.put(1, q[0]);
            if (cat <= 1) {
                coder.put(0, q[3]);
                coder.put(cat, q[4]);
            } else {
                coder.put(1, q[3]);
                if (cat <= 3) {
                    coder.put(0, q[5]);
                    coder.put(cat - 2, q[6]);
                } else {
                    coder.put(1, q[5]);
                    coder.put(cat - 4, q[7]);
                }
            }
            const Category &category = kCategories[cat];
            const int extra = level - category.base;
            for (int b = 0; b < category.bits; b++) {
                coder.put((extra >> (category.bits - 1 - b)) & 1, category.probs[b]);
            }
        }
    }
    coder.put(negative, 128);
}

// ----------------------------------------------------------------------------
// Tile coding
// ----------------------------------------------------------------------------

// Inter frames take the partition and mode probabilities from the frame's
// context, key and intra-only frames from the keyframe tables
static std::vector<uint8_t> code_tile(const ProbContext &context, bool inter,
                                      const int seg_tree[7],
                                      const std::vector<SymRecord> &records) {
    BoolEncoder coder;
    for (const SymRecord &rec : records) {
        switch (rec.kind) {
        case kSymPartition: {
            const uint8_t *p = inter ? context.at(kProbOfsPartition + 3 * (rec.ctx & 0xF))
                                     : kKfPartitionProbs[rec.ctx & 0xF];
            const int code = (rec.ctx >> 4) & 3;
            const int value = rec.value;
            if (code == 0) {
                coder.put(value != 0, p[0]);
                if (value != 0) {
                    coder.put(value != 1, p[1]);
                    if (value != 1) {
                        coder.put(value == 3, p[2]);
                    }
                }
            } else if (code == 1) {
                coder.put(value == 3, p[1]);
            } else if (code == 2) {
                coder.put(value == 3, p[2]);
            }
            break;
        }
        case kSymSkip:
            coder.put(rec.value, context.skip[rec.ctx]);
            break;
        case kSymKfYMode:
            put_intra_mode(coder, rec.value, kf_y_mode_probs(rec.ctx / 10, rec.ctx % 10));
            break;
        case kSymUvMode:
            put_intra_mode(coder, rec.value,
                           inter ? context.at(kProbOfsUvMode + 9 * rec.ctx) : kf_uv_mode_probs(rec.ctx));
            break;
        case kSymYMode:
            put_intra_mode(coder, rec.value, context.at(kProbOfsYMode + 9 * rec.ctx));
            break;
        case kSymIntraInter:
            coder.put(rec.value, context.at(kProbOfsIntraInter + rec.ctx)[0]);
            break;
        case kSymRefFrame: {
            const uint8_t *node0 = context.at(kProbOfsSingleRef + 2 * (rec.ctx & 7));
            const uint8_t *node1 = context.at(kProbOfsSingleRef + 2 * ((rec.ctx >> 3) & 7) + 1);
            coder.put(rec.value != kRefLast, node0[0]);
            if (rec.value != kRefLast) {
                coder.put(rec.value == kRefAltref, node1[0]);
            }
            break;
        }
        case kSymInterMode:
            put_tree(coder, inter_mode_bits(rec.value), context.at(kProbOfsInterMode + 3 * rec.ctx));
            break;
        case kSymMv:
            if (rec.ctx == 0) {
                put_tree(coder, four_leaf_bits(rec.value), context.at(kProbOfsMvJoint));
            } else {
                put_mv_component(coder, context, rec.ctx - 1, rec.value);
            }
            break;
        case kSymSegId: {
            const int id = rec.value;
            coder.put((id >> 2) & 1, seg_tree[0]);
            coder.put((id >> 1) & 1, seg_tree[1 + (id >> 2)]);
            coder.put(id & 1, seg_tree[3 + (id >> 1)]);
            break;
        }
        case kSymCoef:
        case kSymEob:
            put_coef(coder, context, rec);
            break;
        default:
            break;
        }
    }
    if (!coder.finish()) {
        std::fprintf(stderr, "wv_model: a tile flush dropped a nonzero byte\n");
        std::abort();
    }
    return coder.bytes();
}

// ----------------------------------------------------------------------------
// Headers
// ----------------------------------------------------------------------------

static void uncompressed_header(const FrameState &frame, int compressed_size, BitWriter &bits) {
    const FrameConfig &config = frame.config;
    const Geometry &geometry = frame.geometry;

    const ContextRules &rules = frame.rules;
    const bool keyframe = rules.frame_type == 0;
    const bool intra_only = rules.frame_type == 2;

    bits.put(2, 2);             // frame_marker
    bits.put(0, 1);             // profile_low_bit
    bits.put(0, 1);             // profile_high_bit
    bits.put(0, 1);             // show_existing_frame
    bits.put(keyframe ? 0 : 1, 1);
    bits.put(frame.show_frame, 1);
    bits.put(rules.error_res, 1);

    if (keyframe) {
        bits.put(0x49, 8);      // frame_sync_code
        bits.put(0x83, 8);
        bits.put(0x42, 8);
        bits.put(1, 3);         // color_space CS_BT_601
        bits.put(0, 1);         // color_range studio
    } else {
        if (!frame.show_frame) {
            bits.put(intra_only ? 1 : 0, 1);
        }
        if (!rules.error_res) {
            bits.put(rules.reset_ctx, 2);
        }
        if (intra_only) {
            // Profile 0 intra-only frames carry the sync code and no color config
            bits.put(0x49, 8);
            bits.put(0x83, 8);
            bits.put(0x42, 8);
        }
        bits.put(config.refresh_flags, 8);
    }
    if (keyframe || intra_only) {
        bits.put(geometry.width - 1, 16);
        bits.put(geometry.height - 1, 16);
    } else {
        const int slots[3] = {config.last_slot, config.golden_slot, config.altref_slot};
        for (int slot : slots) {
            bits.put(slot, 3);  // ref_frame_idx
            bits.put(0, 1);     // sign_bias
        }
        bits.put(1, 1);         // found_ref on LAST
    }
    bits.put(0, 1);             // render_and_frame_size_different
    if (!keyframe && !intra_only) {
        bits.put(0, 1);         // allow_high_precision_mv
        bits.put(0, 1);         // is_filter_switchable
        bits.put(1, 2);         // EIGHTTAP
    }

    if (!rules.error_res) {
        bits.put(rules.refresh_ctx, 1);
        bits.put(rules.frame_parallel, 1);
    }
    bits.put(rules.ctx_idx, 2);

    bits.put(frame.lf_level, 6);
    bits.put(0, 3);             // sharpness
    bits.put(0, 1);             // mode_ref_delta_enabled

    bits.put(frame.qindex, 8);
    bits.put(0, 1);             // delta_q_y_dc
    bits.put(0, 1);             // delta_q_uv_dc
    bits.put(0, 1);             // delta_q_uv_ac

    // Segmentation, explicit map and absolute ALT_Q on every segment
    const bool segmented = !frame.segment.empty();
    bits.put(segmented ? 1 : 0, 1);
    if (segmented) {
        bits.put(1, 1);         // update_map
        for (int k = 0; k < 7; k++) {
            if (frame.seg_tree[k] == 255) {
                bits.put(0, 1);
            } else {
                bits.put(1, 1);
                bits.put(frame.seg_tree[k], 8);
            }
        }
        bits.put(0, 1);         // temporal_update
        bits.put(1, 1);         // update_data
        bits.put(1, 1);         // abs_or_delta_update
        for (int segment = 0; segment < 8; segment++) {
            bits.put(1, 1);     // ALT_Q enabled
            bits.put(frame.seg_qindex[segment], 8);
            bits.put(0, 1);     // sign
            bits.put(0, 1);     // ALT_LF
            bits.put(0, 1);     // REF_FRAME
            bits.put(0, 1);     // SKIP
        }
    }

    // tile_cols_log2 as increments above the minimum, then tile_rows_log2
    int min_log2 = 0;
    while ((64 << min_log2) < geometry.sb_cols) {
        min_log2++;
    }
    int max_log2 = 1;
    while ((geometry.sb_cols >> max_log2) >= 4) {
        max_log2++;
    }
    max_log2--;
    for (int log2 = min_log2; log2 < max_log2; log2++) {
        const int increment = log2 < geometry.tile_cols_log2 ? 1 : 0;
        bits.put(increment, 1);
        if (!increment) {
            break;
        }
    }
    bits.put(0, 1);             // tile_rows_log2

    bits.put(compressed_size, 16);
    bits.align();
}

void bsw_write_frame(FrameState &frame) {
    const std::vector<uint8_t> compressed = compressed_header(frame.updates);
    BitWriter bits;
    uncompressed_header(frame, static_cast<int>(compressed.size()), bits);

    std::vector<uint8_t> &out = frame.frame_bytes;
    out = bits.bytes();
    out.insert(out.end(), compressed.begin(), compressed.end());

    const int tiles = static_cast<int>(frame.tile_records.size());
    for (int t = 0; t < tiles; t++) {
        const std::vector<uint8_t> tile =
            code_tile(frame.updates.after, frame.rules.frame_type == 1, frame.seg_tree,
                      frame.tile_records[t]);
        if (t < tiles - 1) {
            const uint32_t size = static_cast<uint32_t>(tile.size());
            out.push_back(static_cast<uint8_t>(size >> 24));
            out.push_back(static_cast<uint8_t>(size >> 16));
            out.push_back(static_cast<uint8_t>(size >> 8));
            out.push_back(static_cast<uint8_t>(size));
        }
        out.insert(out.end(), tile.begin(), tile.end());
    }
}

}  // namespace wv
