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


def factors(update):
    return [update * count // 24 for count in range(25)]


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
    text.append("endpackage : wv_prob_end_pkg")
    with open(OUT, "w") as handle:
        handle.write("\n".join(text) + "\n")


if __name__ == "__main__":
    main()
