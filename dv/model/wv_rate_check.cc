// ============================================================================
// wv_rate_check.cc : search rates against the cost of the coded symbols
// ============================================================================

#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

#include "wv_model.h"
#include "wv_model_md.h"

namespace {

// Extra bits and sign of a coefficient, at their fixed probabilities
int level_bits(int level) {
    static const int kBase[6] = {5, 7, 11, 19, 35, 67};
    static const int kBits[6] = {1, 2, 3, 4, 5, 14};
    static const uint8_t kProbs[6][14] = {
        {159},
        {165, 145},
        {173, 148, 140},
        {176, 155, 140, 135},
        {180, 157, 141, 134, 130},
        {254, 254, 254, 252, 249, 243, 230, 196, 177, 153, 140, 133, 130, 129},
    };
    int cost = wv::bit_cost(128, 0);
    const int token = wv::token_of_level(level);
    if (token >= 5) {
        const int cat = token - 5;
        for (int b = 0; b < kBits[cat]; b++) {
            cost += wv::bit_cost(kProbs[cat][b], ((level - kBase[cat]) >> (kBits[cat] - 1 - b)) & 1);
        }
    }
    return cost;
}

// Trees of the decoder: entry 2n and 2n + 1 are the children of node n, a
// value -v ends at leaf v and 0 stands for leaf 0
const int kInterModeTree[6] = {-2, 2, 0, 4, -1, -3};    // ZEROMV, NEARESTMV, NEARMV, NEWMV
const int kFourLeafTree[6] = {0, 2, -1, 4, -2, -3};
const int kMvClassTree[20] = {0, 2, -1, 4, 6, 8, -2, -3, 10, 12,
                              -4, -5, -6, 14, 16, 18, -7, -8, -9, -10};

int tree_cost(const int *tree, int leaf, const uint8_t *probs, int node = 0) {
    for (int bit = 0; bit < 2; bit++) {
        const int child = tree[node + bit];
        if (child <= 0) {
            if (-child == leaf) {
                return wv::bit_cost(probs[node >> 1], bit);
            }
        } else {
            const int below = tree_cost(tree, leaf, probs, child);
            if (below >= 0) {
                return wv::bit_cost(probs[node >> 1], bit) + below;
            }
        }
    }
    return -1;
}

// One MV component of the decoder: sign, class, class0 or integer bits,
// fraction, and no hp bit
int mv_component_cost(const wv::ProbContext &context, int c, int value) {
    const int magnitude = (value < 0 ? -value : value) - 1;
    int mv_class = 0;
    while (mv_class < 10 && magnitude >= (2 << (mv_class + 3))) {
        mv_class++;
    }
    const int offset = mv_class == 0 ? magnitude : magnitude - (2 << (mv_class + 2));
    const int integer = offset >> 3;
    const int fraction = (offset >> 1) & 3;
    int cost = wv::bit_cost(context.at(1973)[c], value < 0);
    cost += tree_cost(kMvClassTree, mv_class, context.at(1975 + 10 * c));
    if (mv_class == 0) {
        cost += wv::bit_cost(context.at(1995)[c], integer);
        cost += tree_cost(kFourLeafTree, fraction, context.at(2017 + 6 * c + 3 * integer));
    } else {
        for (int j = 0; j < mv_class; j++) {
            cost += wv::bit_cost(context.at(1997 + 10 * c)[j], (integer >> j) & 1);
        }
        cost += tree_cost(kFourLeafTree, fraction, context.at(2029 + 3 * c));
    }
    return cost;
}

// Cost of every bool the writer codes for one tile's records. On inter
// frames the y modes are taken at size group 1, as the cost tables hold
// them (Probability Engine Unit, section 7.2).
int64_t records_cost(const wv::ProbContext &context, const std::vector<wv::SymRecord> &records,
                     bool inter = false) {
    int64_t cost = 0;
    for (const wv::SymRecord &rec : records) {
        switch (rec.kind) {
        case wv::kSymPartition: {
            const uint8_t *p = inter ? context.at(wv::kProbOfsPartition + 3 * (rec.ctx & 0xF))
                                     : wv::kKfPartitionProbs[rec.ctx & 0xF];
            const int code = (rec.ctx >> 4) & 3;
            if (code == 0) {
                cost += wv::bit_cost(p[0], rec.value != 0);
                if (rec.value != 0) {
                    cost += wv::bit_cost(p[1], rec.value != 1);
                    if (rec.value != 1) {
                        cost += wv::bit_cost(p[2], rec.value == 3);
                    }
                }
            } else if (code == 1) {
                cost += wv::bit_cost(p[1], rec.value == 3);
            } else if (code == 2) {
                cost += wv::bit_cost(p[2], rec.value == 3);
            }
            break;
        }
        case wv::kSymSkip:
            cost += wv::bit_cost(context.skip[rec.ctx], rec.value);
            break;
        case wv::kSymKfYMode:
            cost += wv::intra_mode_cost(rec.value, wv::kf_y_mode_probs(rec.ctx / 10, rec.ctx % 10));
            break;
        case wv::kSymUvMode:
            cost += wv::intra_mode_cost(rec.value, inter ? context.at(wv::kProbOfsUvMode + 9 * rec.ctx)
                                                         : wv::kf_uv_mode_probs(rec.ctx));
            break;
        case wv::kSymYMode:
            cost += wv::intra_mode_cost(rec.value, context.at(wv::kProbOfsYMode + 9));
            break;
        case wv::kSymIntraInter:
            cost += wv::bit_cost(context.at(wv::kProbOfsIntraInter)[rec.ctx], rec.value);
            break;
        case wv::kSymRefFrame: {
            const uint8_t *node0 = context.at(wv::kProbOfsSingleRef + 2 * (rec.ctx & 7));
            const uint8_t *node1 = context.at(wv::kProbOfsSingleRef + 2 * ((rec.ctx >> 3) & 7));
            cost += wv::bit_cost(node0[0], rec.value != 1);
            if (rec.value != 1) {
                cost += wv::bit_cost(node1[1], rec.value == 3);
            }
            break;
        }
        case wv::kSymInterMode:
            cost += tree_cost(kInterModeTree, rec.value, context.at(wv::kProbOfsInterMode + 3 * rec.ctx));
            break;
        case wv::kSymMv:
            if (rec.ctx == 0) {
                cost += tree_cost(kFourLeafTree, rec.value, context.at(wv::kProbOfsMvJoint));
            } else {
                cost += mv_component_cost(context, rec.ctx - 1, rec.value);
            }
            break;
        case wv::kSymCoef:
        case wv::kSymEob: {
            const int index = rec.ctx & 0x3FF;
            const int group = index / 36;
            const uint8_t *p = context.coef[group >> 2][(group >> 1) & 1][group & 1]
                                           [(index % 36) / 6][index % 6];
            if (rec.kind == wv::kSymEob) {
                cost += wv::bit_cost(p[0], 0);
            } else {
                const bool after_zero = (rec.ctx >> 10) & 1;
                cost += wv::token_cost(p, wv::token_of_level(rec.value), !after_zero);
                if (rec.value) {
                    cost += level_bits(rec.value);
                }
            }
            break;
        }
        default:
            break;
        }
    }
    return cost;
}

// Codes the first frame of the clip as a keyframe, and with inter the
// second one as an inter frame on LAST, which holds the keyframe, and
// checks the rates of the last frame coded
bool check(const std::string &clip, int width, int height, int qindex, int fixed_part,
           int search_ctrl, bool inter = false) {
    std::ifstream file(clip, std::ios::binary);
    std::vector<uint8_t> nv12(static_cast<size_t>(width) * height * 3 / 2);
    std::vector<uint8_t> second(nv12.size());
    if (!file.read(reinterpret_cast<char *>(nv12.data()), nv12.size()) ||
        (inter && !file.read(reinterpret_cast<char *>(second.data()), second.size()))) {
        std::printf("rate check: cannot read %s\n", clip.c_str());
        return false;
    }

    wv::FrameState frame;
    frame.config.width = width;
    frame.config.height = height;
    frame.config.base_qindex = qindex;
    frame.config.fixed_part = fixed_part;
    frame.config.prune_en = search_ctrl & 1;
    frame.config.guard_en = (search_ctrl >> 1) & 1;
    frame.config.guard_limit = (search_ctrl >> 16) & 0xFFFF;
    frame.geometry.init(width, height, 0);
    frame.qindex = qindex;
    frame.keyframe = true;
    wv::load_source(nv12.data(), frame.geometry, frame.source);
    frame.recon.init(frame.geometry);
    frame.context.set_defaults();

    std::string error;
    if (!wv::md_encode_frame(frame, error)) {
        std::printf("rate check: %s\n", error.c_str());
        return false;
    }
    wv::RefPicture reference;
    if (inter) {
        reference.picture = frame.recon;
        reference.buffer.width = width;
        reference.buffer.height = height;
        wv::store_recon_buffer(frame.recon, frame.geometry, reference.buffer.bytes);
        const wv::MiGrid previous = frame.mi;
        frame.rules.frame_type = 1;
        frame.keyframe = false;
        frame.config.ref_enable = 1;
        frame.refs[0] = &reference;
        frame.inter_refs = 1;
        frame.prev_mvs = &previous;
        wv::load_source(second.data(), frame.geometry, frame.source);
        if (!wv::md_encode_frame(frame, error)) {
            std::printf("rate check: %s\n", error.c_str());
            return false;
        }
    }
    wv::tok_frame(frame);

    int64_t rate = 0;
    bool saturated = false;
    for (const wv::SbItems &sb : frame.sbs) {
        for (const wv::Item &item : sb.items) {
            if (item.kind == wv::Item::kBlock) {
                rate += item.rate;
                for (const wv::TxBlock &tb : item.tx_blocks) {
                    const int is_inter = item.ref_frame != wv::kRefIntra ? 1 : 0;
                    saturated = saturated ||
                                wv::txb_rate(frame.costs, tb.level.data(), tb.tx_size, tb.tx_type,
                                             tb.plane, tb.nz_ctx, tb.eob, is_inter) == wv::kTxbRateMax;
                }
            } else if (item.kind == wv::Item::kPartition) {
                rate += wv::md_partition_rate(frame.costs, item);
            }
        }
    }
    int inter_blocks = 0;
    for (const wv::SbItems &sb : frame.sbs) {
        for (const wv::Item &item : sb.items) {
            inter_blocks += item.kind == wv::Item::kBlock && item.ref_frame != wv::kRefIntra;
        }
    }
    const int64_t coded = records_cost(frame.context, frame.tile_records[0], inter);
    std::printf("%s %dx%d qindex %d fixed_part %d search_ctrl 0x%x%s: rate %lld, coded symbols %lld\n",
                clip.c_str(), width, height, qindex, fixed_part, search_ctrl,
                inter ? (", inter frame of " + std::to_string(inter_blocks) + " inter blocks").c_str() : "",
                static_cast<long long>(rate), static_cast<long long>(coded));
    if (saturated) {
        std::printf("rate check: a transform block saturated its rate, pick another case\n");
        return false;
    }
    if (inter && inter_blocks == 0) {
        std::printf("rate check: the inter frame has no inter block\n");
        return false;
    }
    return rate == coded;
}

}  // namespace

int main(int argc, char **argv) {
    if (argc != 2) {
        std::printf("usage: wv_rate_check CLIP_DIR\n");
        return 2;
    }
    wv::init_tables();
    const std::string dir = argv[1];
    bool pass = true;
    pass &= check(dir + "/mandelbrot_130x70.nv12", 130, 70, 60, 0, 0);
    pass &= check(dir + "/mandelbrot_130x70.nv12", 130, 70, 200, 0, 0x10000003);
    pass &= check(dir + "/smptebars_136x80.nv12", 136, 80, 100, 0, 0x03840002);
    pass &= check(dir + "/smptebars_136x80.nv12", 136, 80, 40, 5, 0);
    pass &= check(dir + "/testsrc2_72x40.nv12", 72, 40, 180, 3, 0);
    pass &= check(dir + "/testsrc2_72x40.nv12", 72, 40, 100, 0, 0x00010001);
    pass &= check(dir + "/pan_mid_136x80.nv12", 136, 80, 100, 0, 0, true);
    pass &= check(dir + "/pan_mid_136x80.nv12", 136, 80, 180, 0, 0x4E200003, true);
    pass &= check(dir + "/pan_back_72x40.nv12", 72, 40, 40, 0, 0, true);
    std::printf("%s\n", pass ? "TEST PASSED" : "TEST FAILED: rates differ from the coded symbols");
    return pass ? 0 : 1;
}
