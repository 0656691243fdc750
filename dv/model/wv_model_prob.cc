// ============================================================================
// wv_model_prob.cc : saved contexts, reset rules and backward adaptation
// ============================================================================

#include <algorithm>
#include <cstring>

#include "wv_model.h"

namespace wv {

// ----------------------------------------------------------------------------
// Defaults
// ----------------------------------------------------------------------------

// Band 0 has three contexts, so its contexts 3 to 5 hold 128 as the context
// store does. They are never coded or adapted.
void ProbContext::set_defaults() {
    static_assert(sizeof(kDefaultInterProbs) == sizeof(inter), "inter default table length");
    std::memcpy(tx, kDefaultTxProbs, sizeof(tx));
    std::memcpy(inter, kDefaultInterProbs, sizeof(inter));
    for (int t = 0; t < 4; t++) {
        for (int ptype = 0; ptype < 2; ptype++) {
            for (int ref = 0; ref < 2; ref++) {
                for (int band = 0; band < 6; band++) {
                    for (int ctx = 0; ctx < 6; ctx++) {
                        for (int node = 0; node < 3; node++) {
                            coef[t][ptype][ref][band][ctx][node] =
                                (band == 0 && ctx >= 3)
                                    ? 128
                                    : kDefaultCoefProbs[t][ptype][ref][band][ctx][node];
                        }
                    }
                }
            }
        }
    }
    std::memcpy(skip, kDefaultSkipProbs, sizeof(skip));
}

void ProbContext::to_flat(uint8_t *flat) const {
    std::memcpy(flat + kProbOfsTx8, tx, sizeof(tx));
    std::memcpy(flat + kProbOfsCoef, coef, sizeof(coef));
    std::memcpy(flat + kProbOfsSkip, skip, sizeof(skip));
    std::memcpy(flat + kProbOfsInter, inter, sizeof(inter));
}

void ProbContext::from_flat(const uint8_t *flat) {
    std::memcpy(tx, flat + kProbOfsTx8, sizeof(tx));
    std::memcpy(coef, flat + kProbOfsCoef, sizeof(coef));
    std::memcpy(skip, flat + kProbOfsSkip, sizeof(skip));
    std::memcpy(inter, flat + kProbOfsInter, sizeof(inter));
}

// ----------------------------------------------------------------------------
// Context fields of a frame
// ----------------------------------------------------------------------------

ContextRules derive_context_rules(const FrameConfig &config, int frame_type) {
    ContextRules rules;
    rules.frame_type = frame_type;
    rules.error_res = config.error_res ? 1 : 0;
    rules.reset_ctx = (frame_type == 2 && !config.error_res) ? config.reset_ctx : 0;
    rules.refresh_ctx = config.error_res ? 0 : config.refresh_ctx;
    rules.frame_parallel = config.error_res ? 1 : config.frame_parallel;
    rules.ctx_idx = (frame_type != 1 || config.error_res) ? 0 : config.frame_ctx_idx;
    return rules;
}

void apply_context_resets(const ContextRules &rules, ProbContext saved[4]) {
    const bool reset_all = rules.frame_type == 0 || rules.error_res ||
                           (rules.frame_type == 2 && rules.reset_ctx == 3);
    if (reset_all) {
        for (int i = 0; i < 4; i++) {
            saved[i].set_defaults();
        }
    } else if (rules.frame_type == 2 && rules.reset_ctx == 2) {
        saved[rules.ctx_idx].set_defaults();
    }
}

// ----------------------------------------------------------------------------
// Backward adaptation
// ----------------------------------------------------------------------------

static uint8_t merge_prob(uint8_t pre, uint32_t ct0, uint32_t ct1, uint32_t count_sat,
                          uint32_t max_factor) {
    const uint64_t den = static_cast<uint64_t>(ct0) + ct1;
    if (den == 0) {
        return pre;
    }
    const uint64_t raw = (static_cast<uint64_t>(ct0) * 256 + (den >> 1)) / den;
    const int prob = static_cast<int>(std::min<uint64_t>(255, std::max<uint64_t>(1, raw)));
    const uint32_t count = static_cast<uint32_t>(std::min<uint64_t>(den, count_sat));
    const uint32_t factor = max_factor * count / count_sat;
    return static_cast<uint8_t>((pre * (256 - factor) + prob * factor + 128) >> 8);
}

// The coefficient probabilities adapt from the loaded context. Every other
// byte keeps the frame's coded value, which is what the decoder saves after a
// key or intra-only frame.
void adapt_context(const ProbContext &pre, const ProbContext &coded,
                   const std::vector<uint32_t> &counts, uint32_t update_factor, ProbContext &out) {
    const uint32_t kCountSat = 24;
    out = coded;
    for (int tx = 0; tx < 4; tx++) {
        for (int ptype = 0; ptype < 2; ptype++) {
            for (int ref = 0; ref < 2; ref++) {
                for (int band = 0; band < 6; band++) {
                    for (int ctx = 0; ctx < (band == 0 ? 3 : 6); ctx++) {
                        const int word = (((tx * 2 + ptype) * 2 + ref) * 6 + band) * 6 + ctx;
                        const uint32_t *n = &counts[word * kCountFields];
                        const uint8_t *from = pre.coef[tx][ptype][ref][band][ctx];
                        uint8_t *to = out.coef[tx][ptype][ref][band][ctx];
                        to[0] = merge_prob(from[0], n[3], n[4] - n[3], kCountSat, update_factor);
                        to[1] = merge_prob(from[1], n[0], n[1] + n[2], kCountSat, update_factor);
                        to[2] = merge_prob(from[2], n[1], n[2], kCountSat, update_factor);
                    }
                }
            }
        }
    }
}

// 128 after a committed keyframe for inter frames, 112 otherwise
uint32_t update_factor(int frame_type, int last_was_key) {
    return (frame_type == 1 && last_was_key) ? 128 : 112;
}

// With frame_parallel_decoding_mode the decoder saves the coded
// probabilities without adaptation
void pending_context(const FrameState &frame, const std::vector<uint32_t> &counts,
                     ProbContext &out) {
    if (frame.rules.frame_parallel) {
        out = frame.updates.after;
        return;
    }
    adapt_context(frame.updates.before, frame.updates.after, counts,
                  update_factor(frame.rules.frame_type, frame.last_was_key), out);

    // Inter frames also adapt the skip, mode, reference, partition and
    // motion vector groups from the loaded context
    if (frame.rules.frame_type == 1) {
        std::vector<uint8_t> pre(kProbCtxSize);
        std::vector<uint8_t> adapted(kProbCtxSize);
        frame.updates.before.to_flat(pre.data());
        out.to_flat(adapted.data());
        adapt_inter_groups(pre.data(), counts, adapted.data());
        out.from_flat(adapted.data());
    }
}

}  // namespace wv
