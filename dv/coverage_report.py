#!/usr/bin/env python3
"""Report line, branch and cover-point coverage of the RTL from merged coverage data."""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


class Waiver:
    def __init__(self, number, path, first, last, reason):
        self.number = number
        self.path = path
        self.first = first
        self.last = last
        self.reason = reason
        self.used = 0

    def covers(self, path, line):
        return path == self.path and self.first <= line <= self.last


def read_waivers(path):
    waivers = []
    if not os.path.exists(path):
        raise SystemExit(f"coverage: {path} missing")
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split("#", 1)[0].split(None, 2)
            if not words:
                continue
            if len(words) < 3 or not re.fullmatch(r"\*|\d+(-\d+)?", words[1]):
                raise SystemExit(f"{path}:{number}: expected <file> <line, first-last or *> <reason>")
            if words[1] == "*":
                first, last = 1, sys.maxsize
            else:
                bounds = [int(value) for value in words[1].split("-")]
                first, last = bounds[0], bounds[-1]
            waivers.append(Waiver(number, words[0], first, last, words[2].strip()))
    return waivers


def read_points(path):
    """Coverage points summed over instances: {(file, line, column, page, name): (lines, count)}."""
    points = {}
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise SystemExit(f"{path}:{number}: cannot parse {text[:80]}")
            fields = dict(re.findall(r"\x01([A-Za-z]+)\x02([^\x01]*)", match.group(1)))
            try:
                key = (os.path.normpath(fields["f"]), int(fields["l"]), int(fields.get("n", 0)),
                       fields.get("page", "").split("/")[0], fields.get("o", ""))
                lines = set()
                for part in fields.get("S", fields["l"]).split(","):
                    first, _, last = part.partition("-")
                    lines.update(range(int(first), int(last or first) + 1))
            except (KeyError, ValueError):
                raise SystemExit(f"{path}:{number}: cannot parse the point {text[:80]}")
            old_lines, old_count = points.get(key, (set(), 0))
            points[key] = (old_lines | lines, old_count + int(match.group(2)))
    return points


def rtl_files(list_path):
    files = []
    with open(list_path) as handle:
        for text in handle:
            text = text.split("//", 1)[0].strip()
            if text and not text.startswith(("+", "-")):
                files.append(os.path.normpath(text))
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def compress(lines):
    ranges = []
    for line in lines:
        if ranges and line == ranges[-1][1] + 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ",".join(f"{first}" if first == last else f"{first}-{last}" for first, last in ranges)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--points", required=True, help="coverage data of every run, for the points")
    parser.add_argument("--data", required=True, help="coverage data of the counted runs, for the hits")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--files", default="rtl/gz.f")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    os.chdir(ROOT)

    # Read the inputs
    for path in (args.points, args.data, args.files):
        if not os.path.exists(path):
            print(f"coverage: {path} missing")
            return 1
    points = read_points(args.points)
    hits = read_points(args.data)
    listed = rtl_files(args.files)
    waivers = read_waivers(args.waivers)

    # Sort the points by file. A line is hit when any point that holds it is hit.
    files = {}
    cover_points = {}
    for key, (lines, _) in points.items():
        path, line, _, page, name = key
        count = hits.get(key, (set(), 0))[1]
        if page == "v_user":
            cover_points[(path, line, name)] = cover_points.get((path, line, name), 0) + count
            continue
        if page not in ("v_line", "v_branch") or not path.startswith("rtl/"):
            continue
        line_hits, branch_hits = files.setdefault(path, ({}, {}))
        for number in lines:
            line_hits[number] = line_hits.get(number, 0) + count
        if page == "v_branch":
            branch_hits[key] = count
    ordered = listed + sorted(path for path in files if path not in listed)

    # Count per file, leaving out waived lines
    rows = []
    uncovered = []
    totals = [0, 0, 0, 0]
    for path in ordered:
        lines, branches = files.get(path, ({}, {}))
        kept_lines = {}
        for line, count in lines.items():
            waiver = next((item for item in waivers if item.covers(path, line)), None)
            if waiver:
                waiver.used += 1
            else:
                kept_lines[line] = count
        kept_branches = {}
        for key, count in branches.items():
            waiver = next((item for item in waivers if item.covers(path, key[1])), None)
            if waiver:
                waiver.used += 1
            else:
                kept_branches[key] = count
        counts = [sum(1 for count in kept_lines.values() if count), len(kept_lines),
                  sum(1 for count in kept_branches.values() if count), len(kept_branches)]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((path, counts))
        missed_lines = sorted(line for line, count in kept_lines.items() if not count)
        missed_branches = sorted(key for key, count in kept_branches.items() if not count)
        if missed_lines or missed_branches:
            uncovered.append((path, missed_lines, missed_branches))
    cover_hit = sum(1 for count in cover_points.values() if count)

    # Print the table
    report = [f"{'file':<36} {'lines':>15} {'branches':>15}"]
    for path, (line_hit, line_total, branch_hit, branch_total) in rows:
        if line_total == 0 and branch_total == 0:
            report.append(f"{path:<36} {'no points':>15}")
            continue
        report.append(f"{path:<36} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
                      f"{branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"{'total':<36} {totals[0]:>5}/{totals[1]:<5} {line_percent:5.1f}% "
                  f"{totals[2]:>5}/{totals[3]:<5} {branch_percent:5.1f}%")
    report.append(f"cover points of the checkers: {cover_hit} of {len(cover_points)} hit")
    for (path, line, name), count in sorted(cover_points.items()):
        if not count:
            report.append(f"  not hit: {path}:{line} {name}")
    for waiver in waivers:
        report.append(f"waiver {args.waivers}:{waiver.number} leaves out {waiver.used} points of {waiver.path}: "
                      f"{waiver.reason}")
    for path, lines, branches in uncovered:
        report.append(f"uncovered in {path}: lines {compress(lines) or 'none'}; branches "
                      + (", ".join(f"{key[1]} {key[4]}" for key in branches) or "none"))

    # Judge
    problems = []
    if totals[1] == 0:
        problems.append("no RTL line was instrumented")
    if line_percent < args.target:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.target:.0f}%")
    if branch_percent < args.target:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.target:.0f}%")
    if cover_hit < len(cover_points):
        problems.append(f"{len(cover_points) - cover_hit} cover points not hit")
    for waiver in waivers:
        if not waiver.used:
            problems.append(f"waiver {args.waivers}:{waiver.number} matches no coverage point")
    report += [f"FAIL: {problem}" for problem in problems] or ["PASS: coverage target met"]

    with open(args.out, "w") as handle:
        handle.write("\n".join(report) + "\n")
    for text in report:
        if not text.startswith("uncovered in "):
            print(text)
    print(f"uncovered lines and branches are listed in {args.out}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
