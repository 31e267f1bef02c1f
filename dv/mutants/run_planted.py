#!/usr/bin/env python3
# Planted faults against the proofs and tests

import argparse
import concurrent.futures
import csv
import pathlib
import re
import subprocess
import sys
import time

from fault_copy import fresh_copy, replace_line

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).resolve().parent / "planted.tsv"
WORK = ROOT / "build" / "planted"
COPY = ["rtl", "formal", "dv/checkers"]
SIM_COPY = ["rtl", "dv", "tools", "Makefile"]
RUN_TIMEOUT = 1200


def read_table() -> list[dict]:
    # Skip the comment line above the header
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def run(row: dict, work: pathlib.Path = WORK, limit: int = RUN_TIMEOUT) -> tuple[bool, str, float]:
    # Apply the fault to a copy of the tree
    start = time.monotonic()
    tree = work / row["id"]
    fresh_copy(ROOT, tree, SIM_COPY if row["mode"] == "sim" else COPY)
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) != 1:
        return False, f"the old line occurs {len(matches)} times in {row['file']}", 0.0
    replace_line(lines, matches[0], row["new"])
    target.write_text("".join(lines))
    if row["mode"] == "sim":
        return simulate(row, tree, limit, start)

    # Run the proof on the copy as a bounded check from reset, with the
    # proof's own engine, which writes the trace of a caught fault
    sby = tree / row["proof"]
    text = sby.read_text()
    text = re.sub(r"(?m)^mode .*$", f"mode {row['mode']}", text)
    text = re.sub(r"(?m)^depth .*$", f"depth {row['depth']}", text)
    text = text.replace("read_slang ", f"read_slang {row['options']} ".replace("  ", " "), 1)
    sby.write_text(text)
    try:
        result = subprocess.run(["sby", "-f", "-d", str(tree / "run"), sby.name], cwd=sby.parent,
                                capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return False, f"no result within {limit} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    status_file = tree / "run" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() and status_file.read_text().split() else "ERROR"
    failed = sorted(set(re.findall(r"Assert failed in \S+: (\w+)", result.stdout)) |
                    set(re.findall(r"failed assertion \S+?\.(\w+) at", result.stdout)))
    if status != "FAIL":
        return False, f"proof status {status}, the fault was not caught", elapsed
    if row["caught_by"] not in failed:
        return False, f"failed on {' '.join(failed) or 'no named assertion'}, not on {row['caught_by']}", elapsed
    step = re.findall(r"failed assertion \S+ at \S+ step (\d+)", result.stdout)
    where = f" in step {step[0]}" if step else ""
    return True, f"caught by {' '.join(failed)}{where}", elapsed


def simulate(row: dict, tree: pathlib.Path, limit: int, start: float) -> tuple[bool, str, float]:
    # Run the named test on the copy with no known failures
    test = row["proof"]
    try:
        result = subprocess.run([sys.executable, "dv/run_tests.py", "--simulator", "sim", "--jobs", "1",
                                 "--known", "/dev/null", "--out", "build/planted", "--tests", test],
                                cwd=tree, capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return False, f"no result within {limit} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    output = result.stdout + result.stderr
    if "compile failed" in output:
        return False, "the faulted copy does not compile", elapsed
    if "timed out" in output:
        return False, "the simulation hit its wall-clock limit", elapsed
    if "0 passed, 1 failed" not in output:
        return False, "the test passed, the fault was not caught", elapsed

    # Name the failed assertions and a cycle watchdog from the log
    log_path = tree / "build" / "planted" / "tests" / test / "sim.log"
    log = log_path.read_text(errors="replace") if log_path.exists() else ""
    failed = sorted(set(re.findall(r"Scope: \S*?\.(a_\w+)\s", log)))
    if re.search(r"(?im)^(ERROR|FAIL).*watchdog", log):
        failed.append("watchdog")
    if row["caught_by"] not in failed:
        return False, f"failed on {' '.join(failed) or 'no named assertion'}, not on {row['caught_by']}", elapsed
    return True, f"caught by {' '.join(failed)}", elapsed


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", default="", help="rows to run, separated by commas")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=RUN_TIMEOUT, help="seconds each proof may run")
    parser.add_argument("--out", default=str(WORK.relative_to(ROOT)), help="folder of the faulted copies")
    args = parser.parse_args()

    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        print("planted: no rows")
        return 1
    print(f"planted: {len(rows)} deliberate test bugs", flush=True)

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        work = ROOT / args.out
        for row, (ok, detail, elapsed) in zip(rows, pool.map(lambda row: run(row, work, args.timeout), rows)):
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'}  {row['id']} {row['review']:<5} {row['proof']:<32} "
                  f"{detail} ({elapsed:.0f} s)", flush=True)
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
