#!/usr/bin/env python3
# =============================================================================
# gen_prob_end_pkg.py : frame-end constant tables to SV
# =============================================================================
"""Writes rtl/prob/wv_prob_end_pkg.sv.

Run from the repository root:  python3 rtl/prob/gen/gen_prob_end_pkg.py
"""

import math
import os

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
OUT = os.path.join(ROOT, "rtl", "prob", "wv_prob_end_pkg.sv")


def bit_cost(prob):
    return round(-256.0 * math.log2(prob / 256.0))


def inverse_map():
    # The specification's inverse map: 20 coarse steps first, then the rest in order
    coarse = [7 + 13 * step for step in range(20)]
    fine = [value for value in range(1, 255) if value not in coarse]
    return coarse + fine + [253]


def update_codes():
    table = inverse_map()
    codes = [0] * 256
    for code in range(254):
        codes[table[code]] = code
    return codes


def factors(update, saturation=24):
    return [update * count // saturation for count in range(saturation + 1)]


# Count words of the inter-frame symbols (Tokenizer and counts, section 5)
WORD_SKIP = 576
WORD_PARTITION = 579
WORD_Y_MODE = 595
WORD_UV_MODE = 603
WORD_INTRA_INTER = 625
WORD_SINGLE_REF = 629
WORD_INTER_MODE = 639
WORD_MV_JOINT = 646
WORD_MV_COMP = 647
MV_COMP_WORDS = 13

OFS_SKIP = 1740
OFS_INTER_MODE = 1743
OFS_INTRA_INTER = 1772
OFS_SINGLE_REF = 1781
OFS_Y_MODE = 1796
OFS_UV_MODE = 1832
OFS_PARTITION = 1922
OFS_MV_JOINT = 1970
OFS_MV_SIGN = 1973
OFS_MV_CLASS = 1975
OFS_MV_CLASS0 = 1995
OFS_MV_BITS = 1997
OFS_MV_CLASS0_FP = 2017
OFS_MV_FP = 2029
TAIL_FIRST = OFS_SKIP
TAIL_BYTES = 2048 - TAIL_FIRST

KIND_NONE = 0
KIND_SKIP = 2
KIND_TREE = 3  # adapted only
KIND_MODE = 4  # adapted, and updated with an update code on inter frames
KIND_MV = 5  # adapted, and updated with a 7-bit value on inter frames
KIND_W = 3

# Tree nodes as (leaves counted as zeros, leaves counted as ones)
INTRA_MODE_NODES = [  # DC V H D45 D135 D117 D153 D207 D63 TM
    ([0], [1, 2, 3, 4, 5, 6, 7, 8, 9]),
    ([9], [1, 2, 3, 4, 5, 6, 7, 8]),
    ([1], [2, 3, 4, 5, 6, 7, 8]),
    ([2, 4, 5], [3, 6, 7, 8]),
    ([2], [4, 5]),
    ([4], [5]),
    ([3], [6, 7, 8]),
    ([8], [6, 7]),
    ([6], [7]),
]
FOUR_LEAF_NODES = [([0], [1, 2, 3]), ([1], [2, 3]), ([2], [3])]
INTER_MODE_NODES = [([2], [0, 1, 3]), ([0], [1, 3]), ([1], [3])]  # NEAREST NEAR ZERO NEW
MV_CLASS_NODES = [
    ([0], list(range(1, 11))),
    ([1], list(range(2, 11))),
    ([2, 3], list(range(4, 11))),
    ([2], [3]),
    ([4, 5], list(range(6, 11))),
    ([4], [5]),
    ([6], list(range(7, 11))),
    ([7, 8], [9, 10]),
    ([7], [8]),
    ([9], [10]),
]


def tail_entries():
    """Count source of every context byte from the skip probabilities on."""
    entries = [(KIND_NONE, 0, 1, [], [])] * TAIL_BYTES

    def put(offset, kind, word, zeros, ones):
        words = max(zeros + ones) // 5 + 1
        entries[offset - TAIL_FIRST] = (kind, word, words, zeros, ones)

    for ctx in range(3):
        put(OFS_SKIP + ctx, KIND_SKIP, WORD_SKIP + ctx, [0], [1])
    for ctx in range(7):
        for node, (zeros, ones) in enumerate(INTER_MODE_NODES):
            put(OFS_INTER_MODE + 3 * ctx + node, KIND_MODE, WORD_INTER_MODE + ctx, zeros, ones)
    for ctx in range(4):
        put(OFS_INTRA_INTER + ctx, KIND_MODE, WORD_INTRA_INTER + ctx, [0], [1])
    for ctx in range(5):
        for bit in range(2):
            put(OFS_SINGLE_REF + 2 * ctx + bit, KIND_MODE, WORD_SINGLE_REF + 2 * ctx + bit, [0], [1])
    for group in range(4):
        for node, (zeros, ones) in enumerate(INTRA_MODE_NODES):
            put(OFS_Y_MODE + 9 * group + node, KIND_MODE, WORD_Y_MODE + 2 * group, zeros, ones)
    for y_mode in range(10):
        for node, (zeros, ones) in enumerate(INTRA_MODE_NODES):
            put(OFS_UV_MODE + 9 * y_mode + node, KIND_TREE, WORD_UV_MODE + 2 * y_mode, zeros, ones)
    for ctx in range(16):
        for node, (zeros, ones) in enumerate(FOUR_LEAF_NODES):
            put(OFS_PARTITION + 3 * ctx + node, KIND_MODE, WORD_PARTITION + ctx, zeros, ones)
    for node, (zeros, ones) in enumerate(FOUR_LEAF_NODES):
        put(OFS_MV_JOINT + node, KIND_MV, WORD_MV_JOINT, zeros, ones)
    for comp in range(2):
        base = WORD_MV_COMP + MV_COMP_WORDS * comp
        put(OFS_MV_SIGN + comp, KIND_MV, base, [0], [1])
        for node, (zeros, ones) in enumerate(MV_CLASS_NODES):
            put(OFS_MV_CLASS + 10 * comp + node, KIND_MV, base + 1, zeros, ones)
        put(OFS_MV_CLASS0 + comp, KIND_MV, base + 4, [0], [1])
        for bit in range(10):
            field = (bit % 2) * 2
            put(OFS_MV_BITS + 10 * comp + bit, KIND_MV, base + 5 + bit // 2, [field], [field + 1])
        for index in range(2):
            for node, (zeros, ones) in enumerate(FOUR_LEAF_NODES):
                put(OFS_MV_CLASS0_FP + 6 * comp + 3 * index + node, KIND_MV, base + 10 + index,
                    zeros, ones)
        for node, (zeros, ones) in enumerate(FOUR_LEAF_NODES):
            put(OFS_MV_FP + 3 * comp + node, KIND_MV, base + 12, zeros, ones)
    packed = []
    for kind, word, words, zeros, ones in entries:
        mask_zeros = sum(1 << leaf for leaf in zeros)
        mask_ones = sum(1 << leaf for leaf in ones)
        packed.append((kind << 42) | (words << 40) | (word << 30) | (mask_zeros << 15) | mask_ones)
    return packed


def sv_table(name, width, values):
    lines = [f"  localparam logic [{len(values) - 1}:0][{width - 1}:0] {name} = {{"]
    body = []
    for index in reversed(range(len(values))):
        body.append(f"{width}'d{values[index]}")
    for start in range(0, len(body), 8):
        chunk = ", ".join(body[start:start + 8])
        tail = "," if start + 8 < len(body) else ""
        lines.append(f"      {chunk}{tail}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    costs = [0] + [bit_cost(prob) for prob in range(1, 256)]
    codes = update_codes()
    table = inverse_map()
    for code in range(254):
        assert codes[table[code]] == code
    for value in range(1, 255):
        expected = (value - 7) // 13 if value % 13 == 7 else 19 + value - (value + 5) // 13
        assert codes[value] == expected, value
    assert costs[252] == 6 and costs[4] == 1536 and costs[128] == 256

    text = []
    text.append("// " + "=" * 77)
    text.append("// wv_prob_end_pkg.sv : generated frame-end cost and code tables")
    text.append("// " + "=" * 77)
    text.append("")
    text.append("// Written by rtl/prob/gen/gen_prob_end_pkg.py. Do not edit.")
    text.append("package wv_prob_end_pkg;")
    text.append("")
    text.append("  localparam int unsigned COST_W = 12;")
    text.append("  localparam int unsigned UPD_CODE_W = 8;")
    text.append("  localparam int unsigned FACTOR_W = 8;")
    text.append("  localparam int unsigned COUNT_SAT = 24;")
    text.append("")
    text.append("  // Cost of a zero at probability p in 1/256 bit, entry 0 unused")
    text.append(sv_table("BIT_COST", 12, costs))
    text.append("")
    text.append("  // Update code of a recentred value r, entries 0 and 255 unused")
    text.append(sv_table("UPD_CODE", 8, codes))
    text.append("")
    text.append("  // Update factor by saturated count")
    text.append(sv_table("FACTOR_112", 8, factors(112)))
    text.append("")
    text.append(sv_table("FACTOR_128", 8, factors(128)))
    text.append("")
    text.append("  // Update factor of the mode and motion vector probabilities")
    text.append(sv_table("FACTOR_MODE", 8, factors(128, 20)))
    text.append("")
    text.append(f"  localparam int unsigned TAIL_FIRST = {TAIL_FIRST};")
    text.append("  localparam int unsigned MODE_COUNT_SAT = 20;")
    text.append("")
    text.append("  // Count source of each byte from the skip probabilities on: kind,")
    text.append("  // words, first count word, and the fields summed as zeros and as ones")
    text.append(sv_table("TAIL_SOURCE", 42 + KIND_W, tail_entries()))
    text.append("")
    text.append("endpackage : wv_prob_end_pkg")
    with open(OUT, "w") as handle:
        handle.write("\n".join(text) + "\n")


if __name__ == "__main__":
    main()
