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

// Cost of every bool the writer codes for one tile's records
int64_t records_cost(const wv::ProbContext &context, const std::vector<wv::SymRecord> &records) {
    int64_t cost = 0;
    for (const wv::SymRecord &rec : records) {
        switch (rec.kind) {
        case wv::kSymPartition: {
            const uint8_t *p = wv::kKfPartitionProbs[rec.ctx & 0xF];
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
            cost += wv::intra_mode_cost(rec.value, wv::kf_uv_mode_probs(rec.ctx));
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

bool check(const std::string &clip, int width, int height, int qindex, int fixed_part,
           int search_ctrl) {
    std::ifstream file(clip, std::ios::binary);
    std::vector<uint8_t> nv12(static_cast<size_t>(width) * height * 3 / 2);
    if (!file.read(reinterpret_cast<char *>(nv12.data()), nv12.size())) {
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
    wv::tok_frame(frame);

    int64_t rate = 0;
    bool saturated = false;
    for (const wv::SbItems &sb : frame.sbs) {
        for (const wv::Item &item : sb.items) {
            if (item.kind == wv::Item::kBlock) {
                rate += item.rate;
                for (const wv::TxBlock &tb : item.tx_blocks) {
                    saturated = saturated ||
                                wv::txb_rate(frame.costs, tb.level.data(), tb.tx_size, tb.tx_type,
                                             tb.plane, tb.nz_ctx, tb.eob, 0) == wv::kTxbRateMax;
                }
            } else if (item.kind == wv::Item::kPartition) {
                rate += wv::md_partition_rate(frame.costs, item);
            }
        }
    }
    const int64_t coded = records_cost(frame.context, frame.tile_records[0]);
    std::printf("%s %dx%d qindex %d fixed_part %d search_ctrl 0x%x: rate %lld, coded symbols %lld\n",
                clip.c_str(), width, height, qindex, fixed_part, search_ctrl,
                static_cast<long long>(rate), static_cast<long long>(coded));
    if (saturated) {
        std::printf("rate check: a transform block saturated its rate, pick another case\n");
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
    std::printf("%s\n", pass ? "TEST PASSED" : "TEST FAILED: rates differ from the coded symbols");
    return pass ? 0 : 1;
}
