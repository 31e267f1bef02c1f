#!/usr/bin/env python3
"""Read the layout reports of every unit of each build and check them against the sign-off criteria."""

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
    if "Total" not in rows:
        raise ReportError(f"{path}: no Total row in the cell type report")
    return rows


def read_timing(reports, logs, figures):
    figures["slacks"] = corner_slacks(os.path.join(reports, "6_corners.rpt"))
    finish_path = os.path.join(reports, "6_finish.rpt")
    finish = read(finish_path)
    figures["setup_count"] = int(last_match(r"^setup violation count (\d+)", finish, finish_path, "setup violations"))
    figures["hold_count"] = int(last_match(r"^hold violation count (\d+)", finish, finish_path, "hold violations"))


def read_wiring(reports, logs, figures):
    wiring_path = os.path.join(reports, "6_wiring.rpt")
    wiring = read(wiring_path)
    figures["nets"] = int(last_match(r"^signal nets (\d+)$", wiring, wiring_path, "signal nets"))
    figures["unrouted"] = int(last_match(r"^unrouted nets (\d+)$", wiring, wiring_path, "unrouted nets"))
    die = last_match(r"^die ([\d.]+) ([\d.]+)$", wiring, wiring_path, "the die size")
    figures["die"] = (float(die[0]), float(die[1]))


def read_routing(reports, logs, figures):
    grt_path = os.path.join(logs, "5_1_grt.log")
    figures["global_routed"] = int(last_match(r"\[INFO GRT-0014\] Routed nets: (\d+)", read(grt_path), grt_path,
                                              "the routed net count"))
    route_path = os.path.join(logs, "5_2_route.log")
    route = read(route_path)
    last_match(r"\[INFO DRT-0198\] (Complete detail routing)", route, route_path, "the end of detailed routing")
    figures["route_violations"] = int(last_match(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", route,
                                                 route_path, "the violation count"))
    figures["drc"] = drc_count(os.path.join(reports, "5_route_drc.rpt"))


def read_cells(reports, logs, figures):
    report_path = os.path.join(logs, "6_report.log")
    cells = cell_report(report_path)
    physical = sum(cells.get(name, (0, 0.0))[0] for name in ("Fill cell", "Tap cell"))
    figures["cells"] = cells["Total"][0] - physical
    figures["macros"] = cells.get("Macro", (0, 0.0))[0]
    area = last_match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", read(report_path), report_path,
                      "the design area")
    figures["area"] = float(area[0])
    figures["utilization"] = float(area[1])


def read_wall(flow_dir, figures):
    wall_path = os.path.join(flow_dir, "wall.txt")
    figures["wall"] = int(last_match(r"^wall (\d+) s$", read(wall_path), wall_path, "the run time"))


def read_layout(flow_dir, unit):
    """Figures of one layout, and the reasons why any could not be read."""
    reports = os.path.join(flow_dir, "reports", PLATFORM, unit, "base")
    logs = os.path.join(flow_dir, "logs", PLATFORM, unit, "base")
    figures = {}
    errors = []
    for reader in (read_timing, read_wiring, read_routing, read_cells):
        try:
            reader(reports, logs, figures)
        except ReportError as error:
            errors.append(str(error))
    try:
        read_wall(flow_dir, figures)
    except ReportError as error:
        errors.append(str(error))
    return figures, errors


def synthesis_cells(path):
    """Cells of each module of the synthesized netlist, from its cell report."""
    counts = {}
    module = None
    for line in read(path).splitlines():
        match = re.match(r"^=== (.+) ===$", line)
        if match:
            module = match.group(1)
            continue
        match = re.match(r"^\s+(\d+)\s+[\d.]+ cells$", line)
        if match and module is not None:
            counts[module] = int(match.group(1))
            module = None
    if "design hierarchy" not in counts:
        raise ReportError(f"{path}: no total of the design hierarchy")
    return counts


def read_units(build_dir):
    path = os.path.join(build_dir, "units.txt")
    units = []
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if len(words) < 3:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        units.append((words[0], int(words[2]), words[1]))
    if not units:
        raise ReportError(f"{path}: no units")
    return units


def failures_of(figures):
    failures = []
    for (corner, check), slack in sorted(figures.get("slacks", {}).items()):
        if slack < 0:
            failures.append(f"{check} slack {slack:.2f} ps at {corner}")
    for key, name in (("setup_count", "setup violations"), ("hold_count", "hold violations"),
                      ("unrouted", "unrouted nets"), ("route_violations", "router violations"),
                      ("drc", "DRC violations in the report")):
        if figures.get(key, 0) != 0:
            failures.append(f"{figures[key]} {name}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pnr_dir", help="folder that holds one folder per build")
    parser.add_argument("builds", nargs="+")
    args = parser.parse_args()

    failed = 0
    passed = 0
    rows = []
    for build in args.builds:
        build_dir = os.path.join(args.pnr_dir, build)
        print(f"pnr-check: reading {build_dir}")
        try:
            synthesis = synthesis_cells(os.path.join(build_dir, "synth", "cells.rpt"))
            units = read_units(build_dir)
        except ReportError as error:
            print(f"pnr-check: {build}: FAIL, {error}")
            failed += 1
            continue

        for unit, places, module in units:
            same_path = os.path.join(build_dir, unit, "same_as")
            layout_build = build
            if os.path.isfile(same_path):
                layout_build = read(same_path).strip()
            flow_dir = os.path.join(args.pnr_dir, layout_build, unit, "flow")
            figures, errors = read_layout(flow_dir, unit)
            failures = failures_of(figures) + errors
            if layout_build != build:
                verdict = f"netlist of {layout_build}"
            elif failures:
                failed += 1
                verdict = "FAIL"
                print(f"pnr-check: {build} {unit}: FAIL, " + ", ".join(failures))
            else:
                passed += 1
                verdict = "PASS"
            # A glue unit holds the own cells of the module that it was cut from
            cells = synthesis.get(module) if places == 0 else synthesis.get(unit)
            rows.append((build, unit, cells, figures, verdict))

        # Fail on logic that lies in no unit
        laid_out = {unit for unit, _, _ in units} | {module for _, places, module in units if places == 0}
        for module, count in sorted(synthesis.items()):
            if module not in laid_out and module != "design hierarchy" and count > 0:
                failed += 1
                print(f"pnr-check: {build} {module}: FAIL, {count} cells outside the units, not laid out")

    # Print one line per unit, with the cells of synthesis and those placed
    header = (f"{'build':<8}{'unit':<28}{'cells':>8}{'placed':>8}{'die um':>15}{'WC setup':>10}{'WC hold':>9}"
              f"{'BC setup':>10}{'BC hold':>9}{'viol.':>7}{'wall s':>8}  result")
    print(header)
    for build, unit, cells, figures, verdict in rows:
        slacks = figures.get("slacks", {})
        columns = [
            str(cells) if cells is not None else "?",
            str(figures.get("cells", "?")),
            "{:.1f}x{:.1f}".format(*figures["die"]) if "die" in figures else "?",
        ]
        columns += [f"{slacks[key]:.1f}" if key in slacks else "?"
                    for key in (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"))]
        columns += [str(figures.get("route_violations", "?")), str(figures.get("wall", "?"))]
        widths = (8, 8, 15, 10, 9, 10, 9, 7, 8)
        print(f"{build:<8}{unit:<28}" + "".join(f"{text:>{width}}" for text, width in zip(columns, widths))
              + f"  {verdict}")
    print(f"{passed} layouts passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
