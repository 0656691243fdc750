// ============================================================================
// wv_delta_check.cc : update codes and costs against the decoder's mapping
// ============================================================================

#include <cstdio>

#include "wv_model.h"

// Update code of (o, v) by the closed form of the Probability Engine Unit,
// section 4.4
static int spec_update_code(int o, int v) {
    int m, x;
    if (o <= 128) {
        m = o - 1;
        x = v - 1;
    } else {
        m = 255 - o;
        x = 255 - v;
    }
    int r;
    if (x > 2 * m) {
        r = x;
    } else if (x >= m) {
        r = 2 * (x - m);
    } else {
        r = 2 * (m - x) - 1;
    }
    if (r % 13 == 7) {
        return (r - 7) / 13;
    }
    return 19 + r - (r + 5) / 13;
}

static int spec_length(int d) {
    if (d <= 15) return 5;
    if (d <= 31) return 6;
    if (d <= 63) return 8;
    if (d <= 128) return 10;
    return 11;
}

int main() {
    int errors = 0;
    for (int o = 1; o <= 255; o++) {
        for (int v = 1; v <= 255; v++) {
            if (o == v) {
                continue;
            }
            const int d = wv::delta_index(v, o);
            const int spec = spec_update_code(o, v);
            if (d != spec || wv::delta_decode(spec, o) != v || wv::delta_bits(d) != spec_length(d)) {
                if (errors < 10) {
                    std::printf("o %d v %d: decoder index %d, closed form %d, length %d against %d\n",
                                o, v, d, spec, wv::delta_bits(d), spec_length(d));
                }
                errors++;
            }
        }
    }
    const int costs[][2] = {{1, 2048}, {4, 1536}, {128, 256}, {252, 6}, {255, 1}};
    for (const auto &cost : costs) {
        if (wv::zero_cost(cost[0]) != cost[1]) {
            std::printf("C(%d) = %d, expected %d\n", cost[0], wv::zero_cost(cost[0]), cost[1]);
            errors++;
        }
    }
    if (wv::zero_cost(4) - wv::zero_cost(252) != 1530 || 396 * wv::zero_cost(252) != 2376) {
        std::printf("flag costs differ from 1530 and 2376\n");
        errors++;
    }
    std::printf("%d pairs checked, %d errors\n", 255 * 254, errors);
    std::printf(errors ? "TEST FAILED: update codes\n" : "TEST PASSED\n");
    return errors ? 1 : 0;
}
