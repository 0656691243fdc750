// ============================================================================
// wv_model_dpi.cc : C entry points for testbench DPI calls
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "wv_model.h"

extern "C" {

// Returns 0 on success, 1 when the model cannot code the input, 2 on file errors
int wv_model_encode(const char *config_path, const char *input_path, const char *output_prefix) {
    std::string error;
    const int result = wv::encode_files(config_path, input_path, output_prefix, error);
    if (result != 0) {
        std::fprintf(stderr, "wv_model_encode: %s\n", error.c_str());
    }
    return result;
}

// ----------------------------------------------------------------------------
// Frame end of the probability engine on flat contexts
// ----------------------------------------------------------------------------

// pre and the outputs cur and pending hold 2,039 bytes, counts the 1,024 count
// words of five fields each. update_store takes {update, code} per context
// byte as the update store gives it, and update_probs the four flags.
int wv_model_prob_frame_end(const unsigned char *pre, const unsigned int *counts, int frame_type,
                            int error_res, int frame_parallel, int last_was_key,
                            unsigned char *cur, unsigned char *pending,
                            unsigned short *update_store, unsigned char *update_probs) {
    wv::init_tables();
    wv::FrameState frame;
    frame.context.from_flat(pre);
    frame.rules.frame_type = frame_type;
    frame.rules.error_res = error_res ? 1 : 0;
    frame.rules.frame_parallel = (error_res || frame_parallel) ? 1 : 0;
    frame.last_was_key = last_was_key ? 1 : 0;
    const std::vector<uint32_t> count_words(counts, counts + wv::kCountWords * wv::kCountFields);

    wv::choose_updates(frame.context, count_words, frame.updates);
    wv::ProbContext saved;
    wv::pending_context(frame, count_words, saved);

    frame.updates.after.to_flat(cur);
    saved.to_flat(pending);
    std::vector<uint8_t> before(wv::kProbCtxSize);
    frame.updates.before.to_flat(before.data());
    for (int i = 0; i < wv::kProbCtxSize; i++) {
        update_store[i] = (cur[i] != before[i])
                              ? static_cast<unsigned short>(0x100 | wv::delta_index(cur[i], before[i]))
                              : 0;
    }
    for (int t = 0; t < 4; t++) {
        update_probs[t] = static_cast<unsigned char>(frame.updates.coef_update[t]);
    }
    return 0;
}

}
