#!/usr/bin/env python3
"""Release check of the layout flow's reports and GDS for make pnr."""

import json
import mmap
import re
import struct
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SIDES = ("input", "output")
CORNER_LINE = re.compile(r"corner (\S+) (setup|hold) worst (-?\d+\.\d+) total (-?\d+\.\d+)")
PORT_LINE = re.compile(r"corner (\S+) (input|output) (setup|hold) worst (-?\d+\.\d+|none)")
UNCERTAINTY_LINE = re.compile(r"clock uncertainty setup (-?\d+\.\d+|none) hold (-?\d+\.\d+|none) pins (\d+)")
IDEAL_LINE = re.compile(r"ports timed from the ideal clock edge (\d+)")
UNROUTED_LINE = re.compile(r"unrouted nets (\d+)")
TOP = "hs_llc"
EMPTY_CELL_LINE = re.compile(r"\[WARNING\] LEF Cell '(\S+)' ignored\. Matches GDS_ALLOW_EMPTY\.")
DRC_METRIC = "detailedroute__route__drc_errors"
DESIGN_METRICS = (
    ("standard cells", "finish__design__instance__count__stdcell"),
    ("macros", "finish__design__instance__count__macros"),
    ("core area (um2)", "finish__design__core__area"),
    ("utilization", "finish__design__instance__utilization"),
)


def read_corners(path, failures):
    report = {"slack": {}, "ports": {}, "uncertainty": None, "ideal": None, "unrouted": None}
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        corner = CORNER_LINE.fullmatch(line)
        port = PORT_LINE.fullmatch(line)
        uncertainty = UNCERTAINTY_LINE.fullmatch(line)
        ideal = IDEAL_LINE.fullmatch(line)
        count = UNROUTED_LINE.fullmatch(line)
        if corner:
            report["slack"][(corner[1], corner[2])] = (float(corner[3]), float(corner[4]))
        elif port:
            if port[4] == "none":
                failures.append(f"{path.name}: no {port[3]} paths at the {port[2]} ports for corner {port[1]}")
            else:
                report["ports"][(port[1], port[2], port[3])] = float(port[4])
        elif uncertainty:
            report["uncertainty"] = (uncertainty[1], uncertainty[2], int(uncertainty[3]))
        elif ideal:
            report["ideal"] = int(ideal[1])
        elif count:
            report["unrouted"] = int(count[1])
        else:
            failures.append(f"{path.name}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in report["slack"]:
                failures.append(f"{path.name}: no {check} slack for corner {corner}")
            for side in SIDES:
                if (corner, side, check) not in report["ports"]:
                    failures.append(f"{path.name}: no {side} port {check} slack for corner {corner}")
    if report["uncertainty"] is None:
        failures.append(f"{path.name}: no clock uncertainty")
    if report["ideal"] is None:
        failures.append(f"{path.name}: no count of ports timed from the ideal clock edge")
    if report["unrouted"] is None:
        failures.append(f"{path.name}: no count of unrouted nets")
    return report


def check_uncertainty(uncertainty, failures):
    """Hold must be timed with the clock's own uncertainty, as setup is."""
    if uncertainty is None:
        return
    setup, hold, pins = uncertainty
    print(f"clock uncertainty: setup {setup} ps, hold {hold} ps, {pins} pins with their own")
    if setup == "none" or hold == "none":
        failures.append("the final constraints set no clock uncertainty for setup or hold")
    elif float(hold) != float(setup):
        failures.append(f"hold is timed with {hold} ps of uncertainty, setup with {setup} ps")
    if pins:
        failures.append(f"{pins} pins keep an uncertainty of their own at the final check")


def read_gds(path, merge_log, failures):
    """The merged GDS must be a whole stream whose top cell holds the layout."""
    size = path.stat().st_size
    if size == 0:
        failures.append(f"{path.name} is empty")
        return
    name = TOP.encode()
    if len(name) % 2:
        name += b"\0"
    top_record = struct.pack(">HH", 4 + len(name), 0x0606) + name
    with path.open("rb") as stream, mmap.mmap(stream.fileno(), 0, access=mmap.ACCESS_READ) as data:
        if data[:4] != b"\x00\x06\x00\x02":
            failures.append(f"{path.name} does not begin with a GDS header")
            return
        end = data.rfind(b"\x00\x04\x04\x00")
        if end < 0 or data[end + 4:].strip(b"\0"):
            failures.append(f"{path.name} does not end with ENDLIB")
        at = data.find(top_record)
        if at < 0:
            failures.append(f"{path.name} has no cell {TOP}")
            return
        first = data[at + len(top_record) + 2:at + len(top_record) + 4]
        if first == b"\x07\x00":
            failures.append(f"{path.name}: cell {TOP} is empty")
            return

    log = merge_log.read_text()
    errors = [line for line in log.splitlines() if line.startswith("[ERROR]")]
    failures.extend(f"{merge_log.name}: {line}" for line in errors)
    empty = sorted(set(EMPTY_CELL_LINE.findall(log)))
    print(f"merged GDS: {path.name}, {size / 2**20:.1f} MiB, top cell {TOP}")
    print(f"empty abstracts in the GDS: {', '.join(empty) if empty else 'none'}")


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
    if len(sys.argv) != 4:
        print("usage: check_pnr.py REPORTS_DIR LOGS_DIR RESULTS_DIR")
        return 2
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    results = Path(sys.argv[3])
    failures = []

    files = {
        "corners": reports / "6_corners.rpt",
        "drc": reports / "5_route_drc.rpt",
        "route": logs / "5_2_route.json",
        "final": logs / "6_report.json",
        "merge": logs / "6_1_merge.log",
        "gds": results / "6_final.gds",
    }
    missing = [str(path) for path in files.values() if not path.is_file()]
    if missing:
        for path in missing:
            print(f"FAIL missing {path}")
        return 1

    corners = read_corners(files["corners"], failures)
    violations = read_drc(files["drc"], files["route"], failures)
    read_gds(files["gds"], files["merge"], failures)

    final = json.loads(files["final"].read_text())
    for label, key in DESIGN_METRICS:
        if key in final:
            print(f"{label}: {final[key]}")
        else:
            failures.append(f"{files['final'].name}: no {key}")

    print("| Check | Worst (ps) | Total (ps) |")
    print("| --- | --- | --- |")
    for (corner, check), (worst, total) in sorted(corners["slack"].items()):
        print(f"| {corner} {check} | {worst:.1f} | {total:.1f} |")
        if worst < 0:
            failures.append(f"{corner} {check} slack {worst:.1f} ps")

    print("| Port paths | Worst (ps) |")
    print("| --- | --- |")
    for (corner, side, check), worst in sorted(corners["ports"].items()):
        print(f"| {corner} {side} {check} | {worst:.1f} |")
        if worst < 0:
            failures.append(f"{corner} {side} port {check} slack {worst:.1f} ps")
    fast_hold = [corners["ports"].get(("BC", side, "hold")) for side in SIDES]
    fast_hold = [slack for slack in fast_hold if slack is not None]
    if fast_hold:
        print(f"largest port skew covered, the worst port hold slack at BC: {min(fast_hold):.1f} ps")

    check_uncertainty(corners["uncertainty"], failures)
    print(f"ports timed from the ideal clock edge: {corners['ideal']}")
    print(f"unrouted nets: {corners['unrouted']}")
    print(f"router DRC violations: {violations}")
    if corners["unrouted"]:
        failures.append(f"{corners['unrouted']} nets without wires")
    if violations:
        failures.append(f"{violations} DRC violations")

    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print("PASS every net routed, no DRC violation, setup and hold met at every corner, merged GDS written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
