#!/usr/bin/env python3
# Mutant runs

import argparse
import concurrent.futures
import csv
import pathlib
import shutil
import subprocess
import sys

from fault_copy import fresh_copy, replace_line

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
UNITS = HERE / "units.txt"
WAIVED = HERE / "waived.txt"
EQUIVALENT = HERE / "equivalent.txt"
WORK = ROOT / "build" / "mutants"
COPY = ["rtl", "dv", "tools", "Makefile"]
RUN_TIMEOUT = 1500


def read_list(path: pathlib.Path) -> dict[str, str]:
    # Read name and reason lines
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                entries[words[0]] = words[1].strip() if len(words) > 1 else ""
    return entries


EQY_TEMPLATE = """[gold]
read_slang {package} {gold} --top {module}
prep -top {module}

[gate]
read_slang {package} {gate} --top {module}_mutant
prep -top {module}_mutant
rename {module}_mutant {module}

[strategy sby]
use sby
depth 4
engine smtbmc yices
"""


def spaced(text: str) -> str:
    # Fold white space, so that reformatting keeps a line
    return " ".join(text.split())


def locate(lines: list[str], row: dict) -> int:
    # Find the row's line, following it when edits above have moved it
    number = int(row["line"]) - 1
    old = spaced(row["old"])
    if number < len(lines) and spaced(lines[number]) == old:
        return number
    matches = [index for index, text in enumerate(lines) if spaced(text) == old]
    if len(matches) == 1:
        return matches[0]

    # Take the nearest copy of a repeated line when it moved only a little
    near = sorted(matches, key=lambda index: abs(index - number))
    if near and abs(near[0] - number) <= 20 and (len(near) == 1 or abs(near[1] - number) > abs(near[0] - number)):
        return near[0]
    return -1


def prove(row: dict) -> tuple[str, str]:
    # Prove a mutant equal to the original module with the equivalence checker
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    source = ROOT / row["file"]
    module = source.stem
    lines = source.read_text().splitlines(keepends=True)
    number = locate(lines, row)
    if number < 0:
        return "gone", "line no longer matches the table"
    replace_line(lines, number, row["new"])
    mutant = "".join(lines).replace(f"module {module}", f"module {module}_mutant", 1)
    shutil.copy(ROOT / "rtl" / "gz_pkg.sv", work / "gz_pkg.sv")
    shutil.copy(source, work / source.name)
    (work / "mutant.sv").write_text(mutant)
    (work / "proof.eqy").write_text(EQY_TEMPLATE.format(
        package="gz_pkg.sv", gold=source.name, gate="mutant.sv", module=module))
    try:
        result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=work, capture_output=True,
                                text=True, timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout", "the equivalence proof did not finish"
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "equivalent", "proved equal to the original"
    return "differs", "the equivalence proof failed"


def run(row: dict) -> tuple[str, str]:
    # Apply the fault to a copy of the tree
    tree = WORK / row["id"]
    fresh_copy(ROOT, tree, COPY)
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = locate(lines, row)
    if number < 0:
        return "gone", "line no longer matches the table"
    replace_line(lines, number, row["new"])
    target.write_text("".join(lines))

    # Run the test named in the table against the copy
    try:
        result = subprocess.run(
            [sys.executable, "dv/run_tests.py", "--simulator", "sim", "--jobs", "1",
             "--known", "/dev/null", "--tests", row["test"]],
            cwd=tree, capture_output=True, text=True, timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout", f"no result within {RUN_TIMEOUT} s"
    output = result.stdout + result.stderr
    if "compile failed" in output:
        return "no-build", "the mutant does not compile"
    if "timed out" in output:
        return "timeout", "the simulation hit its wall-clock limit"
    if result.returncode == 0 and "1 passed, 0 failed" in output:
        return "survived", "the test passed"
    if "0 passed, 1 failed" in output:
        reason = next((line for line in output.splitlines() if line.startswith("FAIL")), "FAIL")
        return "killed", " ".join(reason.split()[2:])[:120]
    return "error", "the runner gave no result line"


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--ids", default="", help="rows to run, separated by commas")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    enabled = read_list(UNITS)
    waived = read_list(WAIVED)
    equivalent = read_list(EQUIVALENT)
    chosen = [row for row in rows if args.all or row["unit"] in enabled]
    if args.ids:
        chosen = [row for row in chosen if row["id"] in args.ids.split(",")]
    print(f"mutants: {len(chosen)} of {len(rows)} rows, units {' '.join(sorted(enabled))}", flush=True)
    if not chosen:
        print("mutants: no unit enabled")
        return 1

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = pool.map(lambda row: prove(row) if row["id"] in equivalent else run(row), chosen)
        for row, (status, detail) in zip(chosen, results):
            ok = status in ("killed", "equivalent") or (status == "survived" and row["id"] in waived)
            failed += not ok
            note = f" (waived: {waived[row['id']]})" if row["id"] in waived and status == "survived" else ""
            print(f"{'PASS' if ok else 'FAIL'}  {row['id']} {row['unit']:<20} {status:<9} "
                  f"{row['test']:<28} {detail}{note}", flush=True)
    print(f"{len(chosen) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
