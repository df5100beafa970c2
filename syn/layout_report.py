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

# The final check report: slack of each corner and check, the min input reference against the
# earliest register clock at each corner, then the counts. The reference that the layout steps
# repaired against is shown beside the one of the final timing, and only the latter must not come
# after the earliest register clock.
NUMBER = r"(-?[\d.]+(?:e[-+]?\d+)?)"
PATTERNS = {
    rf"(\w+) (setup|hold|recovery|removal) worst slack {NUMBER}": "slack",
    rf"(\w+) (layout min input reference|min input reference|earliest register clock) {NUMBER} at (\S+)": "clock",
    r"max slew violations (\d+)": "count",
    r"max capacitance violations (\d+)": "count",
    r"unrouted nets (\d+)": "count",
}
CHECKS = ("setup", "hold", "recovery", "removal")
seen = set()
clocks = {}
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
            elif kind == "clock":
                corner, name, arrival, pin = match.groups()
                clocks[(corner, name)] = float(arrival)
            else:
                seen.add(pattern)
                if int(match.group(1)) != 0:
                    problems.append(line)

for corner in ("WC", "BC"):
    for check in CHECKS:
        if checks and f"{corner} {check}" not in seen:
            problems.append(f"no {check} slack at {corner}")
    reference = clocks.get((corner, "min input reference"))
    earliest = clocks.get((corner, "earliest register clock"))
    if checks and reference is None:
        problems.append(f"no min input reference at {corner}")
    if checks and earliest is None:
        problems.append(f"no earliest register clock at {corner}")
    layout = clocks.get((corner, "layout min input reference"))
    if checks and layout is None:
        problems.append(f"no layout min input reference at {corner}")
    if layout is not None and earliest is not None:
        print(f"{corner} layout min input reference {layout - earliest:+.3f} ps from the earliest")
    if reference is not None and earliest is not None and reference > earliest:
        problems.append(f"min input reference {reference - earliest:.3f} ps later than the "
                        f"earliest register clock at {corner}")
for pattern, kind in PATTERNS.items():
    if checks and kind == "count" and pattern not in seen:
        problems.append(f"no line for {pattern.split(' (')[0]}")

for problem in problems:
    print(f"FAIL {problem}")
sys.exit(1 if problems else 0)
