#!/usr/bin/env python3
# ============================================================================
# timing_report.py : worst slack and failing paths by unit
# ============================================================================

import re
import sys
from collections import defaultdict

SECTIONS = ["summary", "failing", "endpoints", "worst", "end"]

NUMBER = r"-?[0-9.]+"
PATTERNS = {
    "endpoint": re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$"),
    "startpoint": re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$"),
    "header": re.compile(r"^\s*delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$"),
    "start": re.compile(rf"^\s*{NUMBER}\s+{NUMBER}\s+input delay and latency$|^\s*{NUMBER}\s+{NUMBER}\s+clock (edge|network).*$"),
    "step": re.compile(rf"^\s*{NUMBER}\s+{NUMBER}\s+[\^v]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+\S.*$"),
    "arrival": re.compile(rf"^\s*{NUMBER}\s+arrival at (\S+) \(.*\)$|^\s*{NUMBER}\s+arrival at (\S+)$"),
    "required": re.compile(rf"^\s*{NUMBER}\s+required$"),
    "slack": re.compile(rf"^\s*{NUMBER}\s+slack \((met|violated|VIOLATED)\)$"),
    "none": re.compile(r"^no path is (found|named)$"),
    "limit": re.compile(r"^limit \d+$"),
}
ENDPOINT_LINE = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")
SUMMARY = re.compile(rf"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (.*)$"
                     r"|^(slacks are by ideal clocks) .*$")


class ReportError(Exception):
    pass


def unit_of(top, name):
    # In the whole design the first level of a flat name is the unit instance
    if top != "fl_fic":
        return top
    first = name.split(".", 1)[0]
    if "." in name and first.startswith("u_"):
        return "fl_" + first[2:]
    return "fl_fic top level"


def parse(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as err:
        raise ReportError(f"{path}: {err.strerror}")
    if not lines or not lines[0].startswith("top "):
        raise ReportError(f"{path}: no top line")
    top = lines[0].split()[1]

    sections = defaultdict(list)
    order = []
    current = None
    for number, line in enumerate(lines[1:], start=2):
        if line.startswith("section "):
            current = line.split()[1]
            order.append(current)
            continue
        if current is None:
            raise ReportError(f"{path}:{number}: text before the first section")
        if line.strip() and not line.startswith("#"):
            sections[current].append((number, line))
    if order != SECTIONS:
        raise ReportError(f"{path}: sections {order}, expected {SECTIONS}")

    summary = {}
    for number, line in sections["summary"]:
        match = SUMMARY.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if match.group(1):
            summary[match.group(1)] = match.group(2)
    if "worst slack" not in summary:
        raise ReportError(f"{path}: summary has no worst slack")

    # The failing section lists at most so many end points
    failing = sections["failing"]
    if not failing or not PATTERNS["limit"].match(failing[0][1]):
        raise ReportError(f"{path}: failing section has no limit line")
    summary["limit"] = int(failing[0][1].split()[1])

    paths = {}
    for name in ("failing", "worst"):
        paths[name] = parse_paths(path, sections[name])
    paths["endpoints"] = parse_endpoints(path, sections["endpoints"])
    summary["endpoint_limit"] = len(paths["endpoints"]) + 1
    if sections["endpoints"] and PATTERNS["limit"].match(sections["endpoints"][0][1]):
        summary["endpoint_limit"] = int(sections["endpoints"][0][1].split()[1])
    else:
        raise ReportError(f"{path}: endpoints section has no limit line")
    return top, summary, paths


def parse_endpoints(path, lines):
    # One line an end point, every failing one up to the limit
    result = []
    for number, line in lines[1:]:
        if PATTERNS["none"].match(line):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        result.append({"end": match.group(1), "slack": float(match.group(2)),
                       "start": match.group(3)})
    return result


def parse_paths(path, lines):
    result = []
    current = None
    for number, line in lines:
        kind = next((k for k, p in PATTERNS.items() if p.match(line)), None)
        if kind is None:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        match = PATTERNS[kind].match(line)
        if kind == "endpoint":
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None}
            result.append(current)
        elif kind == "startpoint":
            if current is None:
                raise ReportError(f"{path}:{number}: start point without an end point")
            current["start"] = match.group(1)
    for entry in result:
        if entry["start"] is None:
            raise ReportError(f"{path}: end point {entry['end']} has no start point")
    return result


def main(paths):
    if not paths:
        print("usage: timing_report.py REPORT..", file=sys.stderr)
        return 2
    failed = False
    for path in paths:
        try:
            top, summary, found = parse(path)
        except ReportError as err:
            print(f"error: {err}", file=sys.stderr)
            failed = True
            continue

        print(f"{top}: worst slack {summary['worst slack']} ps, "
              f"total negative slack {summary.get('total negative slack', '?')} ps, "
              f"{summary.get('cells', '?')} cells")
        for entry in found["worst"]:
            print(f"  worst path {entry['start']} -> {entry['end']} ({entry['slack']:.1f} ps)")

        groups = defaultdict(list)
        for entry in found["endpoints"]:
            groups[unit_of(top, entry["end"])].append(entry)
        if found["failing"] and not found["endpoints"]:
            print(f"error: {path}: failing paths but no failing end points listed", file=sys.stderr)
            failed = True
        for unit in sorted(groups, key=lambda u: min(e["slack"] for e in groups[u])):
            entries = sorted(groups[unit], key=lambda e: e["slack"])
            more = " or more" if len(found["endpoints"]) >= summary["endpoint_limit"] else ""
            print(f"  {unit}: {len(entries)}{more} failing end points, "
                  f"worst {entries[0]['slack']:.1f} ps")
            for entry in entries[:5]:
                print(f"    {entry['slack']:9.1f}  {entry['start']} -> {entry['end']}")
        try:
            worst_negative = float(summary["worst slack"]) < 0
        except ValueError:
            worst_negative = False
        if groups or worst_negative:
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
