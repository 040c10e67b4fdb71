#!/usr/bin/env python3
"""Check a finished unit layout and print its row for the README's layout table."""

import argparse
import json
import re
import sys
from pathlib import Path

# Metric, what it must be, and the stage file that holds it
CHECKS = [
    ("detailedroute__route__drc_errors", "router DRC", "5_2_route.json", lambda v: v == 0),
    ("detailedroute__antenna__violating__nets", "antenna nets", "5_2_route.json", lambda v: v == 0),
    ("finish__timing__setup__ws", "setup slack", "6_report.json", lambda v: v >= 0),
    ("finish__timing__hold__ws", "hold slack", "6_report.json", lambda v: v >= 0),
    ("finish__timing__drv__setup_violation_count", "setup violations", "6_report.json",
     lambda v: v == 0),
    ("finish__timing__drv__hold_violation_count", "hold violations", "6_report.json",
     lambda v: v == 0),
    ("finish__timing__drv__max_slew", "slew violations", "6_report.json", lambda v: v == 0),
    ("finish__timing__drv__max_cap", "capacitance violations", "6_report.json", lambda v: v == 0),
]


def worst_max_path(report):
    """Return slack, start, end and corner of the worst path of the final max report."""
    text = report.read_text()
    section = re.search(r"finish report_checks -path_delay max\n-+\n(.*?)\n=+\n", text, re.S)
    if section is None:
        return None
    worst = None
    for path in re.split(r"\n(?=Startpoint: )", section.group(1)):
        start = re.search(r"Startpoint: (\S+)", path)
        end = re.search(r"Endpoint: (\S+)", path)
        corner = re.search(r"Corner: (\S+)", path)
        slack = re.search(r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", path)
        if not (start and end and slack):
            continue
        row = (float(slack.group(1)), start.group(1), end.group(1),
               corner.group(1) if corner else "-")
        if worst is None or row[0] < worst[0]:
            worst = row
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--logs", type=Path, required=True, help="the flow's log folder")
    parser.add_argument("--reports", type=Path, required=True, help="the flow's report folder")
    args = parser.parse_args()

    failures = []
    values = {}
    for key, name, stage, rule in CHECKS:
        path = args.logs / stage
        try:
            value = json.loads(path.read_text())[key]
        except (OSError, ValueError, KeyError):
            failures.append(f"{name}: {key} not found in {path}")
            continue
        values[key] = value
        if not rule(value):
            failures.append(f"{name}: {value}")

    try:
        final = json.loads((args.logs / "6_report.json").read_text())
        cells = final["finish__design__instance__count__stdcell"]
        macros = final["finish__design__instance__count__macros"]
    except (OSError, ValueError, KeyError):
        failures.append("cell counts not found")
        cells = macros = None

    worst = worst_max_path(args.reports / "6_finish.rpt")
    if worst is None:
        failures.append("no max path in 6_finish.rpt")

    print(f"unit {args.unit}")
    print(f"cells {cells} macros {macros}")
    print(f"setup {values.get('finish__timing__setup__ws')} "
          f"hold {values.get('finish__timing__hold__ws')} "
          f"drc {values.get('detailedroute__route__drc_errors')} "
          f"antenna {values.get('detailedroute__antenna__violating__nets')}")
    if worst:
        print(f"worst path {worst[0]:.2f} ps at {worst[3]}: {worst[1]} -> {worst[2]}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
