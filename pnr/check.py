#!/usr/bin/env python3
"""Summarize the layout reports of each build and check them against the sign-off criteria."""

import argparse
import os
import re
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def last_match(pattern, text, path, what):
    matches = re.findall(pattern, text, re.MULTILINE)
    if not matches:
        raise ReportError(f"{path}: no line with {what}")
    return matches[-1]


def corner_slacks(path):
    slacks = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if len(words) != 3 or words[1] not in ("setup", "hold"):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        slacks[(words[0], words[1])] = float(words[2])
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} slack of corner {corner}")
    return slacks


def drc_count(path):
    text = read(path)
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if count == 0 and text.strip():
        raise ReportError(f"{path}: holds text but no violation lines")
    return count


def cell_report(path):
    text = read(path)
    start = text.rfind("Cell type report:")
    if start < 0:
        raise ReportError(f"{path}: no cell type report")
    rows = {}
    for line in text[start:].splitlines()[1:]:
        match = re.match(r"^\s+(\S.*?)\s+(\d+)\s+([\d.]+)\s*$", line)
        if not match:
            break
        rows[match.group(1)] = (int(match.group(2)), float(match.group(3)))
    for name in ("Macro", "Total"):
        if name not in rows:
            raise ReportError(f"{path}: no {name} row in the cell type report")
    return rows


def read_build(flow_dir, build):
    reports = os.path.join(flow_dir, "reports", PLATFORM, build, "base")
    logs = os.path.join(flow_dir, "logs", PLATFORM, build, "base")
    figures = {}

    # Timing of each corner, and the flow's own summary
    figures["slacks"] = corner_slacks(os.path.join(reports, "6_corners.rpt"))
    finish_path = os.path.join(reports, "6_finish.rpt")
    finish = read(finish_path)
    figures["setup_count"] = int(last_match(r"^setup violation count (\d+)", finish, finish_path, "setup violations"))
    figures["hold_count"] = int(last_match(r"^hold violation count (\d+)", finish, finish_path, "hold violations"))

    # Routing
    wiring_path = os.path.join(reports, "6_wiring.rpt")
    wiring = read(wiring_path)
    figures["nets"] = int(last_match(r"^signal nets (\d+)$", wiring, wiring_path, "signal nets"))
    figures["unrouted"] = int(last_match(r"^unrouted nets (\d+)$", wiring, wiring_path, "unrouted nets"))
    grt_path = os.path.join(logs, "5_1_grt.log")
    figures["global_routed"] = int(last_match(r"\[INFO GRT-0014\] Routed nets: (\d+)", read(grt_path), grt_path,
                                              "the routed net count"))
    route_path = os.path.join(logs, "5_2_route.log")
    route = read(route_path)
    last_match(r"\[INFO DRT-0198\] (Complete detail routing)", route, route_path, "the end of detailed routing")
    figures["route_violations"] = int(last_match(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", route,
                                                 route_path, "the violation count"))
    figures["drc"] = drc_count(os.path.join(reports, "5_route_drc.rpt"))

    # Cells and area
    report_path = os.path.join(logs, "6_report.log")
    cells = cell_report(report_path)
    physical = sum(cells.get(name, (0, 0.0))[0] for name in ("Fill cell", "Tap cell"))
    figures["cells"] = cells["Total"][0] - physical
    figures["macros"] = cells["Macro"][0]
    area = last_match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", read(report_path), report_path,
                      "the design area")
    figures["area"] = float(area[0])
    figures["utilization"] = float(area[1])

    wall_path = os.path.join(flow_dir, "wall.txt")
    figures["wall"] = int(last_match(r"^wall (\d+) s$", read(wall_path), wall_path, "the run time"))
    return figures


def failures_of(figures):
    failures = []
    for (corner, check), slack in sorted(figures["slacks"].items()):
        if slack < 0:
            failures.append(f"{check} slack {slack:.2f} ps at {corner}")
    for key, name in (("setup_count", "setup violations"), ("hold_count", "hold violations"),
                      ("unrouted", "unrouted nets"), ("route_violations", "router violations"),
                      ("drc", "DRC violations in the report")):
        if figures[key] != 0:
            failures.append(f"{figures[key]} {name}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pnr_dir", help="folder that holds one folder per build")
    parser.add_argument("builds", nargs="+")
    args = parser.parse_args()

    failed = 0
    for build in args.builds:
        flow_dir = os.path.join(args.pnr_dir, build, "flow")
        print(f"pnr-check: reading {flow_dir}")
        try:
            figures = read_build(flow_dir, build)
        except ReportError as error:
            print(f"pnr-check: {build}: FAIL, {error}")
            failed += 1
            continue
        print(f"  {'corner':<8}{'setup slack':>14}{'hold slack':>14}")
        for corner in CORNERS:
            print(f"  {corner:<8}{figures['slacks'][(corner, 'setup')]:>11.2f} ps"
                  f"{figures['slacks'][(corner, 'hold')]:>11.2f} ps")
        print(f"  cells {figures['cells']}, macros {figures['macros']}, "
              f"area {figures['area']:.0f} um2 ({figures['utilization']:.0f}% of the core)")
        print(f"  nets {figures['nets']}, globally routed {figures['global_routed']}, unrouted {figures['unrouted']}, "
              f"router violations {figures['route_violations']}, DRC report {figures['drc']}")
        print(f"  layout run time {figures['wall']} s")
        failures = failures_of(figures)
        if failures:
            failed += 1
            print(f"pnr-check: {build}: FAIL, " + ", ".join(failures))
        else:
            print(f"pnr-check: {build}: PASS")
    passed = len(args.builds) - failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
