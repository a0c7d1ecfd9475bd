#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
COLUMNS = [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
COLUMNS += ["drc", "unrouted", "cells", "macros", "area"]


def corner_slacks(path):
    slacks = {}
    section = None
    for line in path.read_text().splitlines():
        heading = re.match(r"corner (\w+) (max|min)$", line)
        if heading:
            section = (heading.group(1), "setup" if heading.group(2) == "max" else "hold")
            continue
        path_line = re.search(r"\s(-?[\d.]+) \((MET|VIOLATED)\)$", line)
        if path_line and section:
            slack = float(path_line.group(1))
            slacks[section] = min(slack, slacks.get(section, slack))
    return slacks


def main():
    if sys.argv[1:] == ["--header"]:
        print("\t".join(COLUMNS))
        return 0
    flow, unit = Path(sys.argv[1]), sys.argv[2]
    reports = flow / "reports" / "asap7" / unit / "base"
    logs = flow / "logs" / "asap7" / unit / "base"
    figures = {}
    failures = []

    # TIMING
    checks = reports / "6_checks.rpt"
    if checks.exists():
        slacks = corner_slacks(checks)
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slack = slacks.get((corner, check))
                if slack is None:
                    failures.append(f"no {check} path at {corner}")
                    continue
                figures[f"{check}_{corner}"] = f"{slack:.1f}"
                if slack < 0:
                    failures.append(f"{check} at {corner} misses by {-slack:.1f} ps")
        routed = re.search(r"^nets (\d+) unrouted (\d+)$", checks.read_text(), re.M)
        if routed:
            figures["unrouted"] = routed.group(2)
            if int(routed.group(2)):
                failures.append(f"{routed.group(2)} nets unrouted")
        else:
            failures.append("no count of unrouted nets")
    else:
        failures.append(f"no {checks.name}")

    # ROUTE AND AREA
    for name, keys in (("5_2_route.json", {"drc": "detailedroute__route__drc_errors"}),
                       ("6_report.json", {"cells": "finish__design__instance__count__stdcell",
                                          "macros": "finish__design__instance__count__macros",
                                          "area": "finish__design__instance__area"})):
        path = logs / name
        metrics = json.loads(path.read_text()) if path.exists() else {}
        for column, key in keys.items():
            if key not in metrics:
                failures.append(f"no {key} in {name}")
                continue
            value = metrics[key]
            figures[column] = f"{value:.0f}" if isinstance(value, float) else str(value)
    if figures.get("drc", "0") != "0":
        failures.append(f"{figures['drc']} router DRC violations")

    print("\t".join(figures.get(column, "-") for column in COLUMNS))
    for failure in failures:
        print(f"{unit}: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
