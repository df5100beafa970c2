#!/usr/bin/env python3
"""Prints the area, routing and timing figures of a unit layout from the flow's reports."""
import glob
import json
import sys

FIGURES = {
    "finish__design__instance__count": "cells",
    "finish__design__instance__area": "area (um2)",
    "finish__design__instance__utilization": "utilization",
    "detailedroute__route__net": "nets",
    "detailedroute__route__drc_errors": "router DRC violations",
    "detailedroute__antenna__violating__nets": "antenna violations",
    "finish__timing__setup__tns": "setup TNS, worst corner",
    "finish__timing__hold__tns": "hold TNS, worst corner",
    "finish__timing__drv__max_slew": "max slew violations",
    "finish__timing__drv__max_cap": "max capacitance violations",
}

metrics = {}
for path in sorted(glob.glob(f"{sys.argv[1]}/logs/*/*/*/*.json")):
    with open(path) as file:
        metrics.update(json.load(file))
for key, label in FIGURES.items():
    print(f"{label:30} {metrics.get(key, 'missing')}")

# Slack at each corner and unrouted nets, from the checks run after the final extraction
for path in glob.glob(f"{sys.argv[1]}/reports/*/*/*/6_checks.rpt"):
    with open(path) as file:
        print(file.read(), end="")
