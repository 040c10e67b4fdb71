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


def final_paths(text, delay):
    """Return the paths of the final report_checks section of one delay type, or None.

    Each path is (slack, start, end, corner, check), where check is "recovery" or "removal"
    for a path into an asynchronous control and "data" otherwise. A path whose start, end or
    slack cannot be read is returned with a slack of None, so that the caller fails it.
    """
    section = re.search(rf"finish report_checks -path_delay {delay}\n-+\n(.*?)\n=+\n", text,
                        re.S)
    if section is None:
        return None
    paths = []
    for path in re.split(r"\n(?=Startpoint: )", section.group(1)):
        if not path.strip():
            continue
        start = re.search(r"Startpoint: (\S+)", path)
        end = re.search(r"Endpoint: (\S+)", path)
        corner = re.search(r"Corner: (\S+)", path)
        slack = re.search(r"(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", path)
        check = re.search(r"\((recovery|removal) check against", path)
        paths.append((float(slack.group(1)) if slack else None,
                      start.group(1) if start else "-", end.group(1) if end else "-",
                      corner.group(1) if corner else "-", check.group(1) if check else "data"))
    return paths


def worst_path(paths, check=None):
    """Return the path of least slack, of one check kind if given."""
    rows = [path for path in paths if path[0] is not None and check in (None, path[4])]
    return min(rows, key=lambda path: path[0]) if rows else None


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

    # Every unit has registers with an asynchronous reset, so the final report must hold the
    # worst recovery path among its max paths and the worst removal path among its min paths.
    try:
        text = (args.reports / "6_finish.rpt").read_text()
    except OSError:
        text = ""
    max_paths = final_paths(text, "max")
    min_paths = final_paths(text, "min")
    worst = recovery = removal = None
    if max_paths is None or min_paths is None:
        failures.append("no max or min path section in 6_finish.rpt")
    else:
        for path in max_paths + min_paths:
            if path[0] is None:
                failures.append(f"unreadable path in 6_finish.rpt ending at {path[2]}")
        worst = worst_path(max_paths)
        recovery = worst_path(max_paths, "recovery")
        removal = worst_path(min_paths, "removal")
        if worst is None:
            failures.append("no max path in 6_finish.rpt")
        for name, path in (("recovery", recovery), ("removal", removal)):
            if path is None:
                failures.append(f"{name} slack: no {name} path in 6_finish.rpt")
            elif path[0] < 0:
                failures.append(f"{name} slack: {path[0]}")

    print(f"unit {args.unit}")
    print(f"cells {cells} macros {macros}")
    print(f"setup {values.get('finish__timing__setup__ws')} "
          f"hold {values.get('finish__timing__hold__ws')} "
          f"drc {values.get('detailedroute__route__drc_errors')} "
          f"antenna {values.get('detailedroute__antenna__violating__nets')}")
    if worst:
        print(f"worst path {worst[0]:.2f} ps at {worst[3]}: {worst[1]} -> {worst[2]}")
    for name, path in (("recovery", recovery), ("removal", removal)):
        if path:
            print(f"{name} {path[0]:.2f} ps at {path[3]}: {path[1]} -> {path[2]}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
