// ============================================================================
// wv_model_seg.cc : ROI segment map and segment tree probabilities
// ============================================================================

#include <algorithm>

#include "wv_model.h"

namespace wv {

// ----------------------------------------------------------------------------
// Segment map
// ----------------------------------------------------------------------------

void seg_build_map(FrameState &frame) {
    const FrameConfig &config = frame.config;
    const Geometry &geometry = frame.geometry;
    frame.segment.clear();
    for (int s = 0; s < 8; s++) {
        frame.seg_qindex[s] = frame.qindex;
    }
    if (!config.roi_enable || config.roi_count == 0) {
        return;
    }

    // Segment qindex, limited to 0 to 255
    for (int r = 0; r < config.roi_count; r++) {
        frame.seg_qindex[r + 1] = std::min(255, std::max(0, frame.qindex + config.roi_delta[r]));
    }

    // Highest-numbered rectangle wins
    frame.segment.assign(static_cast<size_t>(geometry.mi_rows) * geometry.mi_cols, 0);
    for (int row = 0; row < geometry.mi_rows; row++) {
        for (int col = 0; col < geometry.mi_cols; col++) {
            int segment = 0;
            for (int r = 0; r < config.roi_count; r++) {
                if (col >= config.roi_x0[r] && col < config.roi_x1[r] && row >= config.roi_y0[r] &&
                    row < config.roi_y1[r]) {
                    segment = r + 1;
                }
            }
            frame.segment[static_cast<size_t>(row) * geometry.mi_cols + col] =
                static_cast<uint8_t>(segment);
        }
    }
}

int seg_of_unit(const FrameState &frame, int mi_row, int mi_col) {
    if (frame.segment.empty()) {
        return 0;
    }
    return frame.segment[static_cast<size_t>(mi_row) * frame.geometry.mi_cols + mi_col];
}

int seg_qindex_of(const FrameState &frame, int segment) {
    return frame.segment.empty() ? frame.qindex : frame.seg_qindex[segment];
}

// ----------------------------------------------------------------------------
// Tree probabilities
// ----------------------------------------------------------------------------

void seg_tree_probs(FrameState &frame) {
    uint32_t c[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    for (const SbItems &sb : frame.sbs) {
        for (const Item &item : sb.items) {
            if (item.kind == Item::kBlock) {
                c[item.seg_id]++;
            }
        }
    }

    // Nodes in the decoder's order of the tree
    const uint32_t n0[7] = {c[0] + c[1] + c[2] + c[3], c[0] + c[1], c[4] + c[5], c[0], c[2], c[4],
                            c[6]};
    const uint32_t n1[7] = {c[4] + c[5] + c[6] + c[7], c[2] + c[3], c[6] + c[7], c[1], c[3], c[5],
                            c[7]};
    for (int k = 0; k < 7; k++) {
        frame.seg_tree[k] = count_probability(n0[k], n1[k]);
    }
}

}  // namespace wv
