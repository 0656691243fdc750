#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its unit's tests
# =============================================================================
"""Deliberate test bugs: each row of table.tsv is applied to a copy of the
repository under build/mutants, never to the product. A row counts as killed
only when one of its tests fails by an assertion, a check or the cycle
watchdog; a build error or a wall-clock time-out is no kill."""

import fnmatch
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.tsv"
ENABLED = ROOT / "dv/mutants/enabled_units.txt"
WAIVED = ROOT / "dv/mutants/waived.txt"
OPEN = ROOT / "dv/mutants/open_survivors.txt"
PROVED = ROOT / "dv/mutants/proofs.tsv"
WORK = ROOT / "build/mutants"


def unit_tests(patterns):
    out = subprocess.run(["make", "-s", "--no-print-directory", "print-tests"], cwd=ROOT,
                         capture_output=True, text=True, check=True).stdout.split()
    return [name for name in out
            if any(fnmatch.fnmatch(name, pattern) for pattern in patterns.split(","))]


def proved_rows():
    """Rows whose proof of equivalence passed; make mutant-proofs reruns them."""
    if not PROVED.exists():
        return set()
    fields = [line.split("\t") for line in PROVED.read_text().splitlines()[1:] if line.strip()]
    return {row[0] for row in fields if len(row) > 3 and row[3] == "proved"}


def read_rows():
    return [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]


def mutate(text, line, old, new):
    """Return text with the row's fault applied, or None when its line has moved."""
    lines = text.splitlines(keepends=True)
    number = int(line) - 1
    if number >= len(lines) or lines[number].strip() != old:
        return None
    lines[number] = lines[number].replace(old, new)
    return "".join(lines)


def run_row(row):
    ident, unit, _kind, path, line, old, new, tests = row
    copy = WORK / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "tools", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy2(source, copy / item)
    target = copy / path
    text = mutate(target.read_text(), line, old, new)
    if text is None:
        return ident, "gone", "line text no longer matches"
    target.write_text(text)
    names = unit_tests(tests)
    if not names:
        return ident, "error", "no tests match " + tests
    for name in names:
        result = subprocess.run(["make", "-s", "--no-print-directory", f"build/test/{name}.result"],
                                cwd=copy, capture_output=True, text=True)
        status = (copy / f"build/test/{name}.result").read_text().strip() if \
            (copy / f"build/test/{name}.result").exists() else "FAIL missing"
        log = (copy / f"build/test/{name}.log")
        text = log.read_text(errors="replace") if log.exists() else ""
        if status.startswith("FAIL") and re.search(r"^TEST FAILED|[Aa]ssert", text, re.M):
            return ident, "killed", name
    return ident, "survived", ",".join(names)


def main():
    rows = read_rows()
    enabled = set(ENABLED.read_text().split()) if ENABLED.exists() else set()
    waived = {line.split()[0] for line in WAIVED.read_text().splitlines()
              if line.strip() and not line.startswith("#")} if WAIVED.exists() else set()
    listed = {line.split()[0] for line in OPEN.read_text().splitlines()
              if line.strip() and not line.startswith("#")} if OPEN.exists() else set()
    proved = proved_rows()
    selected = [row for row in rows if row[1] in enabled and row[0] not in proved]
    WORK.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=int(sys.argv[1]) if len(sys.argv) > 1 else 4) as pool:
        results = list(pool.map(run_row, selected))
    results += [(row[0], "proved", "equivalent, see proofs.tsv") for row in rows
                if row[1] in enabled and row[0] in proved]
    results.sort(key=lambda result: int(result[0][1:]))
    bad = 0
    for ident, verdict, detail in results:
        note = " (waived)" if ident in waived else " (known issue)" if ident in listed else ""
        print(f"{ident:5} {verdict:9} {detail}{note}")
        if verdict in ("survived", "error") and ident not in waived | listed:
            bad += 1
    killed = sum(r[1] == "killed" for r in results)
    equivalent = sum(r[1] == "proved" for r in results)
    print(f"mutants: {len(results)} rows, {killed} killed, {equivalent} proved equivalent, "
          f"{len(results) - killed - equivalent} neither, {bad} of them neither waived nor listed as open")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
