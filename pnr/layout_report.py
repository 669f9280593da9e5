#!/usr/bin/env python3
# ============================================================================
# layout_report.py : routing, slack and equivalence per unit
# ============================================================================

import re
import sys
from pathlib import Path

CORNER = re.compile(r"^corner (\S+) (setup|hold)$")
GROUP = re.compile(r"^(\S+)\s+(-?[0-9.]+)$")
COUNT = re.compile(r"^(open nets|nets|instances) (\d+)$")
SUMMARY = re.compile(r"^(cells|worst slack) (\S+)$")
TOTAL = re.compile(r"^Total\s+(\d+)\s+(\d+)\s*$", re.MULTILINE)


class ReportError(Exception):
    pass


def read(path):
    try:
        return path.read_text().splitlines()
    except OSError as err:
        raise ReportError(f"{path}: {err.strerror}")


def synthesis(unit_dir, unit):
    figures = {}
    for line in read(unit_dir / "syn" / f"{unit}.timing.rpt"):
        match = SUMMARY.match(line)
        if match and match.group(1) not in figures:
            figures[match.group(1)] = match.group(2)
    if "cells" not in figures:
        raise ReportError(f"{unit}: synthesis report has no cell count")
    return int(figures["cells"]), float(figures.get("worst slack", "nan"))


def corners(path):
    # Worst slack over the path groups of each corner and check
    slacks = {}
    counts = {}
    key = None
    for line in read(path):
        line = line.strip()
        if not line or line.startswith("Group") or line.startswith("---"):
            continue
        match = CORNER.match(line)
        if match:
            key = (match.group(1), match.group(2))
            slacks[key] = None
            continue
        match = COUNT.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
            key = None
            continue
        match = GROUP.match(line)
        if match and key is not None:
            value = float(match.group(2))
            slacks[key] = value if slacks[key] is None else min(slacks[key], value)
            continue
        raise ReportError(f"{path}: cannot parse '{line}'")
    for key, value in slacks.items():
        if value is None:
            raise ReportError(f"{path}: no slack for {key[0]} {key[1]}")
    if "open nets" not in counts:
        raise ReportError(f"{path}: no open net count")
    return slacks, counts


def drc_count(path):
    # One marker per violation in the router's report; no file means no run
    return sum(1 for line in read(path) if line.startswith("violation type"))


def run_figures(path):
    # The flow's own table of step times ends with the whole run
    totals = TOTAL.findall("\n".join(read(path)))
    if not totals:
        raise ReportError(f"{path}: no run time table")
    seconds, peak = totals[-1]
    return int(seconds), int(peak)


def unit_result(unit_dir):
    unit = unit_dir.name
    base = unit_dir / "flow"
    reports = base / "reports" / "asap7" / unit / "base"
    cells, syn_slack = synthesis(unit_dir, unit)
    slacks, counts = corners(reports / "6_corners.rpt")
    drc = drc_count(reports / "5_route_drc.rpt")
    equivalence = " ".join(read(unit_dir / "eq" / "result.txt")).strip()
    seconds, peak = run_figures(base / "flow.log")

    faults = []
    if counts["open nets"]:
        faults.append(f"{counts['open nets']} open nets")
    if drc:
        faults.append(f"{drc} DRC violations")
    for (corner, check), value in sorted(slacks.items()):
        if value < 0:
            faults.append(f"{check} slack {value:.1f} ps at {corner}")
    if equivalence != "equivalence proved":
        faults.append(equivalence)

    print(f"{unit}: {cells} cells, synthesis slack {syn_slack:.1f} ps, "
          f"open nets {counts['open nets']}, DRC {drc}, layout {seconds} s, peak {peak} MB")
    for corner in sorted({c for c, _ in slacks}, reverse=True):
        print(f"  {corner}: setup {slacks[(corner, 'setup')]:.1f} ps, "
              f"hold {slacks[(corner, 'hold')]:.1f} ps")
    print(f"  {equivalence}")
    if faults:
        print(f"  failed: {', '.join(faults)}")
    return not faults


def main(paths):
    if not paths:
        print("usage: layout_report.py UNIT_DIR..", file=sys.stderr)
        return 2
    passed = True
    for path in paths:
        try:
            passed &= unit_result(Path(path))
        except ReportError as err:
            print(f"error: {err}", file=sys.stderr)
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
