#!/usr/bin/env python3
"""Synthesis summary."""

import re
import sys
from pathlib import Path

RESULT_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([\d.]+)$"),
    "worst_slack": re.compile(r"^worst slack (-?[\d.]+|none)$"),
    "tns": re.compile(r"^total negative slack (-?[\d.]+)$"),
    "cpu": re.compile(r"^cpu ([\d.]+) s$"),
    "peak_mb": re.compile(r"^peak memory (\d+) MB$"),
}
RESULT_REMARK = re.compile(r"^slacks are by ideal clocks")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
ESTIMATE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area [\d.]+; "
    r"the clock of (\d+) ps is (missed by|met with) (\d+) ps")
MACRO_CELL = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(fake\w+)$")
WALL = re.compile(r"^wall (\d+) s$")
PATH_GROUPS = 12


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"empty report {path}")
    return lines


def register_name(pin):
    """Strip the bit, cell tag and pin from a register pin name."""
    name = pin.rsplit("/", 1)[0]
    name = re.sub(r"\$_\w+$", "", name)
    return re.sub(r"\[\d+\]$", "", name)


def parse_results(path):
    values = {}
    for line in read_lines(path):
        if line.startswith("# generated-by:") or RESULT_REMARK.match(line):
            continue
        for key, pattern in RESULT_LINES.items():
            match = pattern.match(line)
            if match:
                values[key] = match.group(1)
                break
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    missing = set(RESULT_LINES) - set(values)
    if missing:
        raise ReportError(f"{path}: no {', '.join(sorted(missing))}")
    return values


def parse_endpoints(path):
    groups = {}
    count = 0
    for line in read_lines(path):
        if not line.strip():
            continue
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        count += 1
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        key = register_name(end)
        if key not in groups or slack < groups[key][0]:
            groups[key] = (slack, register_name(start), end, start)
    return count, sorted(groups.items(), key=lambda item: item[1][0])


def parse_estimate(path):
    found = None
    for line in read_lines(path):
        if "[FLOW-040]" in line:
            match = ESTIMATE.search(line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line.strip()}'")
            margin = int(match.group(5))
            found = -margin if match.group(4) == "missed by" else margin
    if found is None:
        raise ReportError(f"{path}: no layout estimate (FLOW-040)")
    return found


def parse_macros(path):
    macros = {}
    for line in read_lines(path):
        match = MACRO_CELL.match(line)
        if match:
            macros[match.group(2)] = int(match.group(1))
    return macros


def parse_wall(path):
    lines = read_lines(path)
    match = WALL.match(lines[0])
    if len(lines) != 1 or not match:
        raise ReportError(f"{path}: cannot parse '{lines[0]}'")
    return int(match.group(1))


def summarize(build_dir):
    results = parse_results(build_dir / "results.rpt")
    endpoint_count, groups = parse_endpoints(build_dir / "endpoints.rpt")
    estimate = parse_estimate(build_dir / "synth.log")
    macros = parse_macros(build_dir / "cells.rpt")
    wall = parse_wall(build_dir / "wall.txt")
    for name in ("timing.rpt", "estimate.rpt", "netlist.v"):
        read_lines(build_dir / name)
    if results["worst_slack"] == "none":
        raise ReportError(f"{build_dir}: no timed path")

    lines = [
        f"{build_dir.name}: {results['cells']} cells, {results['registers']} registers, "
        f"area {float(results['area']):.0f} um2",
        f"  macros: " + ", ".join(f"{count} {name}" for name, count in sorted(macros.items())),
        f"  worst slack {float(results['worst_slack']):.1f} ps (ideal clock, before repair), "
        f"total {float(results['tns']):.0f} ps",
        f"  layout estimate: {'missed by' if estimate < 0 else 'met with'} {abs(estimate)} ps",
        f"  run: {wall} s wall, {float(results['cpu']):.0f} s cpu, peak {results['peak_mb']} MB",
        f"  worst endpoints by register ({endpoint_count} endpoints read):",
    ]
    for end, (slack, start, _, _) in groups[:PATH_GROUPS]:
        lines.append(f"    {slack:9.1f}  {start} -> {end}")
    text = "\n".join(lines)
    (build_dir / "summary.txt").write_text(text + "\n")
    print(text)
    return float(results["worst_slack"]), estimate


def main():
    if len(sys.argv) < 3:
        print("usage: synth_summary.py SYNTH_DIR BUILD..", file=sys.stderr)
        return 2
    synth_dir = Path(sys.argv[1])
    missed = []
    try:
        for build in sys.argv[2:]:
            _, estimate = summarize(synth_dir / build)
            if estimate < 0:
                missed.append(build)
    except ReportError as error:
        print(f"synth: {error}", file=sys.stderr)
        return 1
    if missed:
        print(f"synth: the clock is missed by the layout estimate in {', '.join(missed)}")
        return 1
    print("synth: every build meets the clock by the layout estimate")
    return 0


if __name__ == "__main__":
    sys.exit(main())
