#!/usr/bin/env python3
"""Prints the figures of a unit layout and fails if one is missing or the layout misses a limit."""
import glob
import json
import re
import sys

work = sys.argv[1]

# A step that repairs twice writes its keys twice, so the largest value of a key is kept
metrics = {}
for path in sorted(glob.glob(f"{work}/logs/*/*/*/*.json")):
    with open(path) as file:
        for key, value in json.load(file, object_pairs_hook=lambda pairs: pairs):
            if key.endswith("hold_buffer") and key in metrics:
                value = max(value, metrics[key])
            metrics[key] = value

# Figures of the flow's metrics, with the largest value a layout may have (None: no limit)
FIGURES = [
    ("finish__design__instance__count", "instances", None),
    ("finish__design__instance__area", "area (um2)", None),
    ("finish__design__instance__utilization", "utilization", None),
    ("cts__design__instance__count__hold_buffer", "hold buffers after the clock tree", None),
    ("globalroute__design__instance__count__hold_buffer", "hold buffers after global route", None),
    ("detailedroute__route__drc_errors", "router DRC violations", 0),
]

checks = glob.glob(f"{work}/reports/*/*/*/6_checks.rpt")
problems = []
if not metrics:
    problems.append("no metrics of the flow")
if len(checks) != 1:
    problems.append(f"{len(checks)} final check reports, where one was expected")

for key, label, limit in FIGURES:
    value = metrics.get(key)
    if not isinstance(value, (int, float)):
        problems.append(f"{label}: missing from the metrics")
        continue
    print(f"{label:34} {value:g}")
    if limit is not None and value > limit:
        problems.append(f"{label}: {value:g}")

# The final check report: slack of each corner and check, then the counts
PATTERNS = {
    r"(\w+) (setup|hold) worst slack (-?[\d.]+(?:e[-+]?\d+)?)": "slack",
    r"max slew violations (\d+)": "count",
    r"max capacitance violations (\d+)": "count",
    r"unrouted nets (\d+)": "count",
}
seen = set()
for path in checks:
    with open(path) as file:
        for line in file.read().splitlines():
            for pattern, kind in PATTERNS.items():
                match = re.fullmatch(pattern, line.strip())
                if match:
                    break
            else:
                problems.append(f"unparsed line of the check report: {line!r}")
                continue
            print(line)
            if kind == "slack":
                corner, check, slack = match.groups()
                seen.add(f"{corner} {check}")
                if float(slack) < 0:
                    problems.append(f"negative {check} slack at {corner}")
            else:
                seen.add(pattern)
                if int(match.group(1)) != 0:
                    problems.append(line)

for corner in ("WC", "BC"):
    for check in ("setup", "hold"):
        if checks and f"{corner} {check}" not in seen:
            problems.append(f"no {check} slack at {corner}")
for pattern, kind in PATTERNS.items():
    if checks and kind == "count" and pattern not in seen:
        problems.append(f"no line for {pattern.split(' (')[0]}")

for problem in problems:
    print(f"FAIL {problem}")
sys.exit(1 if problems else 0)
