#!/usr/bin/env python3
# Formal proof runner

import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
WORK = ROOT / "build" / "formal"
KNOWN = ROOT / "formal" / "known_failures.txt"
TIMEOUT_S = 2400


def known_failures() -> dict[str, str]:
    # Read the proofs that fail and stay in the suite, with their reasons
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run(sby: pathlib.Path) -> tuple[str, float]:
    # Run one proof in its own folder and read its final status
    work = WORK / sby.parent.name
    work.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    try:
        result = subprocess.run(
            ["sby", "-f", "-d", str(work / sby.stem), str(sby)],
            cwd=sby.parent, capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", time.monotonic() - start
    elapsed = time.monotonic() - start
    status = (work / sby.stem / "status")
    if status.exists() and status.read_text().split():
        return status.read_text().split()[0], elapsed
    tail = (result.stdout + result.stderr).strip().splitlines()[-3:]
    return "ERROR " + " | ".join(tail), elapsed


def main() -> int:
    # Start the sequencer proofs first, because they take longest
    proofs = sorted(ROOT.glob("formal/*/*.sby"), key=lambda sby: (sby.parent.name != "sequencer", str(sby)))
    if not proofs:
        print("formal: no proofs found")
        return 1
    # Run the proofs side by side, each with one solver
    # A listed proof that fails on its assertion is reported and does not fail
    # the target; one that ends in an error, a time-out or undecided still does.
    known = known_failures()
    failed = 0
    expected = 0
    jobs = max(1, (os.cpu_count() or 2) // 2)
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for sby, (status, elapsed) in zip(proofs, pool.map(run, proofs)):
            name = f"{sby.parent.name}/{sby.stem}"
            if status == "PASS":
                note = " (known issue, now passes)" if name in known else ""
                print(f"formal: {name}: PASS ({elapsed:.0f} s){note}", flush=True)
            elif status == "FAIL" and name in known:
                expected += 1
                print(f"formal: {name}: FAIL, known issue: {known[name]} ({elapsed:.0f} s)", flush=True)
            else:
                failed += 1
                print(f"formal: {name}: {status} ({elapsed:.0f} s)", flush=True)
    print(f"{len(proofs) - failed - expected} passed, {expected} known issues failed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
