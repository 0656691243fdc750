// ============================================================================
// wv_model_dpi.cc : C entry points for testbench DPI calls
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "wv_model.h"
#include "wv_model_inter.h"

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

// ----------------------------------------------------------------------------
// Reference MV list and single_ref contexts on a mode info grid
// ----------------------------------------------------------------------------

namespace {

struct MvRefState {
    wv::MiGrid grid;
    wv::MiGrid prev;
    int use_prev_mvs = 0;
};

MvRefState &mvref_state() {
    static MvRefState state;
    return state;
}

bool mvref_unit_inside(int mi_row, int mi_col) {
    const wv::MiGrid &grid = mvref_state().grid;
    return mi_row >= 0 && mi_row < grid.mi_rows && mi_col >= 0 && mi_col < grid.mi_cols;
}

}  // namespace

// Starts a frame of mi_rows x mi_cols 8x8 units. Every unit of the frame and
// of the previous frame's MV field is intra until set.
void wv_model_mvref_frame(int mi_rows, int mi_cols, int use_prev_mvs) {
    mvref_state().grid.init(mi_rows, mi_cols);
    mvref_state().prev.init(mi_rows, mi_cols);
    mvref_state().use_prev_mvs = use_prev_mvs ? 1 : 0;
}

// One unit of the frame: ref_frame 0 intra, 1 LAST, 2 GOLDEN, 3 ALTREF;
// inter_mode 0 NEARESTMV, 1 NEARMV, 2 ZEROMV, 3 NEWMV; vector in eighth pels.
// Returns 1 for a unit outside the frame, which is ignored.
int wv_model_mvref_set_mi(int mi_row, int mi_col, int ref_frame, int inter_mode, int mv_row,
                          int mv_col) {
    if (!mvref_unit_inside(mi_row, mi_col) || ref_frame < 0 || ref_frame > 3 || inter_mode < 0 ||
        inter_mode > 3) {
        return 1;
    }
    wv::MiInfo &info = mvref_state().grid.at(mi_row, mi_col);
    info.ref_frame = ref_frame;
    info.inter_mode = inter_mode;
    info.mv.row = mv_row;
    info.mv.col = mv_col;
    return 0;
}

// One entry of the previous frame's MV field
int wv_model_mvref_set_prev(int mi_row, int mi_col, int ref_frame, int mv_row, int mv_col) {
    if (!mvref_unit_inside(mi_row, mi_col) || ref_frame < 0 || ref_frame > 3) {
        return 1;
    }
    wv::MiInfo &info = mvref_state().prev.at(mi_row, mi_col);
    info.ref_frame = ref_frame;
    info.mv.row = mv_row;
    info.mv.col = mv_col;
    return 0;
}

// List of a block of width x height luma pixels (8 to 64, the inter shapes)
// at (mi_row, mi_col) for ref_frame 1 to 3, in a tile of mi columns
// [tile_start, tile_end). nearest and near are the decoder's NEARESTMV and
// NEARMV (clamped, odd components lowered toward zero), so nearest is also
// the NEWMV base. Returns the number of distinct candidates found (0 to 2),
// or -1 for an invalid query.
int wv_model_mvref_list(int tile_start, int tile_end, int mi_row, int mi_col, int width,
                        int height, int ref_frame, int *nearest_row, int *nearest_col,
                        int *near_row, int *near_col, int *mode_ctx) {
    const MvRefState &state = mvref_state();
    const bool shape_ok = (width == 8 || width == 16 || width == 32 || width == 64) &&
                          (height == 8 || height == 16 || height == 32 || height == 64) &&
                          width <= 2 * height && height <= 2 * width;
    if (!shape_ok || !mvref_unit_inside(mi_row, mi_col) || ref_frame < 1 || ref_frame > 3 ||
        tile_start < 0 || tile_end > state.grid.mi_cols || mi_col < tile_start ||
        mi_col >= tile_end) {
        return -1;
    }
    wv::MvRefQuery query;
    query.mi_row = mi_row;
    query.mi_col = mi_col;
    query.width = width;
    query.height = height;
    query.ref_frame = ref_frame;
    query.tile_mi_col_start = tile_start;
    query.tile_mi_col_end = tile_end;
    wv::MvRefList list;
    wv::find_mv_refs(state.grid, state.use_prev_mvs ? &state.prev : nullptr, query, list);
    *nearest_row = list.nearest.row;
    *nearest_col = list.nearest.col;
    *near_row = list.near.row;
    *near_col = list.near.col;
    *mode_ctx = list.mode_ctx;
    return list.found;
}

// single_ref contexts of a block whose top-left unit is (mi_row, mi_col)
int wv_model_mvref_ref_ctx(int tile_start, int mi_row, int mi_col, int *p1_ctx, int *p2_ctx) {
    if (!mvref_unit_inside(mi_row, mi_col) || mi_col < tile_start) {
        return -1;
    }
    wv::single_ref_contexts(mvref_state().grid, tile_start, mi_row, mi_col, *p1_ctx, *p2_ctx);
    return 0;
}

}
