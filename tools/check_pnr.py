#!/usr/bin/env python3
"""Release check of the layout flow's reports for make pnr."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CORNER_LINE = re.compile(r"corner (\S+) (setup|hold) worst (-?\d+\.\d+) total (-?\d+\.\d+)")
UNROUTED_LINE = re.compile(r"unrouted nets (\d+)")
DRC_METRIC = "detailedroute__route__drc_errors"
DESIGN_METRICS = (
    ("standard cells", "finish__design__instance__count__stdcell"),
    ("macros", "finish__design__instance__count__macros"),
    ("core area (um2)", "finish__design__core__area"),
    ("utilization", "finish__design__instance__utilization"),
)


def read_corners(path, failures):
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        corner = CORNER_LINE.fullmatch(line.strip())
        count = UNROUTED_LINE.fullmatch(line.strip())
        if corner:
            slack[(corner[1], corner[2])] = (float(corner[3]), float(corner[4]))
        elif count:
            unrouted = int(count[1])
        else:
            failures.append(f"{path.name}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                failures.append(f"{path.name}: no {check} slack for corner {corner}")
    if unrouted is None:
        failures.append(f"{path.name}: no count of unrouted nets")
    return slack, unrouted


def read_drc(report, metrics, failures):
    listed = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type:"))
    data = json.loads(metrics.read_text())
    if DRC_METRIC not in data:
        failures.append(f"{metrics.name}: no {DRC_METRIC}")
        return listed
    counted = int(data[DRC_METRIC])
    if counted != listed:
        failures.append(f"router counts {counted} violations, {report.name} lists {listed}")
    return max(counted, listed)


def main():
    if len(sys.argv) != 3:
        print("usage: check_pnr.py REPORTS_DIR LOGS_DIR")
        return 2
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    failures = []

    files = {
        "corners": reports / "6_corners.rpt",
        "drc": reports / "5_route_drc.rpt",
        "route": logs / "5_2_route.json",
        "final": logs / "6_report.json",
    }
    missing = [str(path) for path in files.values() if not path.is_file()]
    if missing:
        for path in missing:
            print(f"FAIL missing report {path}")
        return 1

    slack, unrouted = read_corners(files["corners"], failures)
    violations = read_drc(files["drc"], files["route"], failures)

    final = json.loads(files["final"].read_text())
    for label, key in DESIGN_METRICS:
        if key in final:
            print(f"{label}: {final[key]}")
        else:
            failures.append(f"{files['final'].name}: no {key}")

    print("| Check | Worst (ps) | Total (ps) |")
    print("| --- | --- | --- |")
    for (corner, check), (worst, total) in sorted(slack.items()):
        print(f"| {corner} {check} | {worst:.1f} | {total:.1f} |")
        if worst < 0:
            failures.append(f"{corner} {check} slack {worst:.1f} ps")
    print(f"unrouted nets: {unrouted}")
    print(f"router DRC violations: {violations}")
    if unrouted:
        failures.append(f"{unrouted} nets without wires")
    if violations:
        failures.append(f"{violations} DRC violations")

    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print("PASS every net routed, no DRC violation, setup and hold met at every corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
