#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines across the units and pick their faults
# =============================================================================
"""Appends rows to table.tsv. Rows already in the table are kept as they are;
later draws only add rows. Lines are drawn with shuf from a fixed seed. File
arguments after the count and the seed restrict a draw to those files."""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
UNITS = ["ctrl", "rc", "mem", "ie", "me", "md", "tq", "lf", "tok", "prob", "bsw"]
CONTROL_WORDS = re.compile(r"(valid|ready|state|done|start|stop|busy|full|empty|level|count|"
                           r"credit|pending|ptr|_en\b|enable|last|first|abort|commit|grant|req)")

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("+ 1'b1", "- 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("~", ""),
    ("!", ""),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
]

HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\n"


def candidate_lines(only):
    rows = []
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if only and str(path.relative_to(ROOT)) not in only:
                continue
            text = path.read_text().splitlines()
            for number, line in enumerate(text, 1):
                code = line.split("//")[0]
                stripped = code.strip()
                if not stripped or stripped.startswith(("input", "output", "logic", "localparam",
                                                        "parameter", "typedef", "import", "module",
                                                        "end", "begin", "case", "default", "`")):
                    continue
                if "<=" not in code and "=" not in code and "assign" not in code and "if" not in code:
                    continue
                if mutate(line) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((unit, kind, str(path.relative_to(ROOT)), number, line))
    return rows


def shuf(items, count, seed):
    listing = "\n".join(str(index) for index in range(len(items)))
    out = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
                         input=listing, capture_output=True, text=True, check=True).stdout
    return [items[int(token)] for token in out.split()]


def mutate(line):
    # Only the right-hand side of an assignment is mutated, so that a
    # non-blocking assignment never turns into a comparison.
    code = line.split("//")[0]
    start = 0
    for marker in ("<=", "="):
        if marker in code and not code.lstrip().startswith(("if", "else", "for")):
            start = code.index(marker) + len(marker)
            break
    for old, new in OPERATORS:
        position = code.find(old, start)
        if position >= 0:
            return line[:position] + new + line[position + len(old):]
    return None


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    seed = sys.argv[2] if len(sys.argv) > 2 else "wompoo"
    only = set(sys.argv[3:])
    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing}
    rows = [row for row in candidate_lines(only) if (row[2], str(row[3])) not in taken]
    control = [row for row in rows if row[1] == "control"]
    data = [row for row in rows if row[1] == "data"]
    picked = shuf(control, count // 2, seed) + shuf(data, count - count // 2, seed)
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    with TABLE.open("a") as table:
        if not existing:
            table.write(HEADER)
        for unit, kind, path, number, line in picked:
            new = mutate(line)
            table.write(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{line.strip()}\t"
                        f"{new.strip()}\t{unit}_*\n")
            next_id += 1


if __name__ == "__main__":
    main()
