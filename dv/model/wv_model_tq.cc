// ============================================================================
// wv_model_tq.cc : forward transform, quantizer and decoder inverse
// ============================================================================

#include "wv_model_tq.h"

#include <algorithm>
#include <cstdlib>

#include "wv_model_tables.h"

namespace wv {

// ----------------------------------------------------------------------------
// Forward 1-D transforms
// ----------------------------------------------------------------------------

typedef int64_t Wide;

enum CosIndex {
    C1 = 16364, C2 = 16305, C3 = 16207, C4 = 16069, C5 = 15893, C6 = 15679, C7 = 15426,
    C8 = 15137, C9 = 14811, C10 = 14449, C11 = 14053, C12 = 13623, C13 = 13160, C14 = 12665,
    C15 = 12140, C16 = 11585, C17 = 11003, C18 = 10394, C19 = 9760, C20 = 9102, C21 = 8423,
    C22 = 7723, C23 = 7005, C24 = 6270, C25 = 5520, C26 = 4756, C27 = 3981, C28 = 3196,
    C29 = 2404, C30 = 1606, C31 = 804,
};

enum SinIndex {
    S1 = 5283, S2 = 9929, S3 = 13377, S4 = 15212,
};

static inline Wide rnd14(Wide value) {
    return (value + 8192) >> 14;
}

static void fdct4(const Wide *x, Wide *y) {
    const Wide s0 = x[0] + x[3];
    const Wide s1 = x[1] + x[2];
    const Wide s2 = x[1] - x[2];
    const Wide s3 = x[0] - x[3];
    y[0] = rnd14((s0 + s1) * C16);
    y[2] = rnd14((s0 - s1) * C16);
    y[1] = rnd14(s3 * C8 + s2 * C24);
    y[3] = rnd14(s3 * C24 - s2 * C8);
}

static void fdct8(const Wide *x, Wide *y) {
    Wide a[4];
    Wide even[4];
    for (int i = 0; i < 4; i++) {
        a[i] = x[i] + x[7 - i];
    }
    const Wide b0 = x[0] - x[7];
    const Wide b1 = x[1] - x[6];
    const Wide b2 = x[2] - x[5];
    const Wide b3 = x[3] - x[4];
    fdct4(a, even);
    for (int i = 0; i < 4; i++) {
        y[2 * i] = even[i];
    }

    const Wide p = rnd14((b1 - b2) * C16);
    const Wide q = rnd14((b1 + b2) * C16);
    const Wide u0 = b3 + p;
    const Wide u1 = b3 - p;
    const Wide u2 = b0 - q;
    const Wide u3 = b0 + q;
    y[1] = rnd14(u0 * C28 + u3 * C4);
    y[3] = rnd14(u2 * C12 - u1 * C20);
    y[5] = rnd14(u1 * C12 + u2 * C20);
    y[7] = rnd14(u3 * C28 - u0 * C4);
}

static void fdct16(const Wide *x, Wide *y) {
    Wide a[8];
    Wide even[8];
    Wide s[8];
    for (int i = 0; i < 8; i++) {
        a[i] = x[i] + x[15 - i];
        s[7 - i] = x[i] - x[15 - i];
    }
    fdct8(a, even);
    for (int i = 0; i < 8; i++) {
        y[2 * i] = even[i];
    }

    const Wide p2 = rnd14((s[5] - s[2]) * C16);
    const Wide p3 = rnd14((s[4] - s[3]) * C16);
    const Wide p4 = rnd14((s[4] + s[3]) * C16);
    const Wide p5 = rnd14((s[5] + s[2]) * C16);
    const Wide t0 = s[0] + p3;
    const Wide t1 = s[1] + p2;
    const Wide t2 = s[1] - p2;
    const Wide t3 = s[0] - p3;
    const Wide t4 = s[7] - p4;
    const Wide t5 = s[6] - p5;
    const Wide t6 = s[6] + p5;
    const Wide t7 = s[7] + p4;

    const Wide q1 = rnd14(t6 * C24 - t1 * C8);
    const Wide q2 = rnd14(t2 * C24 + t5 * C8);
    const Wide q5 = rnd14(t2 * C8 - t5 * C24);
    const Wide q6 = rnd14(t1 * C24 + t6 * C8);
    const Wide u0 = t0 + q1;
    const Wide u1 = t0 - q1;
    const Wide u2 = t3 + q2;
    const Wide u3 = t3 - q2;
    const Wide u4 = t4 - q5;
    const Wide u5 = t4 + q5;
    const Wide u6 = t7 - q6;
    const Wide u7 = t7 + q6;

    y[1] = rnd14(u0 * C30 + u7 * C2);
    y[9] = rnd14(u1 * C14 + u6 * C18);
    y[5] = rnd14(u2 * C22 + u5 * C10);
    y[13] = rnd14(u3 * C6 + u4 * C26);
    y[3] = rnd14(u4 * C6 - u3 * C26);
    y[11] = rnd14(u5 * C22 - u2 * C10);
    y[7] = rnd14(u6 * C14 - u1 * C18);
    y[15] = rnd14(u7 * C30 - u0 * C2);
}

static void fdct32(const Wide *x, Wide *y) {
    Wide a[16];
    Wide even[16];
    Wide d[16];
    for (int i = 0; i < 16; i++) {
        a[i] = x[i] + x[31 - i];
        d[15 - i] = x[i] - x[31 - i];
    }
    fdct16(a, even);
    for (int i = 0; i < 16; i++) {
        y[2 * i] = even[i];
    }

    // Step 1
    Wide e[16];
    for (int i = 0; i < 4; i++) {
        e[i] = d[i];
        e[12 + i] = d[12 + i];
    }
    e[4] = rnd14((d[11] - d[4]) * C16);
    e[5] = rnd14((d[10] - d[5]) * C16);
    e[6] = rnd14((d[9] - d[6]) * C16);
    e[7] = rnd14((d[8] - d[7]) * C16);
    e[8] = rnd14((d[8] + d[7]) * C16);
    e[9] = rnd14((d[9] + d[6]) * C16);
    e[10] = rnd14((d[10] + d[5]) * C16);
    e[11] = rnd14((d[11] + d[4]) * C16);

    // Step 2
    Wide f[16];
    for (int i = 0; i < 4; i++) {
        f[i] = e[i] + e[7 - i];
        f[7 - i] = e[i] - e[7 - i];
        f[15 - i] = e[15 - i] + e[8 + i];
        f[8 + i] = e[15 - i] - e[8 + i];
    }

    // Step 3
    Wide g[16];
    g[0] = f[0];
    g[1] = f[1];
    g[6] = f[6];
    g[7] = f[7];
    g[8] = f[8];
    g[9] = f[9];
    g[14] = f[14];
    g[15] = f[15];
    g[2] = rnd14(f[13] * C24 - f[2] * C8);
    g[3] = rnd14(f[12] * C24 - f[3] * C8);
    g[4] = rnd14(0 - f[4] * C24 - f[11] * C8);
    g[5] = rnd14(0 - f[5] * C24 - f[10] * C8);
    g[10] = rnd14(f[10] * C24 - f[5] * C8);
    g[11] = rnd14(f[11] * C24 - f[4] * C8);
    g[12] = rnd14(f[12] * C8 + f[3] * C24);
    g[13] = rnd14(f[13] * C8 + f[2] * C24);

    // Step 4
    Wide h[16];
    h[0] = g[0] + g[3];
    h[1] = g[1] + g[2];
    h[2] = g[1] - g[2];
    h[3] = g[0] - g[3];
    h[4] = g[7] - g[4];
    h[5] = g[6] - g[5];
    h[6] = g[6] + g[5];
    h[7] = g[7] + g[4];
    h[8] = g[8] + g[11];
    h[9] = g[9] + g[10];
    h[10] = g[9] - g[10];
    h[11] = g[8] - g[11];
    h[12] = g[15] - g[12];
    h[13] = g[14] - g[13];
    h[14] = g[14] + g[13];
    h[15] = g[15] + g[12];

    // Step 5
    Wide k[16];
    k[0] = h[0];
    k[3] = h[3];
    k[4] = h[4];
    k[7] = h[7];
    k[8] = h[8];
    k[11] = h[11];
    k[12] = h[12];
    k[15] = h[15];
    k[1] = rnd14(h[14] * C28 - h[1] * C4);
    k[2] = rnd14(0 - h[2] * C28 - h[13] * C4);
    k[5] = rnd14(h[10] * C12 - h[5] * C20);
    k[6] = rnd14(0 - h[6] * C12 - h[9] * C20);
    k[9] = rnd14(h[9] * C12 - h[6] * C20);
    k[10] = rnd14(h[10] * C20 + h[5] * C12);
    k[13] = rnd14(h[13] * C28 - h[2] * C4);
    k[14] = rnd14(h[14] * C4 + h[1] * C28);

    // Step 6
    Wide m[16];
    m[0] = k[0] + k[1];
    m[1] = k[0] - k[1];
    m[2] = k[3] - k[2];
    m[3] = k[3] + k[2];
    m[4] = k[4] + k[5];
    m[5] = k[4] - k[5];
    m[6] = k[7] - k[6];
    m[7] = k[7] + k[6];
    m[8] = k[8] + k[9];
    m[9] = k[8] - k[9];
    m[10] = k[11] - k[10];
    m[11] = k[11] + k[10];
    m[12] = k[12] + k[13];
    m[13] = k[12] - k[13];
    m[14] = k[15] - k[14];
    m[15] = k[15] + k[14];

    // Step 7
    y[1] = rnd14(m[0] * C31 + m[15] * C1);
    y[3] = rnd14(m[8] * C3 - m[7] * C29);
    y[5] = rnd14(m[4] * C27 + m[11] * C5);
    y[7] = rnd14(m[12] * C7 - m[3] * C25);
    y[9] = rnd14(m[2] * C23 + m[13] * C9);
    y[11] = rnd14(m[10] * C11 - m[5] * C21);
    y[13] = rnd14(m[6] * C19 + m[9] * C13);
    y[15] = rnd14(m[14] * C15 - m[1] * C17);
    y[17] = rnd14(m[1] * C15 + m[14] * C17);
    y[19] = rnd14(m[9] * C19 - m[6] * C13);
    y[21] = rnd14(m[5] * C11 + m[10] * C21);
    y[23] = rnd14(m[13] * C23 - m[2] * C9);
    y[25] = rnd14(m[3] * C7 + m[12] * C25);
    y[27] = rnd14(m[11] * C27 - m[4] * C5);
    y[29] = rnd14(m[7] * C3 + m[8] * C29);
    y[31] = rnd14(m[15] * C31 - m[0] * C1);
}

static void fadst4(const Wide *x, Wide *y) {
    y[0] = rnd14(x[0] * S1 + x[1] * S2 + x[2] * S3 + x[3] * S4);
    y[1] = rnd14((x[0] + x[1] - x[3]) * S3);
    y[2] = rnd14(x[0] * S4 - x[1] * S1 - x[2] * S3 + x[3] * S2);
    y[3] = rnd14(x[0] * S2 - x[1] * S4 + x[2] * S3 - x[3] * S1);
}

static void fadst8(const Wide *x, Wide *y) {
    const Wide p0 = x[7] * C2 + x[0] * C30;
    const Wide p1 = x[7] * C30 - x[0] * C2;
    const Wide p2 = x[5] * C10 + x[2] * C22;
    const Wide p3 = x[5] * C22 - x[2] * C10;
    const Wide p4 = x[3] * C18 + x[4] * C14;
    const Wide p5 = x[3] * C14 - x[4] * C18;
    const Wide p6 = x[1] * C26 + x[6] * C6;
    const Wide p7 = x[1] * C6 - x[6] * C26;
    const Wide e0 = rnd14(p0 + p4);
    const Wide e1 = rnd14(p1 + p5);
    const Wide e2 = rnd14(p2 + p6);
    const Wide e3 = rnd14(p3 + p7);
    const Wide e4 = rnd14(p0 - p4);
    const Wide e5 = rnd14(p1 - p5);
    const Wide e6 = rnd14(p2 - p6);
    const Wide e7 = rnd14(p3 - p7);

    const Wide q4 = e4 * C8 + e5 * C24;
    const Wide q5 = e4 * C24 - e5 * C8;
    const Wide q6 = e7 * C8 - e6 * C24;
    const Wide q7 = e6 * C8 + e7 * C24;
    const Wide f0 = e0 + e2;
    const Wide f1 = e1 + e3;
    const Wide f2 = e0 - e2;
    const Wide f3 = e1 - e3;
    const Wide f4 = rnd14(q4 + q6);
    const Wide f5 = rnd14(q5 + q7);
    const Wide f6 = rnd14(q4 - q6);
    const Wide f7 = rnd14(q5 - q7);

    const Wide g2 = rnd14((f2 + f3) * C16);
    const Wide g3 = rnd14((f2 - f3) * C16);
    const Wide g6 = rnd14((f6 + f7) * C16);
    const Wide g7 = rnd14((f6 - f7) * C16);
    y[0] = f0;
    y[1] = 0 - f4;
    y[2] = g6;
    y[3] = 0 - g2;
    y[4] = g3;
    y[5] = 0 - g7;
    y[6] = f5;
    y[7] = 0 - f1;
}

static void fadst16(const Wide *x, Wide *y) {
    Wide p[16];
    p[0] = x[15] * C1 + x[0] * C31;
    p[1] = x[15] * C31 - x[0] * C1;
    p[2] = x[13] * C5 + x[2] * C27;
    p[3] = x[13] * C27 - x[2] * C5;
    p[4] = x[11] * C9 + x[4] * C23;
    p[5] = x[11] * C23 - x[4] * C9;
    p[6] = x[9] * C13 + x[6] * C19;
    p[7] = x[9] * C19 - x[6] * C13;
    p[8] = x[7] * C17 + x[8] * C15;
    p[9] = x[7] * C15 - x[8] * C17;
    p[10] = x[5] * C21 + x[10] * C11;
    p[11] = x[5] * C11 - x[10] * C21;
    p[12] = x[3] * C25 + x[12] * C7;
    p[13] = x[3] * C7 - x[12] * C25;
    p[14] = x[1] * C29 + x[14] * C3;
    p[15] = x[1] * C3 - x[14] * C29;

    Wide e[16];
    for (int i = 0; i < 8; i++) {
        e[i] = rnd14(p[i] + p[i + 8]);
        e[i + 8] = rnd14(p[i] - p[i + 8]);
    }

    const Wide q8 = e[8] * C4 + e[9] * C28;
    const Wide q9 = e[8] * C28 - e[9] * C4;
    const Wide q10 = e[10] * C20 + e[11] * C12;
    const Wide q11 = e[10] * C12 - e[11] * C20;
    const Wide q12 = e[13] * C4 - e[12] * C28;
    const Wide q13 = e[12] * C4 + e[13] * C28;
    const Wide q14 = e[15] * C20 - e[14] * C12;
    const Wide q15 = e[14] * C20 + e[15] * C12;

    Wide f[16];
    for (int i = 0; i < 4; i++) {
        f[i] = e[i] + e[i + 4];
        f[i + 4] = e[i] - e[i + 4];
    }
    f[8] = rnd14(q8 + q12);
    f[9] = rnd14(q9 + q13);
    f[10] = rnd14(q10 + q14);
    f[11] = rnd14(q11 + q15);
    f[12] = rnd14(q8 - q12);
    f[13] = rnd14(q9 - q13);
    f[14] = rnd14(q10 - q14);
    f[15] = rnd14(q11 - q15);

    const Wide w4 = f[4] * C8 + f[5] * C24;
    const Wide w5 = f[4] * C24 - f[5] * C8;
    const Wide w6 = f[7] * C8 - f[6] * C24;
    const Wide w7 = f[6] * C8 + f[7] * C24;
    const Wide w12 = f[12] * C8 + f[13] * C24;
    const Wide w13 = f[12] * C24 - f[13] * C8;
    const Wide w14 = f[15] * C8 - f[14] * C24;
    const Wide w15 = f[14] * C8 + f[15] * C24;

    Wide g[16];
    g[0] = f[0] + f[2];
    g[1] = f[1] + f[3];
    g[2] = f[0] - f[2];
    g[3] = f[1] - f[3];
    g[8] = f[8] + f[10];
    g[9] = f[9] + f[11];
    g[10] = f[8] - f[10];
    g[11] = f[9] - f[11];
    g[4] = rnd14(w4 + w6);
    g[5] = rnd14(w5 + w7);
    g[6] = rnd14(w4 - w6);
    g[7] = rnd14(w5 - w7);
    g[12] = rnd14(w12 + w14);
    g[13] = rnd14(w13 + w15);
    g[14] = rnd14(w12 - w14);
    g[15] = rnd14(w13 - w15);

    const Wide h2 = rnd14(0 - (g[2] + g[3]) * C16);
    const Wide h3 = rnd14((g[2] - g[3]) * C16);
    const Wide h6 = rnd14((g[6] + g[7]) * C16);
    const Wide h7 = rnd14((g[7] - g[6]) * C16);
    const Wide h10 = rnd14((g[10] + g[11]) * C16);
    const Wide h11 = rnd14((g[11] - g[10]) * C16);
    const Wide h14 = rnd14(0 - (g[14] + g[15]) * C16);
    const Wide h15 = rnd14((g[14] - g[15]) * C16);

    y[0] = g[0];
    y[1] = 0 - g[8];
    y[2] = g[12];
    y[3] = 0 - g[4];
    y[4] = h6;
    y[5] = h14;
    y[6] = h10;
    y[7] = h2;
    y[8] = h3;
    y[9] = h11;
    y[10] = h15;
    y[11] = h7;
    y[12] = g[5];
    y[13] = 0 - g[13];
    y[14] = g[9];
    y[15] = 0 - g[1];
}

static void forward_1d(bool adst, int n, const Wide *x, Wide *y) {
    switch (n) {
    case 4:
        adst ? fadst4(x, y) : fdct4(x, y);
        break;
    case 8:
        adst ? fadst8(x, y) : fdct8(x, y);
        break;
    case 16:
        adst ? fadst16(x, y) : fdct16(x, y);
        break;
    default:
        fdct32(x, y);
        break;
    }
}

// ----------------------------------------------------------------------------
// Forward 2-D transform
// ----------------------------------------------------------------------------

// Scaling between the passes, by size
static Wide row_input(int tx_size, int residual) {
    return static_cast<Wide>(residual) * (tx_size == kTx4x4 ? 16 : 4);
}

static Wide column_input(int tx_size, Wide t) {
    switch (tx_size) {
    case kTx16x16: return (t + 1) >> 2;
    case kTx32x32: return (t + 1 + (t > 0)) >> 2;
    default:       return t;
    }
}

static Wide coefficient(int tx_size, Wide v) {
    switch (tx_size) {
    case kTx4x4:   return (v + 1) >> 2;
    case kTx8x8:   return (v + (v < 0)) >> 1;
    case kTx16x16: return v;
    default:       return (v + 1 + (v < 0)) >> 2;
    }
}

void forward_transform(const int *residual, int tx_size, int tx_type, int *coef) {
    const int n = 4 << tx_size;
    bool vertical_adst = tx_type == kAdstDct || tx_type == kAdstAdst;
    bool horizontal_adst = tx_type == kDctAdst || tx_type == kAdstAdst;
    if (tx_size == kTx32x32) {
        vertical_adst = false;
        horizontal_adst = false;
    }

    // Rows with the horizontal kind
    Wide columns[32][32];
    Wide in[32];
    Wide out[32];
    for (int r = 0; r < n; r++) {
        for (int i = 0; i < n; i++) {
            in[i] = row_input(tx_size, residual[r * n + i]);
        }
        forward_1d(horizontal_adst, n, in, out);
        for (int k = 0; k < n; k++) {
            columns[k][r] = column_input(tx_size, out[k]);
        }
    }

    // Columns with the vertical kind
    for (int c = 0; c < n; c++) {
        forward_1d(vertical_adst, n, columns[c], out);
        for (int k = 0; k < n; k++) {
            const Wide value = coefficient(tx_size, out[k]);
            coef[k * n + c] = static_cast<int>(std::min<Wide>(32767, std::max<Wide>(-32767, value)));
        }
    }
}

// ----------------------------------------------------------------------------
// Quantizer
// ----------------------------------------------------------------------------

int quantize(int coef, int step, int round_factor, int scale_k) {
    const int64_t magnitude = std::abs(coef);
    const int64_t biased = scale_k * magnitude + ((static_cast<int64_t>(step) * round_factor) >> 7);
    const int64_t reciprocal = 65536 / step;
    int64_t level = (biased * reciprocal) >> 16;
    if (level * step > 32767 * scale_k + (scale_k - 1)) {
        level--;
    }
    return coef < 0 ? -static_cast<int>(level) : static_cast<int>(level);
}

int dequantize(int level, int step, int scale_k) {
    const int magnitude = (std::abs(level) * step) >> (scale_k - 1);
    return level < 0 ? -magnitude : magnitude;
}

// ----------------------------------------------------------------------------
// Inverse 1-D transforms
// ----------------------------------------------------------------------------

static inline int wrap16(Wide value) {
    return static_cast<int16_t>(static_cast<uint16_t>(value & 0xFFFF));
}

static void idct4(const Wide *in, Wide *out) {
    const Wide e0 = rnd14((in[0] + in[2]) * 11585);
    const Wide e1 = rnd14((in[0] - in[2]) * 11585);
    const Wide o0 = rnd14(in[1] * 6270 - in[3] * 15137);
    const Wide o1 = rnd14(in[1] * 15137 + in[3] * 6270);
    out[0] = e0 + o1;
    out[1] = e1 + o0;
    out[2] = e1 - o0;
    out[3] = e0 - o1;
}

static void iadst4(const Wide *in, Wide *out) {
    const Wide s0 = 5283 * in[0] + 15212 * in[2] + 9929 * in[3];
    const Wide s1 = 9929 * in[0] - 5283 * in[2] - 15212 * in[3];
    const Wide s2 = 13377 * (in[0] - in[2] + in[3]);
    const Wide s3 = 13377 * in[1];
    out[0] = rnd14(s0 + s3);
    out[1] = rnd14(s1 + s3);
    out[2] = rnd14(s2);
    out[3] = rnd14(s0 + s1 - s3);
}

static void idct8(const Wide *in, Wide *out) {
    const Wide a0 = rnd14((in[0] + in[4]) * 11585);
    const Wide a1 = rnd14((in[0] - in[4]) * 11585);
    const Wide a2 = rnd14(in[2] * 6270 - in[6] * 15137);
    const Wide a3 = rnd14(in[2] * 15137 + in[6] * 6270);
    const Wide a4 = rnd14(in[1] * 3196 - in[7] * 16069);
    const Wide a5 = rnd14(in[5] * 13623 - in[3] * 9102);
    const Wide a6 = rnd14(in[5] * 9102 + in[3] * 13623);
    const Wide a7 = rnd14(in[1] * 16069 + in[7] * 3196);

    const Wide b0 = a0 + a3;
    const Wide b1 = a1 + a2;
    const Wide b2 = a1 - a2;
    const Wide b3 = a0 - a3;
    const Wide b4 = a4 + a5;
    const Wide b5 = a4 - a5;
    const Wide b7 = a7 + a6;
    const Wide b6 = a7 - a6;

    const Wide c5 = rnd14((b6 - b5) * 11585);
    const Wide c6 = rnd14((b6 + b5) * 11585);

    out[0] = b0 + b7;
    out[1] = b1 + c6;
    out[2] = b2 + c5;
    out[3] = b3 + b4;
    out[4] = b3 - b4;
    out[5] = b2 - c5;
    out[6] = b1 - c6;
    out[7] = b0 - b7;
}

static void iadst8(const Wide *in, Wide *out) {
    const Wide p0 = 16305 * in[7] + 1606 * in[0];
    const Wide p1 = 1606 * in[7] - 16305 * in[0];
    const Wide p2 = 14449 * in[5] + 7723 * in[2];
    const Wide p3 = 7723 * in[5] - 14449 * in[2];
    const Wide p4 = 10394 * in[3] + 12665 * in[4];
    const Wide p5 = 12665 * in[3] - 10394 * in[4];
    const Wide p6 = 4756 * in[1] + 15679 * in[6];
    const Wide p7 = 15679 * in[1] - 4756 * in[6];

    const Wide q0 = rnd14(p0 + p4);
    const Wide q1 = rnd14(p1 + p5);
    const Wide q2 = rnd14(p2 + p6);
    const Wide q3 = rnd14(p3 + p7);
    const Wide q4 = rnd14(p0 - p4);
    const Wide q5 = rnd14(p1 - p5);
    const Wide q6 = rnd14(p2 - p6);
    const Wide q7 = rnd14(p3 - p7);

    const Wide r4 = 15137 * q4 + 6270 * q5;
    const Wide r5 = 6270 * q4 - 15137 * q5;
    const Wide r6 = 15137 * q7 - 6270 * q6;
    const Wide r7 = 6270 * q7 + 15137 * q6;

    out[0] = q0 + q2;
    out[7] = -(q1 + q3);
    const Wide s2 = q0 - q2;
    const Wide s3 = q1 - q3;

    out[1] = -rnd14(r4 + r6);
    out[6] = rnd14(r5 + r7);
    const Wide s6 = rnd14(r4 - r6);
    const Wide s7 = rnd14(r5 - r7);

    out[3] = -rnd14((s2 + s3) * 11585);
    out[4] = rnd14((s2 - s3) * 11585);
    out[2] = rnd14((s6 + s7) * 11585);
    out[5] = -rnd14((s6 - s7) * 11585);
}

static void idct16(const Wide *in, Wide *out) {
    Wide t0a = rnd14((in[0] + in[8]) * 11585);
    Wide t1a = rnd14((in[0] - in[8]) * 11585);
    Wide t2a = rnd14(in[4] * 6270 - in[12] * 15137);
    Wide t3a = rnd14(in[4] * 15137 + in[12] * 6270);
    Wide t4a = rnd14(in[2] * 3196 - in[14] * 16069);
    Wide t7a = rnd14(in[2] * 16069 + in[14] * 3196);
    Wide t5a = rnd14(in[10] * 13623 - in[6] * 9102);
    Wide t6a = rnd14(in[10] * 9102 + in[6] * 13623);
    Wide t8a = rnd14(in[1] * 1606 - in[15] * 16305);
    Wide t15a = rnd14(in[1] * 16305 + in[15] * 1606);
    Wide t9a = rnd14(in[9] * 12665 - in[7] * 10394);
    Wide t14a = rnd14(in[9] * 10394 + in[7] * 12665);
    Wide t10a = rnd14(in[5] * 7723 - in[11] * 14449);
    Wide t13a = rnd14(in[5] * 14449 + in[11] * 7723);
    Wide t11a = rnd14(in[13] * 15679 - in[3] * 4756);
    Wide t12a = rnd14(in[13] * 4756 + in[3] * 15679);

    Wide t0 = t0a + t3a;
    Wide t1 = t1a + t2a;
    Wide t2 = t1a - t2a;
    Wide t3 = t0a - t3a;
    Wide t4 = t4a + t5a;
    Wide t5 = t4a - t5a;
    Wide t6 = t7a - t6a;
    Wide t7 = t7a + t6a;
    Wide t8 = t8a + t9a;
    Wide t9 = t8a - t9a;
    Wide t10 = t11a - t10a;
    Wide t11 = t11a + t10a;
    Wide t12 = t12a + t13a;
    Wide t13 = t12a - t13a;
    Wide t14 = t15a - t14a;
    Wide t15 = t15a + t14a;

    t5a = rnd14((t6 - t5) * 11585);
    t6a = rnd14((t6 + t5) * 11585);
    t9a = rnd14(t14 * 6270 - t9 * 15137);
    t14a = rnd14(t14 * 15137 + t9 * 6270);
    t10a = rnd14(-(t13 * 15137 + t10 * 6270));
    t13a = rnd14(t13 * 6270 - t10 * 15137);

    t0a = t0 + t7;
    t1a = t1 + t6a;
    t2a = t2 + t5a;
    t3a = t3 + t4;
    t4 = t3 - t4;
    t5 = t2 - t5a;
    t6 = t1 - t6a;
    t7 = t0 - t7;
    t8a = t8 + t11;
    t9 = t9a + t10a;
    t10 = t9a - t10a;
    t11a = t8 - t11;
    t12a = t15 - t12;
    t13 = t14a - t13a;
    t14 = t14a + t13a;
    t15a = t15 + t12;

    t10a = rnd14((t13 - t10) * 11585);
    t13a = rnd14((t13 + t10) * 11585);
    t11 = rnd14((t12a - t11a) * 11585);
    t12 = rnd14((t12a + t11a) * 11585);

    out[0] = t0a + t15a;
    out[1] = t1a + t14;
    out[2] = t2a + t13a;
    out[3] = t3a + t12;
    out[4] = t4 + t11;
    out[5] = t5 + t10a;
    out[6] = t6 + t9;
    out[7] = t7 + t8a;
    out[8] = t7 - t8a;
    out[9] = t6 - t9;
    out[10] = t5 - t10a;
    out[11] = t4 - t11;
    out[12] = t3a - t12;
    out[13] = t2a - t13a;
    out[14] = t1a - t14;
    out[15] = t0a - t15a;
}

static void iadst16(const Wide *in, Wide *out) {
    Wide t0 = in[15] * 16364 + in[0] * 804;
    Wide t1 = in[15] * 804 - in[0] * 16364;
    Wide t2 = in[13] * 15893 + in[2] * 3981;
    Wide t3 = in[13] * 3981 - in[2] * 15893;
    Wide t4 = in[11] * 14811 + in[4] * 7005;
    Wide t5 = in[11] * 7005 - in[4] * 14811;
    Wide t6 = in[9] * 13160 + in[6] * 9760;
    Wide t7 = in[9] * 9760 - in[6] * 13160;
    Wide t8 = in[7] * 11003 + in[8] * 12140;
    Wide t9 = in[7] * 12140 - in[8] * 11003;
    Wide t10 = in[5] * 8423 + in[10] * 14053;
    Wide t11 = in[5] * 14053 - in[10] * 8423;
    Wide t12 = in[3] * 5520 + in[12] * 15426;
    Wide t13 = in[3] * 15426 - in[12] * 5520;
    Wide t14 = in[1] * 2404 + in[14] * 16207;
    Wide t15 = in[1] * 16207 - in[14] * 2404;

    Wide t0a = rnd14(t0 + t8);
    Wide t1a = rnd14(t1 + t9);
    Wide t2a = rnd14(t2 + t10);
    Wide t3a = rnd14(t3 + t11);
    Wide t4a = rnd14(t4 + t12);
    Wide t5a = rnd14(t5 + t13);
    Wide t6a = rnd14(t6 + t14);
    Wide t7a = rnd14(t7 + t15);
    Wide t8a = rnd14(t0 - t8);
    Wide t9a = rnd14(t1 - t9);
    Wide t10a = rnd14(t2 - t10);
    Wide t11a = rnd14(t3 - t11);
    Wide t12a = rnd14(t4 - t12);
    Wide t13a = rnd14(t5 - t13);
    Wide t14a = rnd14(t6 - t14);
    Wide t15a = rnd14(t7 - t15);

    t8 = t8a * 16069 + t9a * 3196;
    t9 = t8a * 3196 - t9a * 16069;
    t10 = t10a * 9102 + t11a * 13623;
    t11 = t10a * 13623 - t11a * 9102;
    t12 = t13a * 16069 - t12a * 3196;
    t13 = t13a * 3196 + t12a * 16069;
    t14 = t15a * 9102 - t14a * 13623;
    t15 = t15a * 13623 + t14a * 9102;

    t0 = t0a + t4a;
    t1 = t1a + t5a;
    t2 = t2a + t6a;
    t3 = t3a + t7a;
    t4 = t0a - t4a;
    t5 = t1a - t5a;
    t6 = t2a - t6a;
    t7 = t3a - t7a;
    t8a = rnd14(t8 + t12);
    t9a = rnd14(t9 + t13);
    t10a = rnd14(t10 + t14);
    t11a = rnd14(t11 + t15);
    t12a = rnd14(t8 - t12);
    t13a = rnd14(t9 - t13);
    t14a = rnd14(t10 - t14);
    t15a = rnd14(t11 - t15);

    t4a = t4 * 15137 + t5 * 6270;
    t5a = t4 * 6270 - t5 * 15137;
    t6a = t7 * 15137 - t6 * 6270;
    t7a = t7 * 6270 + t6 * 15137;
    t12 = t12a * 15137 + t13a * 6270;
    t13 = t12a * 6270 - t13a * 15137;
    t14 = t15a * 15137 - t14a * 6270;
    t15 = t15a * 6270 + t14a * 15137;

    out[0] = t0 + t2;
    out[15] = -(t1 + t3);
    t2a = t0 - t2;
    t3a = t1 - t3;
    out[3] = -rnd14(t4a + t6a);
    out[12] = rnd14(t5a + t7a);
    t6 = rnd14(t4a - t6a);
    t7 = rnd14(t5a - t7a);
    out[1] = -(t8a + t10a);
    out[14] = t9a + t11a;
    t10 = t8a - t10a;
    t11 = t9a - t11a;
    out[2] = rnd14(t12 + t14);
    out[13] = -rnd14(t13 + t15);
    t14a = rnd14(t12 - t14);
    t15a = rnd14(t13 - t15);

    out[7] = rnd14(-(t2a + t3a) * 11585);
    out[8] = rnd14((t2a - t3a) * 11585);
    out[4] = rnd14((t7 + t6) * 11585);
    out[11] = rnd14((t7 - t6) * 11585);
    out[6] = rnd14((t11 + t10) * 11585);
    out[9] = rnd14((t11 - t10) * 11585);
    out[5] = rnd14(-(t14a + t15a) * 11585);
    out[10] = rnd14((t14a - t15a) * 11585);
}

static void idct32(const Wide *in, Wide *out) {
    Wide t0a = rnd14((in[0] + in[16]) * 11585);
    Wide t1a = rnd14((in[0] - in[16]) * 11585);
    Wide t2a = rnd14(in[8] * 6270 - in[24] * 15137);
    Wide t3a = rnd14(in[8] * 15137 + in[24] * 6270);
    Wide t4a = rnd14(in[4] * 3196 - in[28] * 16069);
    Wide t7a = rnd14(in[4] * 16069 + in[28] * 3196);
    Wide t5a = rnd14(in[20] * 13623 - in[12] * 9102);
    Wide t6a = rnd14(in[20] * 9102 + in[12] * 13623);
    Wide t8a = rnd14(in[2] * 1606 - in[30] * 16305);
    Wide t15a = rnd14(in[2] * 16305 + in[30] * 1606);
    Wide t9a = rnd14(in[18] * 12665 - in[14] * 10394);
    Wide t14a = rnd14(in[18] * 10394 + in[14] * 12665);
    Wide t10a = rnd14(in[10] * 7723 - in[22] * 14449);
    Wide t13a = rnd14(in[10] * 14449 + in[22] * 7723);
    Wide t11a = rnd14(in[26] * 15679 - in[6] * 4756);
    Wide t12a = rnd14(in[26] * 4756 + in[6] * 15679);
    Wide t16a = rnd14(in[1] * 804 - in[31] * 16364);
    Wide t31a = rnd14(in[1] * 16364 + in[31] * 804);
    Wide t17a = rnd14(in[17] * 12140 - in[15] * 11003);
    Wide t30a = rnd14(in[17] * 11003 + in[15] * 12140);
    Wide t18a = rnd14(in[9] * 7005 - in[23] * 14811);
    Wide t29a = rnd14(in[9] * 14811 + in[23] * 7005);
    Wide t19a = rnd14(in[25] * 15426 - in[7] * 5520);
    Wide t28a = rnd14(in[25] * 5520 + in[7] * 15426);
    Wide t20a = rnd14(in[5] * 3981 - in[27] * 15893);
    Wide t27a = rnd14(in[5] * 15893 + in[27] * 3981);
    Wide t21a = rnd14(in[21] * 14053 - in[11] * 8423);
    Wide t26a = rnd14(in[21] * 8423 + in[11] * 14053);
    Wide t22a = rnd14(in[13] * 9760 - in[19] * 13160);
    Wide t25a = rnd14(in[13] * 13160 + in[19] * 9760);
    Wide t23a = rnd14(in[29] * 16207 - in[3] * 2404);
    Wide t24a = rnd14(in[29] * 2404 + in[3] * 16207);

    Wide t0 = t0a + t3a;
    Wide t1 = t1a + t2a;
    Wide t2 = t1a - t2a;
    Wide t3 = t0a - t3a;
    Wide t4 = t4a + t5a;
    Wide t5 = t4a - t5a;
    Wide t6 = t7a - t6a;
    Wide t7 = t7a + t6a;
    Wide t8 = t8a + t9a;
    Wide t9 = t8a - t9a;
    Wide t10 = t11a - t10a;
    Wide t11 = t11a + t10a;
    Wide t12 = t12a + t13a;
    Wide t13 = t12a - t13a;
    Wide t14 = t15a - t14a;
    Wide t15 = t15a + t14a;
    Wide t16 = t16a + t17a;
    Wide t17 = t16a - t17a;
    Wide t18 = t19a - t18a;
    Wide t19 = t19a + t18a;
    Wide t20 = t20a + t21a;
    Wide t21 = t20a - t21a;
    Wide t22 = t23a - t22a;
    Wide t23 = t23a + t22a;
    Wide t24 = t24a + t25a;
    Wide t25 = t24a - t25a;
    Wide t26 = t27a - t26a;
    Wide t27 = t27a + t26a;
    Wide t28 = t28a + t29a;
    Wide t29 = t28a - t29a;
    Wide t30 = t31a - t30a;
    Wide t31 = t31a + t30a;

    t5a = rnd14((t6 - t5) * 11585);
    t6a = rnd14((t6 + t5) * 11585);
    t9a = rnd14(t14 * 6270 - t9 * 15137);
    t14a = rnd14(t14 * 15137 + t9 * 6270);
    t10a = rnd14(-(t13 * 15137 + t10 * 6270));
    t13a = rnd14(t13 * 6270 - t10 * 15137);
    t17a = rnd14(t30 * 3196 - t17 * 16069);
    t30a = rnd14(t30 * 16069 + t17 * 3196);
    t18a = rnd14(-(t29 * 16069 + t18 * 3196));
    t29a = rnd14(t29 * 3196 - t18 * 16069);
    t21a = rnd14(t26 * 13623 - t21 * 9102);
    t26a = rnd14(t26 * 9102 + t21 * 13623);
    t22a = rnd14(-(t25 * 9102 + t22 * 13623));
    t25a = rnd14(t25 * 13623 - t22 * 9102);

    t0a = t0 + t7;
    t1a = t1 + t6a;
    t2a = t2 + t5a;
    t3a = t3 + t4;
    t4a = t3 - t4;
    t5 = t2 - t5a;
    t6 = t1 - t6a;
    t7a = t0 - t7;
    t8a = t8 + t11;
    t9 = t9a + t10a;
    t10 = t9a - t10a;
    t11a = t8 - t11;
    t12a = t15 - t12;
    t13 = t14a - t13a;
    t14 = t14a + t13a;
    t15a = t15 + t12;
    t16a = t16 + t19;
    t17 = t17a + t18a;
    t18 = t17a - t18a;
    t19a = t16 - t19;
    t20a = t23 - t20;
    t21 = t22a - t21a;
    t22 = t22a + t21a;
    t23a = t23 + t20;
    t24a = t24 + t27;
    t25 = t25a + t26a;
    t26 = t25a - t26a;
    t27a = t24 - t27;
    t28a = t31 - t28;
    t29 = t30a - t29a;
    t30 = t30a + t29a;
    t31a = t31 + t28;

    t10a = rnd14((t13 - t10) * 11585);
    t13a = rnd14((t13 + t10) * 11585);
    t11 = rnd14((t12a - t11a) * 11585);
    t12 = rnd14((t12a + t11a) * 11585);
    t18a = rnd14(t29 * 6270 - t18 * 15137);
    t29a = rnd14(t29 * 15137 + t18 * 6270);
    t19 = rnd14(t28a * 6270 - t19a * 15137);
    t28 = rnd14(t28a * 15137 + t19a * 6270);
    t20 = rnd14(-(t27a * 15137 + t20a * 6270));
    t27 = rnd14(t27a * 6270 - t20a * 15137);
    t21a = rnd14(-(t26 * 15137 + t21 * 6270));
    t26a = rnd14(t26 * 6270 - t21 * 15137);

    t0 = t0a + t15a;
    t1 = t1a + t14;
    t2 = t2a + t13a;
    t3 = t3a + t12;
    t4 = t4a + t11;
    t5a = t5 + t10a;
    t6a = t6 + t9;
    t7 = t7a + t8a;
    t8 = t7a - t8a;
    t9a = t6 - t9;
    t10 = t5 - t10a;
    t11a = t4a - t11;
    t12a = t3a - t12;
    t13 = t2a - t13a;
    t14a = t1a - t14;
    t15 = t0a - t15a;
    t16 = t16a + t23a;
    t17a = t17 + t22;
    t18 = t18a + t21a;
    t19a = t19 + t20;
    t20a = t19 - t20;
    t21 = t18a - t21a;
    t22a = t17 - t22;
    t23 = t16a - t23a;
    t24 = t31a - t24a;
    t25a = t30 - t25;
    t26 = t29a - t26a;
    t27a = t28 - t27;
    t28a = t28 + t27;
    t29 = t29a + t26a;
    t30a = t30 + t25;
    t31 = t31a + t24a;

    t20 = rnd14((t27a - t20a) * 11585);
    t27 = rnd14((t27a + t20a) * 11585);
    t21a = rnd14((t26 - t21) * 11585);
    t26a = rnd14((t26 + t21) * 11585);
    t22 = rnd14((t25a - t22a) * 11585);
    t25 = rnd14((t25a + t22a) * 11585);
    t23a = rnd14((t24 - t23) * 11585);
    t24a = rnd14((t24 + t23) * 11585);

    out[0] = t0 + t31;
    out[1] = t1 + t30a;
    out[2] = t2 + t29;
    out[3] = t3 + t28a;
    out[4] = t4 + t27;
    out[5] = t5a + t26a;
    out[6] = t6a + t25;
    out[7] = t7 + t24a;
    out[8] = t8 + t23a;
    out[9] = t9a + t22;
    out[10] = t10 + t21a;
    out[11] = t11a + t20;
    out[12] = t12a + t19a;
    out[13] = t13 + t18;
    out[14] = t14a + t17a;
    out[15] = t15 + t16;
    out[16] = t15 - t16;
    out[17] = t14a - t17a;
    out[18] = t13 - t18;
    out[19] = t12a - t19a;
    out[20] = t11a - t20;
    out[21] = t10 - t21a;
    out[22] = t9a - t22;
    out[23] = t8 - t23a;
    out[24] = t7 - t24a;
    out[25] = t6a - t25;
    out[26] = t5a - t26a;
    out[27] = t4 - t27;
    out[28] = t3 - t28a;
    out[29] = t2 - t29;
    out[30] = t1 - t30a;
    out[31] = t0 - t31;
}

static void inverse_1d(bool adst, int n, const Wide *in, Wide *out) {
    switch (n) {
    case 4:
        adst ? iadst4(in, out) : idct4(in, out);
        break;
    case 8:
        adst ? iadst8(in, out) : idct8(in, out);
        break;
    case 16:
        adst ? iadst16(in, out) : idct16(in, out);
        break;
    default:
        idct32(in, out);
        break;
    }
}

// ----------------------------------------------------------------------------
// Inverse 2-D transform and reconstruction
// ----------------------------------------------------------------------------

void inverse_transform_add(const int *dequant, int tx_size, int tx_type, uint8_t *dst,
                           int stride) {
    static const int kFinalShift[4] = {4, 5, 6, 6};
    const int n = 4 << tx_size;
    bool vertical_adst = tx_type == kAdstDct || tx_type == kAdstAdst;
    bool horizontal_adst = tx_type == kDctAdst || tx_type == kAdstAdst;
    if (tx_size == kTx32x32) {
        vertical_adst = false;
        horizontal_adst = false;
    }

    // Rows first, each output wrapped to 16 bits
    int rows[32][32];
    Wide in[32];
    Wide out[32];
    for (int r = 0; r < n; r++) {
        for (int i = 0; i < n; i++) {
            in[i] = dequant[r * n + i];
        }
        inverse_1d(horizontal_adst, n, in, out);
        for (int i = 0; i < n; i++) {
            rows[r][i] = wrap16(out[i]);
        }
    }

    const int shift = kFinalShift[tx_size];
    for (int c = 0; c < n; c++) {
        for (int i = 0; i < n; i++) {
            in[i] = rows[i][c];
        }
        inverse_1d(vertical_adst, n, in, out);
        for (int r = 0; r < n; r++) {
            const int residual = wrap16(out[r]);
            const int value = dst[r * stride + c] + ((residual + (1 << (shift - 1))) >> shift);
            dst[r * stride + c] = static_cast<uint8_t>(std::min(255, std::max(0, value)));
        }
    }
}

// ----------------------------------------------------------------------------
// One transform block through the unit
// ----------------------------------------------------------------------------

void tq_block(const uint8_t *src, const uint8_t *pred, int tx_size, int tx_type,
              int qindex, TqResult &result) {
    const int n = 4 << tx_size;
    const int count = n * n;
    const int scale_k = tx_size == kTx32x32 ? 2 : 1;
    const int dc_step = kDcQLookup[qindex];
    const int ac_step = kAcQLookup[qindex];

    int residual[1024] = {};
    int coef[1024];
    int dequant[1024] = {};
    for (int i = 0; i < count; i++) {
        residual[i] = src[i] - pred[i];
    }
    forward_transform(residual, tx_size, tx_type, coef);

    for (int i = 0; i < count; i++) {
        const int step = i == 0 ? dc_step : ac_step;
        const int round_factor = i == 0 ? 48 : 40;
        const int level = quantize(coef[i], step, round_factor, scale_k);
        result.level[i] = static_cast<int16_t>(level);
        dequant[i] = dequantize(level, step, scale_k);
    }

    const ScanOrder &order = scan_order(tx_size, tx_type);
    result.eob = 0;
    for (int c = count - 1; c >= 0; c--) {
        if (result.level[order.scan[c]] != 0) {
            result.eob = c + 1;
            break;
        }
    }

    for (int i = 0; i < count; i++) {
        result.recon[i] = pred[i];
    }
    inverse_transform_add(dequant, tx_size, tx_type, result.recon, n);

    result.sse = 0;
    for (int i = 0; i < count; i++) {
        const int diff = src[i] - result.recon[i];
        result.sse += static_cast<uint64_t>(diff * diff);
    }
}

}  // namespace wv
