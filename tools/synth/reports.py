#!/usr/bin/env python3
# =============================================================================
# reports.py : checks and figures of synthesis, layout and eqcheck reports
# =============================================================================
"""Modes:
  layout PNR_DIR TOP...                routed figures of each top
  eq EQ_DIR TOP...                     verdict of the equivalence check of each top
  all SYNTH_DIR "TOPS" "LAYOUT_TOPS" "EQ_TOPS"
Exits 1 on a missing report or section, a failed run, a miss or a violation."""

import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import summary  # noqa: E402

CORNERS = ("WC", "BC")

# Setup and hold of the data paths, recovery and removal of the reset pins
CHECKS = ("setup", "hold", "recovery", "removal")
SLACKS = [f"{check} {corner}" for corner in CORNERS for check in CHECKS]


class Missing(Exception):
    pass


def load_json(path):
    if not path.is_file():
        raise Missing(f"{path} missing")
    return json.loads(path.read_text())


def read_key(record, key, path):
    if key not in record:
        raise Missing(f"{key} not in {path.name}")
    return float(record[key])


# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
def read_corners(path):
    if not path.is_file():
        raise Missing(f"{path} missing")
    figures = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "corner" and fields[2] in CHECKS:
            name = f"{fields[2]} {fields[1]}"
            if fields[3] == "none":
                raise Missing(f"no path timed for '{name}' in {path}")
            figures[name] = float(fields[3])
        elif len(fields) == 2 and fields[0] in ("nets", "unrouted", "async_checks"):
            figures[fields[0]] = int(fields[1])
        elif fields:
            raise Missing(f"line not understood in {path}: {line.strip()}")
    for name in SLACKS + ["nets", "unrouted", "async_checks"]:
        if name not in figures:
            raise Missing(f"'{name}' not in {path}")
    if figures["async_checks"] != 1:
        raise Missing(f"recovery and removal checks are off in {path}")
    return figures


def layout_figures(work, top):
    logs = work / "logs" / "asap7" / top / "base"
    route_path = logs / "5_2_route.json"
    finish_path = logs / "6_report.json"
    route = load_json(route_path)
    finish = load_json(finish_path)
    figures = read_corners(work / "reports" / "asap7" / top / "base" / "6_corners.rpt")
    figures["router violations"] = read_key(route, "detailedroute__route__drc_errors", route_path)
    figures["cell area"] = read_key(finish, "finish__design__instance__area__stdcell", finish_path)
    figures["macro area"] = read_key(finish, "finish__design__instance__area__macros", finish_path)
    figures["core area"] = read_key(finish, "finish__design__core__area", finish_path)
    return figures


def layout(pnr_dir, tops):
    names = SLACKS + ["router violations", "nets", "unrouted", "cell area", "macro area", "core area"]
    print(f"{'top':<14} " + " ".join(f"{name:>17}" for name in names) + "  verdict")
    failed = 0
    for top in tops:
        try:
            figures = layout_figures(pnr_dir / top, top)
        except (Missing, json.JSONDecodeError, ValueError) as error:
            failed += 1
            print(f"{top:<14} FAIL  {error}")
            continue
        bad = [name for name in SLACKS if figures[name] < 0]
        if figures["router violations"] > 0:
            bad.append("router violations")
        if figures["unrouted"] > 0:
            bad.append("unrouted nets")
        verdict = "MISS " + ", ".join(bad) if bad else "met"
        failed += 1 if bad else 0
        print(f"{top:<14} " + " ".join(f"{figures[name]:>17.2f}" for name in names) + f"  {verdict}")
    if not tops:
        print("layout FAILED: no top to lay out")
        return 1
    return 1 if failed else 0


# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
def eq(eq_dir, tops):
    failed = 0
    for top in tops:
        folder = eq_dir / top
        try:
            exit_path = folder / "exit_code"
            if not exit_path.is_file():
                raise Missing(f"{exit_path} missing")
            record = load_json(folder / "report.json")
            exit_code = exit_path.read_text().strip()
            verdict = record.get("verdict", "none")
            if exit_code != "0" or verdict != "EQUIVALENT":
                raise Missing(f"verdict {verdict}, exit {exit_code}: {record.get('why', '')}")
        except (Missing, json.JSONDecodeError) as error:
            failed += 1
            print(f"{top:<14} eq FAIL  {error}")
            continue
        print(f"{top:<14} eq {verdict}: {record.get('claim', '')}")
    return 1 if failed or not tops else 0


def main():
    mode = sys.argv[1] if len(sys.argv) > 1 else ""
    if mode == "layout":
        return layout(Path(sys.argv[2]), sys.argv[3:])
    if mode == "eq":
        return eq(Path(sys.argv[2]), sys.argv[3:])
    if mode == "all":
        synth_dir = Path(sys.argv[2])
        tops, layout_tops, eq_tops = (words.split() for words in sys.argv[3:6])
        status = 0
        sys.argv = ["summary.py", str(synth_dir)] + tops
        status |= summary.main()
        if layout_tops:
            print()
            status |= layout(synth_dir / "pnr", layout_tops)
        if eq_tops:
            print()
            status |= eq(synth_dir / "eq", eq_tops)
        return status
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
