#!/usr/bin/env python3
"""Run the top-level tests of a test list in parallel and summarize them."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
OUT = os.path.join("build", "tb")
TEST_TIMEOUT = 1800
BUILD_TIMEOUT = 1800


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3 or words[1] not in ("nbbo", "montage"):
                raise SystemExit(f"{path}:{number}: expected <name> <build> <case> [plusargs]")
            tests.append({"name": words[0], "build": words[1], "case": words[2], "plusargs": words[3:]})
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise SystemExit(f"{path}: test names used twice: {' '.join(duplicates)}")
    return tests


def read_known_failures(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                known[words[0]] = words[1].strip() if len(words) > 1 else "no reason given"
    return known


def make(target, variables, log_path, timeout):
    command = ["make", "--no-print-directory", "-f", "tools/sim.mk", target]
    command += [f"{key}={value}" for key, value in variables.items()]
    environment = dict(os.environ, MAKEFLAGS="", MFLAGS="")
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, env=environment,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            log.write(f"\ntimed out after {timeout} s\n")
            return None
    return result.returncode


def build(simulator, build_name):
    directory = os.path.join(ROOT, OUT, simulator)
    os.makedirs(directory, exist_ok=True)
    log_path = os.path.join(directory, f"build_{build_name}.log")
    started = time.time()
    code = make(f"{simulator}-build", {"BUILD": build_name, "SIM_OUT": OUT}, log_path, BUILD_TIMEOUT)
    return code == 0, time.time() - started, log_path


def seed_of(test):
    for word in test["plusargs"]:
        if word.startswith("+SEED="):
            return int(word.split("=", 1)[1])
    return zlib.crc32(test["name"].encode()) % 1000000 + 1


def run_test(simulator, test):
    name = test["name"]
    relative = os.path.join(OUT, simulator, "tests", name)
    directory = os.path.join(ROOT, relative)
    os.makedirs(directory, exist_ok=True)
    for stale in ("stim.txt", "expect.txt", "observed.txt", "sim.log", "gen.log", "check.log"):
        path = os.path.join(directory, stale)
        if os.path.exists(path):
            os.remove(path)
    seed = seed_of(test)
    result = {"test": test, "seed": seed, "figures": {}, "status": "FAIL", "reason": "", "seconds": 0.0}
    plusargs = [word for word in test["plusargs"] if not word.startswith("+SEED=")]

    # Generate the case
    rules = False
    unit = test["case"][len("unit:"):] if test["case"].startswith("unit:") else ""
    if test["case"] != "-" and not unit:
        generator = os.path.join(ROOT, "dv", "model", "gen.py")
        if not os.path.exists(generator):
            result["reason"] = "case generator missing"
            return result
        command = [sys.executable, generator, "--case", test["case"], "--build", test["build"], "--seed", str(seed),
                   "--out", relative]
        with open(os.path.join(directory, "gen.log"), "w") as log:
            code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
        if code != 0:
            result["reason"] = f"generator exit {code}"
            return result
        with open(os.path.join(directory, "expect.txt")) as handle:
            rules = any(line.split()[:2] == ["MODE", "rules"] for line in handle)
        plusargs += [f"+STIM={relative}/stim.txt", f"+EXPECT={relative}/expect.txt"]

    # Simulate
    variables = {"BUILD": test["build"], "SEED": seed, "TEST_NAME": name, "TEST_DIR": relative, "SIM_OUT": OUT,
                 "PLUSARGS": " ".join(plusargs)}
    if unit:
        options = dict(word[1:].split("=", 1) for word in plusargs if word[:5] in ("+TOP=", "+DUT="))
        variables.update({"SIM_FILES": f"dv/unit/{unit}/{unit}.f", "SIM_TOP": options.get("TOP", f"tb_gz_{unit}"),
                          "DUT_MODULE": options.get("DUT", f"gz_{unit}"),
                          "PLUSARGS": " ".join(word for word in plusargs if word[:5] not in ("+TOP=", "+DUT="))})
    log_path = os.path.join(directory, "sim.log")
    started = time.time()
    code = make(f"{simulator}-run", variables, log_path, TEST_TIMEOUT)
    result["seconds"] = time.time() - started
    with open(log_path, errors="replace") as handle:
        log = handle.read()
    for line in log.splitlines():
        if line.startswith("FIGURES "):
            for item in line.split()[1:]:
                key, _, value = item.partition("=")
                result["figures"][key] = value
    passed_line = re.search(rf"^PASS {re.escape(name)}$", log, re.MULTILINE) is not None
    if unit:
        passed_line = re.search(r"^[1-9]\d* passed, 0 failed$", log, re.MULTILINE) is not None
    if code is None:
        result["reason"] = f"timed out after {TEST_TIMEOUT} s"
        return result
    if code != 0 or not passed_line:
        first_error = next((line.strip() for line in log.splitlines() if "ERROR" in line or "Error" in line), "")
        result["reason"] = f"simulation exit {code}" + (f": {first_error[:120]}" if first_error else "")
        return result

    # Check the rules
    if rules:
        checker = os.path.join(ROOT, "dv", "model", "check.py")
        if not os.path.exists(checker):
            result["reason"] = "rules checker missing"
            return result
        with open(os.path.join(directory, "check.log"), "w") as log:
            code = subprocess.run([sys.executable, checker, relative], cwd=ROOT, stdout=log,
                                  stderr=subprocess.STDOUT).returncode
        if code != 0:
            result["reason"] = f"rules check exit {code}"
            return result
    result["status"] = "PASS"
    return result


def figure_text(result):
    figures = result["figures"]
    words = []
    cycles = figures.get("cycles")
    if cycles is not None and result["seconds"] > 0:
        words.append(f"cycles={cycles}")
        words.append(f"cycles_per_s={int(int(cycles) / result['seconds'])}")
    for key in ("latency_max", "latency_max_others", "ingress_rate", "egress_rate", "venue0_beat_share"):
        if key in figures and figures[key] != "na":
            words.append(f"{key}={figures[key]}")
    return " ".join(words)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--simulator", choices=("sim", "verilator"), default="sim")
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--tests", default="", help="names to run, separated by spaces or commas")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    list_path = os.path.join(ROOT, args.list)
    if not os.path.exists(list_path):
        print(f"test list {args.list} not found")
        return 1
    tests = read_list(list_path)
    known = read_known_failures(os.path.join(ROOT, args.known))
    if args.tests:
        wanted = [name for name in re.split(r"[\s,]+", args.tests) if name]
        missing = [name for name in wanted if name not in {test["name"] for test in tests}]
        if missing:
            print(f"not in {args.list}: {' '.join(missing)}")
            return 1
        tests = [test for test in tests if test["name"] in wanted]
    if not tests:
        print(f"no tests selected from {args.list}")
        return 1

    # Compile each build once
    broken = {}
    builds = sorted({test["build"] for test in tests})
    print(f"compiling {' and '.join(builds)} for the {args.simulator} flow", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds)) as pool:
        for build_name, (ok, seconds, log_path) in zip(builds, pool.map(lambda b: build(args.simulator, b), builds)):
            print(f"  {build_name}: {'ok' if ok else 'FAILED'} in {seconds:.0f} s ({os.path.relpath(log_path, ROOT)})",
                  flush=True)
            if not ok:
                broken[build_name] = os.path.relpath(log_path, ROOT)

    # Run the tests
    print(f"running {len(tests)} tests on {args.jobs} jobs", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test in tests:
            if test["build"] in broken:
                continue
            futures[pool.submit(run_test, args.simulator, test)] = test
        for test in tests:
            if test["build"] in broken:
                result = {"test": test, "seed": seed_of(test), "figures": {}, "status": "FAIL", "seconds": 0.0,
                          "reason": f"compile failed, see {broken[test['build']]}"}
                results.append(result)
                print(f"FAIL  {test['name']:<34} {test['build']:<8} {result['reason']}", flush=True)
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            test = result["test"]
            tag = result["status"] + (" (known issue)" if test["name"] in known else "")
            detail = result["reason"] if result["status"] != "PASS" else figure_text(result)
            print(f"{tag:<5} {test['name']:<34} {test['build']:<8} seed={result['seed']:<8} "
                  f"{result['seconds']:6.1f} s  {detail}", flush=True)

    # Summary
    counted = [result for result in results if result["test"]["name"] not in known]
    passed = sum(result["status"] == "PASS" for result in counted)
    failed = len(counted) - passed
    for result in results:
        name = result["test"]["name"]
        if name in known:
            print(f"known issue {name}: {result['status']} ({known[name]})")
    for name in sorted(set(known) - {result["test"]["name"] for result in results}):
        if name not in {test["name"] for test in read_list(list_path)}:
            print(f"known_failures names {name}, which is not in {args.list}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
