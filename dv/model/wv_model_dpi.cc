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

    wv::choose_updates(frame.context, count_words, frame_type == 1, frame.updates);
    wv::ProbContext saved;
    wv::pending_context(frame, count_words, saved);

    frame.updates.after.to_flat(cur);
    saved.to_flat(pending);
    std::vector<uint8_t> before(wv::kProbCtxSize);
    frame.updates.before.to_flat(before.data());
    for (int i = 0; i < wv::kProbCtxSize; i++) {
        if (cur[i] == before[i]) {
            update_store[i] = 0;
            continue;
        }
        const int code = wv::is_mv_offset(i) ? cur[i] >> 1 : wv::delta_index(cur[i], before[i]);
        update_store[i] = static_cast<unsigned short>(0x100 | code);
    }
    for (int t = 0; t < 4; t++) {
        update_probs[t] = static_cast<unsigned char>(frame.updates.coef_update[t]);
    }
    return 0;
}

// ----------------------------------------------------------------------------
// Rate control, one instance, called in a frame's order of events
// ----------------------------------------------------------------------------

static wv::RateControl &dpi_rate_control() {
    static wv::RateControl rc;
    return rc;
}

static wv::RcGrant &dpi_grant() {
    static wv::RcGrant grant;
    return grant;
}

void wv_model_rc_reset() {
    dpi_rate_control().reset();
    dpi_grant() = wv::RcGrant();
}

// desc holds the 48 descriptor words. The frame's layer, class, keyframe flag
// and SB count come from the frame controller's resolution.
void wv_model_rc_grant(const unsigned int *desc, int layer, int intra, int keyframe, int sbs,
                       int *qindex, int *lf_level, int *est_log, int *reinit) {
    wv::init_tables();
    const wv::FrameConfig config = wv::config_from_words(desc);
    wv::RcFrame frame;
    frame.layer = layer;
    frame.intra = intra;
    frame.keyframe = keyframe;
    frame.sbs = sbs;
    dpi_grant() = dpi_rate_control().grant(wv::rc_config(config), frame);
    *qindex = dpi_grant().qindex;
    *lf_level = dpi_grant().lf_level;
    *est_log = dpi_grant().est_log;
    *reinit = dpi_grant().reinit;
}

void wv_model_rc_enter_write() {
    dpi_rate_control().enter_write(dpi_grant());
}

// Drop decision of the frame in the write phase; 1 drops it
int wv_model_rc_overflows(long long bytes) {
    return dpi_rate_control().overflows(bytes) ? 1 : 0;
}

void wv_model_rc_commit(long long bytes) {
    dpi_rate_control().commit(bytes);
}

void wv_model_rc_drop(long long bytes) {
    dpi_rate_control().drop(bytes);
}

void wv_model_rc_discard() {
    dpi_rate_control().discard();
}

int wv_model_rc_log(long long x) {
    return wv::rc_log(static_cast<uint64_t>(x));
}

long long wv_model_rc_exp(int l) {
    return static_cast<long long>(wv::rc_exp(l));
}

}
