#!/usr/bin/env python3
"""Run the tests of a test list in parallel, summarize them, and measure coverage on request."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import threading
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
OUTPUT = {"sim": os.path.join("build", "tb", "sim"), "verilator": os.path.join("build", "vl"),
          "coverage": os.path.join("build", "vl", "cov")}
TEST_TIMEOUT = 1800
FULL_SYMBOLS = 8192
BUILD_TIMEOUT = 1800
BUILD_PARALLEL = 3
BUILDS = ("nbbo", "montage", "feed")

# Testbench, generator and checker of each block; the consolidator's builds share one
BLOCKS = {
    "nbbo": {"generator": "dv/model/gen.py", "checker": "dv/model/check.py"},
    "montage": {"generator": "dv/model/gen.py", "checker": "dv/model/check.py"},
    "feed": {"generator": "dv/feed/model/gen.py", "checker": "dv/feed/model/check.py",
             "files": "dv/feed/tb/tb_feed.f", "top": "tb_feed", "dut": "gz_feed_top", "rules": True},
}

# Coverage is merged and judged for each block apart, with its own design files,
# exclusions and test plan. A design file that both blocks use counts for the
# consolidator only, whose report keeps the top of the output folder.
COVERAGE = {
    "consolidator": {"builds": ("nbbo", "montage"), "files": "rtl/gz.f", "waivers": "dv/coverage_waivers.txt",
                     "plan": "doc/test_plan.rst", "folder": ""},
    "feed handler": {"builds": ("feed",), "files": "rtl/gz_feed.f", "shared": "rtl/gz.f",
                     "waivers": "dv/feed/coverage_waivers.txt", "plan": "doc/feed_test_plan.rst",
                     "folder": "feed-coverage"},
}


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3 or words[1] not in BUILDS:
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


def unit_options(test):
    """Unit name, file list, top and DUT module of a unit-test line, or None."""
    if not test["case"].startswith("unit:"):
        return None
    unit = test["case"][len("unit:"):]
    options = dict(word[1:].split("=", 1) for word in test["plusargs"] if word[:5] in ("+TOP=", "+DUT="))
    top = options.get("TOP", f"tb_gz_{unit}")
    return {"unit": unit, "files": f"dv/unit/{unit}/{unit}.f", "top": top, "dut": options.get("DUT", f"gz_{unit}"),
            "model": f"unit_{unit}" + (f"_{top}" if "TOP" in options else "")}


def model_of(simulator, test):
    """Name of the compiled model a test runs on; the simulator compiles unit tests at each run."""
    unit = unit_options(test)
    if unit is None:
        return test["build"] + (f"_{test['symbols']}" if test.get("symbols") else "")
    return unit["model"] if simulator == "verilator" else None


def block_variables(test):
    """Make variables of a top-level test of a block with a testbench of its own."""
    block = BLOCKS[test["build"]]
    if "files" not in block or unit_options(test) is not None:
        return {}
    return {"SIM_FILES": block["files"], "SIM_TOP": block["top"], "DUT_MODULE": block["dut"]}


def size_variables(test):
    """Make variables of a top-level test run at a reduced symbol count."""
    return {"NUM_SYMBOLS": test["symbols"]} if test.get("symbols") else {}


def build(simulator, out, coverage, model, test):
    directory = os.path.join(ROOT, out)
    os.makedirs(directory, exist_ok=True)
    log_path = os.path.join(directory, f"build_{model}.log")
    variables = {"BUILD": test["build"], "SIM_OUT": out, "VL_NAME": model, **size_variables(test),
                 **block_variables(test)}
    unit = unit_options(test)
    if unit is not None:
        variables.update({"SIM_FILES": unit["files"], "SIM_TOP": unit["top"], "VL_NAME": model, "VL_OPT": "-O0"})
    if coverage:
        variables["VL_COVERAGE"] = 1
    started = time.time()
    code = make(f"{simulator}-build", variables, log_path, BUILD_TIMEOUT)
    log_path = os.path.relpath(log_path, ROOT)
    print(f"built {model}: {'ok' if code == 0 else 'FAILED'} in {time.time() - started:.0f} s ({log_path})",
          flush=True)
    return code == 0, log_path


class Models:
    """Compiles each model once, when a test first needs it."""

    def __init__(self, simulator, out, coverage, builder):
        self.simulator = simulator
        self.out = out
        self.coverage = coverage
        self.builder = builder
        self.builds = {}
        self.lock = threading.Lock()

    def start(self, test):
        name = model_of(self.simulator, test)
        if name is None:
            return None
        with self.lock:
            if name not in self.builds:
                self.builds[name] = self.builder.submit(build, self.simulator, self.out, self.coverage, name,
                                                        dict(test))
            return self.builds[name]


def out_of_reduced_range(stim_path, symbols):
    """True when a stimulus sends a symbol that the reduced table rejects but the full one holds."""
    with open(stim_path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 4 and words[0] == "BEAT" and symbols <= int(words[3][-8:], 16) < FULL_SYMBOLS:
                return True
    return False


def seed_of(test):
    for word in test["plusargs"]:
        if word.startswith("+SEED="):
            return int(word.split("=", 1)[1])
    return zlib.crc32(test["name"].encode()) % 1000000 + 1


def seed_range(text):
    """Seeds of a range such as 101-150, or of one seed."""
    match = re.fullmatch(r"\s*(\d+)\s*(?:-\s*(\d+))?\s*", text)
    if not match:
        raise argparse.ArgumentTypeError(f"expected FIRST-LAST, not {text!r}")
    first = int(match.group(1))
    last = int(match.group(2) or first)
    if first < 1 or last < first:
        raise argparse.ArgumentTypeError(f"empty or zero-based seed range {text!r}")
    return list(range(first, last + 1))


def stimulus_of(test, seed, folder):
    """Stimulus that a test's generator writes for one seed, without its comments, or None when it fails."""
    os.makedirs(os.path.join(ROOT, folder), exist_ok=True)
    generator = os.path.join(ROOT, BLOCKS[test["build"]]["generator"])
    command = [sys.executable, generator, "--case", test["case"], "--build", test["build"], "--seed", str(seed),
               "--out", folder]
    with open(os.path.join(ROOT, folder, "gen.log"), "w") as log:
        if subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            return None
    with open(os.path.join(ROOT, folder, "stim.txt")) as handle:
        return [line for line in handle if not line.startswith("#")]


def sweep_tests(tests, seeds, out, jobs):
    """One run per seed of every test that a seed changes, named after the first
    list line of its case and options. A generated case whose stimulus is the
    same at two seeds is directed and left out; a unit testbench always draws
    its stimulus from the seed. Seeds that the list already runs are skipped."""
    stems = {}
    for test in tests:
        stem = (test["build"], test["case"], tuple(word for word in test["plusargs"] if not word.startswith("+SEED=")))
        stems.setdefault(stem, []).append(test)

    # Generate each case at its list seed and at a sweep seed
    def probe(test):
        folder = os.path.join(out, "probe", test["name"])
        other = seeds[0] if seeds[0] != seed_of(test) else seeds[-1] + 1
        return stimulus_of(test, seed_of(test), os.path.join(folder, "list")), \
            stimulus_of(test, other, os.path.join(folder, "sweep"))

    cases = [members[0] for members in stems.values() if unit_options(members[0]) is None]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        probes = dict(zip((test["name"] for test in cases), pool.map(probe, cases)))

    runs = []
    directed = []
    failed = []
    bases = set()
    for (build_name, case, options), members in stems.items():
        first = members[0]
        if first["name"] in probes:
            one, other = probes[first["name"]]
            if one is None or other is None:
                failed.append(first["name"])
                continue
            if one == other:
                directed.append(first["name"])
                continue
        base = re.sub(r"_(seed)?\d+$", "", first["name"])
        if base in bases:
            base += "".join("_" + re.sub(r"[^A-Za-z0-9_]", "", word) for word in options)
        bases.add(base)
        used = {seed_of(test) for test in members}
        for seed in seeds:
            if seed not in used:
                line = f"{base}_seed{seed}" if unit_options(first) else f"{base}_{seed}"
                runs.append({"name": f"{base}_sweep{seed}", "build": build_name, "case": case,
                             "plusargs": list(options) + [f"+SEED={seed}"], "line": line})
    print(f"seed sweep {seeds[0]}-{seeds[-1]}: {len(stems) - len(directed) - len(failed)} random tests, "
          f"{len(runs)} runs; {len(directed)} cases give one stimulus for every seed and are not swept"
          + (f" ({' '.join(directed)})" if directed else ""), flush=True)
    if failed:
        print(f"seed sweep: the generator failed for {' '.join(failed)}", flush=True)
    return runs, failed


def run_test(simulator, out, coverage, test, models):
    # Mark the run finished, so a test that compares with it as a baseline can go on
    directory = os.path.join(ROOT, out, "tests", test["name"])
    try:
        return run_test_body(simulator, out, coverage, test, models)
    finally:
        with open(os.path.join(directory, "finished"), "w") as handle:
            handle.write("finished\n")


def wait_for_baseline(directory):
    # Wait for the baseline run named in expect.txt to finish
    with open(os.path.join(directory, "expect.txt")) as handle:
        names = [line.split()[1] for line in handle if line.startswith("BASELINE ")]
    for name in names:
        marker = os.path.join(directory, name, "finished")
        deadline = time.time() + TEST_TIMEOUT
        while not os.path.exists(marker):
            if time.time() > deadline:
                return f"baseline run {name} did not finish"
            time.sleep(2)
    return ""


def run_test_body(simulator, out, coverage, test, models):
    name = test["name"]
    relative = os.path.join(out, "tests", name)
    directory = os.path.join(ROOT, relative)
    os.makedirs(directory, exist_ok=True)
    for stale in ("stim.txt", "expect.txt", "observed.txt", "sim.log", "gen.log", "check.log", "coverage.dat",
                  "finished"):
        path = os.path.join(directory, stale)
        if os.path.exists(path):
            os.remove(path)
    seed = seed_of(test)
    result = {"test": test, "seed": seed, "figures": {}, "status": "FAIL", "reason": "", "seconds": 0.0}
    plusargs = [word for word in test["plusargs"] if not word.startswith("+SEED=")]

    # Generate the case
    rules = False
    unit = unit_options(test)
    if test["case"] != "-" and unit is None:
        generator = os.path.join(ROOT, BLOCKS[test["build"]]["generator"])
        if not os.path.exists(generator):
            result["reason"] = "case generator missing"
            return result
        command = [sys.executable, generator, "--case", test["case"], "--build", test["build"], "--seed", str(seed),
                   "--out", relative]
        with open(os.path.join(directory, "gen.log"), "w") as log:
            code = subprocess.run(command + (["--symbols", str(test["symbols"])] if test.get("symbols") else []),
                                  cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode

            # Go back to the full table for a case that names symbols beyond the reduced one
            if code == 0 and test.get("symbols") \
                    and out_of_reduced_range(os.path.join(directory, "stim.txt"), test["symbols"]):
                log.write(f"symbols at or above {test['symbols']}: generating for the full table\n")
                log.flush()
                test["symbols"] = None
                code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
        if code != 0:
            result["reason"] = f"generator exit {code}"
            return result
        with open(os.path.join(directory, "expect.txt")) as handle:
            rules = BLOCKS[test["build"]].get("rules", False) \
                or any(line.split()[:2] == ["MODE", "rules"] for line in handle)
        plusargs += [f"+STIM={relative}/stim.txt", f"+EXPECT={relative}/expect.txt"]

    # Wait for the model
    build_future = models.start(test)
    if build_future is not None:
        built, log_path = build_future.result()
        if not built:
            result["reason"] = f"compile failed, see {log_path}"
            return result

    # Simulate
    variables = {"BUILD": test["build"], "SEED": seed, "TEST_NAME": name, "TEST_DIR": relative, "SIM_OUT": out,
                 "VL_NAME": model_of(simulator, test) or test["build"], "PLUSARGS": " ".join(plusargs),
                 **size_variables(test), **block_variables(test)}
    if unit is not None:
        variables.update({"SIM_FILES": unit["files"], "SIM_TOP": unit["top"], "DUT_MODULE": unit["dut"],
                          "VL_NAME": unit["model"],
                          "PLUSARGS": " ".join(word for word in plusargs if word[:5] not in ("+TOP=", "+DUT="))})
    if coverage:
        variables["VL_COVERAGE"] = 1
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
    if unit is not None:
        passed_line = re.search(r"^[1-9]\d* passed, 0 failed$", log, re.MULTILINE) is not None
    # Verilator runs on past failed assertions and exits 0, so its error lines are counted here
    errors = [line.strip() for line in log.splitlines() if "%Error" in line or "ProcAssertFail" in line]
    if code is None:
        result["reason"] = f"timed out after {TEST_TIMEOUT} s"
        return result
    if code != 0 or not passed_line or errors:
        first_error = next((line.strip() for line in log.splitlines() if line.startswith(("ERROR", "FAIL"))), "")
        result["reason"] = f"simulation exit {code}" + ("" if passed_line else ", no pass line") \
            + (f", {len(errors)} assertion errors ({assertion_summary(log)})" if errors else "") \
            + (f": {first_error[:120]}" if first_error else "")

        # Check the trace of a failed run too, so that check.log shows what else went wrong
        if BLOCKS[test["build"]].get("rules") and os.path.exists(os.path.join(directory, "observed.txt")):
            with open(os.path.join(directory, "check.log"), "w") as check_log:
                subprocess.run([sys.executable, os.path.join(ROOT, BLOCKS[test["build"]]["checker"]), relative],
                               cwd=ROOT, stdout=check_log, stderr=subprocess.STDOUT)
        return result

    # Check the rules
    if rules:
        checker = os.path.join(ROOT, BLOCKS[test["build"]]["checker"])
        if not os.path.exists(checker):
            result["reason"] = "rules checker missing"
            return result
        waited = wait_for_baseline(directory)
        if waited:
            result["reason"] = waited
            return result
        with open(os.path.join(directory, "check.log"), "w") as log:
            code = subprocess.run([sys.executable, checker, relative], cwd=ROOT, stdout=log,
                                  stderr=subprocess.STDOUT).returncode
        if code != 0:
            with open(os.path.join(directory, "check.log"), errors="replace") as handle:
                first_failure = next((line.strip() for line in handle if line.startswith("FAIL ")), "")
            result["reason"] = f"rules check exit {code}" + (f": {first_failure[:120]}" if first_failure else "")
            return result
    result["status"] = "PASS"
    return result


def assertion_summary(log):
    """Failed assertions by name, most frequent first."""
    names = {}
    for match in re.finditer(r"(?:Assertion failed in|Scope:) \S*?([A-Za-z0-9_]+)(?::|\s|$)", log):
        names[match.group(1)] = names.get(match.group(1), 0) + 1
    ranked = sorted(names.items(), key=lambda item: -item[1])
    return ", ".join(f"{name} x{count}" for name, count in ranked[:4]) + (", ..." if len(ranked) > 4 else "")


def figure_text(result):
    figures = result["figures"]
    words = []
    cycles = figures.get("cycles")
    if cycles is not None and result["seconds"] > 0:
        words.append(f"cycles={cycles}")
        words.append(f"cycles_per_s={int(int(cycles) / result['seconds'])}")
    for key in ("latency_max", "latency_max_others", "update_rate", "ingress_rate", "egress_rate",
                "venue0_beat_share", "update_rate_ideal", "work_idle"):
        if key in figures and figures[key] != "na":
            words.append(f"{key}={figures[key]}")
    return " ".join(words)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--simulator", choices=("sim", "verilator"), default="sim")
    parser.add_argument("--list", action="append", help="test list, once for each list (default dv/tests.txt)")
    parser.add_argument("--known", help="known failures, by default known_failures.txt beside the list")
    parser.add_argument("--tests", default="", help="names to run, separated by spaces or commas")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage and report it (Verilator only)")
    parser.add_argument("--coverage-runs", choices=("passed", "all"), default="passed",
                        help="merge the coverage of passed runs only, or of every run that wrote it")
    parser.add_argument("--out", help="output folder under the repository, instead of the simulator's own")
    parser.add_argument("--symbols", type=int, help="symbol count of the top-level tests, instead of the full 8,192")
    parser.add_argument("--full-size", default="", help="top-level tests that keep the full symbol count")
    parser.add_argument("--seeds", type=seed_range,
                        help="run every selected test that a seed changes once for each seed of FIRST-LAST, "
                        "instead of the list's own seeds")
    args = parser.parse_args()
    if args.coverage and args.simulator != "verilator":
        print("coverage is measured with --simulator verilator only")
        return 1
    out = os.path.normpath(args.out) if args.out else OUTPUT["coverage" if args.coverage else args.simulator]

    lists = args.list or ["dv/tests.txt"]
    list_names = " and ".join(lists)
    tests = []
    known = {}
    for name in lists:
        if not os.path.exists(os.path.join(ROOT, name)):
            print(f"test list {name} not found")
            return 1
        tests += read_list(os.path.join(ROOT, name))
        known_path = args.known or os.path.join(os.path.dirname(name), "known_failures.txt")
        known.update(read_known_failures(os.path.join(ROOT, known_path)))
    listed = {test["name"] for test in tests}
    if len(listed) != len(tests):
        print(f"test names used twice in {list_names}")
        return 1
    if args.tests:
        wanted = [name for name in re.split(r"[\s,]+", args.tests) if name]
        missing = [name for name in wanted if name not in {test["name"] for test in tests}]
        if missing:
            print(f"not in {list_names}: {' '.join(missing)}")
            return 1
        tests = [test for test in tests if test["name"] in wanted]
    sweep_failed = []
    if args.seeds:
        if args.coverage:
            print("a seed sweep measures no coverage")
            return 1
        tests, sweep_failed = sweep_tests(tests, args.seeds, out, args.jobs)
        known = {}
    if not tests:
        print(f"no tests selected from {list_names}")
        return 1
    full_size = {name for name in re.split(r"[\s,]+", args.full_size) if name}
    unknown = sorted(full_size - listed)
    if unknown:
        print(f"--full-size names tests not in {list_names}: {' '.join(unknown)}")
        return 1
    if args.symbols:
        for test in tests:
            if unit_options(test) is None and test["name"] not in full_size and test["build"] != "feed":
                test["symbols"] = args.symbols
        reduced = sum(1 for test in tests if test.get("symbols"))
        print(f"{reduced} top-level tests run at {args.symbols} symbols, the others at the full count", flush=True)

    # Start baselines first, because other runs wait for them
    tests.sort(key=lambda test: "baseline" not in test["name"])

    # Compile each model once. The models of many tests go first, then the unit
    # testbenches, whose large test tasks compile slowly, then the rest. A test
    # that falls back to the full table starts the build of that model itself.
    planned = {}
    for test in tests:
        planned.setdefault(model_of(args.simulator, test), []).append(test)

    def build_order(name):
        group = 0 if len(planned[name]) >= 10 else 1 if unit_options(planned[name][0]) else 2
        return group, -len(planned[name]), name

    names = sorted((name for name in planned if name is not None), key=build_order)
    print(f"compiling {', '.join(names) or 'nothing'} for the {args.simulator} flow, running {len(tests)} tests on "
          f"{args.jobs} jobs", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=BUILD_PARALLEL) as builder, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runner:
        models = Models(args.simulator, out, args.coverage, builder)
        pending = set()
        lock = threading.Lock()

        def submit(waiting):
            with lock:
                pending.update(runner.submit(run_test, args.simulator, out, args.coverage, test, models)
                               for test in waiting)

        # Queue the tests of a model once it is built, so that no job waits for a compile
        for name in names:
            models.start(planned[name][0]).add_done_callback(lambda _, waiting=planned[name]: submit(waiting))
        submit(planned.get(None, []))
        while len(results) < len(tests):
            with lock:
                running = set(pending)
            if not running:
                time.sleep(1)
                continue
            done, _ = concurrent.futures.wait(running, timeout=5, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                with lock:
                    pending.discard(future)
                result = future.result()
                results.append(result)
                test = result["test"]
                tag = result["status"] + (" (known issue)" if test["name"] in known else "")
                detail = result["reason"] if result["status"] != "PASS" else figure_text(result)
                print(f"{tag:<5} {test['name']:<34} {test['build']:<8} seed={result['seed']:<8} "
                      f"{result['seconds']:6.1f} s  {detail}", flush=True)
    if args.symbols:
        full = [test["name"] for test in tests if unit_options(test) is None and not test.get("symbols")]
        print(f"{len(full)} top-level tests ran at the full symbol count" + (f": {' '.join(full)}" if full else ""),
              flush=True)

    # Summary
    order = {test["name"]: index for index, test in enumerate(tests)}
    results.sort(key=lambda result: order[result["test"]["name"]])
    with open(os.path.join(ROOT, out, "results.txt"), "w") as handle:
        for result in results:
            handle.write(f"{result['test']['name']} {result['status']} {result['reason']}\n")
    counted = [result for result in results if result["test"]["name"] not in known]
    passed = sum(result["status"] == "PASS" for result in counted)
    failed = len(counted) - passed
    for result in results:
        name = result["test"]["name"]
        if name in known:
            print(f"known issue {name}: {result['status']} ({known[name]})")
    for name in sorted(set(known) - {result["test"]["name"] for result in results}):
        if name not in listed:
            print(f"known_failures names {name}, which is not in {list_names}")
    print(f"{passed} passed, {failed} failed (results in {os.path.join(out, 'results.txt')})")
    if args.seeds:
        report_sweep(results, args.seeds)

    # Coverage of every run that wrote it
    covered = True
    if args.coverage:
        covered = report_coverage(out, results, args.coverage_runs == "all")
    return 1 if failed or sweep_failed or not covered else 0


def report_sweep(results, seeds):
    """Seeds run and failed for each swept test, and a list line for every failed run."""
    tally = {}
    for result in results:
        base = result["test"]["name"].rsplit("_sweep", 1)[0]
        runs, failures = tally.get(base, (0, 0))
        tally[base] = (runs + 1, failures + (result["status"] != "PASS"))
    for base, (runs, failures) in tally.items():
        print(f"sweep {base}: {runs} seeds run, {failures} failed")
    print(f"seed sweep {seeds[0]}-{seeds[-1]}: {len(results)} runs of {len(tally)} tests, "
          f"{sum(result['status'] != 'PASS' for result in results)} failed")
    for result in results:
        if result["status"] != "PASS":
            test = result["test"]
            print(f"list line: {test['line']} {test['build']} {test['case']} {' '.join(test['plusargs'])}")


def report_coverage(out, results, failed_runs):
    """Report the coverage of each block that has tests in this run; all of them must pass."""
    covered = True
    for block, group in COVERAGE.items():
        members = [result for result in results if result["test"]["build"] in group["builds"]]
        if not members:
            continue
        print(f"coverage of the {block}: {len(members)} tests", flush=True)
        covered = report_block(out, os.path.join(out, group["folder"]), members, group, failed_runs) and covered
    return covered


def report_block(out, folder, results, group, failed_runs):
    """Merge the runs' coverage and report it. Every run that wrote data adds its
    points, so that a file that only failed runs reached still counts against the
    total, but only counted runs add hits."""
    written = []
    counted = []
    for result in results:
        path = os.path.join(out, "tests", result["test"]["name"], "coverage.dat")
        if os.path.exists(os.path.join(ROOT, path)):
            written.append(path)
            if result["status"] == "PASS" or failed_runs:
                counted.append(path)
        elif result["status"] == "PASS":
            print(f"coverage: {result['test']['name']} passed but wrote no coverage data")
            return False
    silent = sorted({model_of("verilator", result["test"]) for result in results}
                    - {model_of("verilator", result["test"]) for result in results
                       if os.path.exists(os.path.join(ROOT, out, "tests", result["test"]["name"], "coverage.dat"))})
    if silent:
        print(f"coverage: no run of {', '.join(silent)} wrote coverage data, so its points are unknown")
        return False
    print(f"coverage: points from {len(written)} runs, hits from {len(counted)} "
          + ("runs" if failed_runs else "passed runs"), flush=True)
    if not counted:
        print("coverage: no run to count")
        return False
    os.makedirs(os.path.join(ROOT, folder), exist_ok=True)
    for name, files in (("points", written), ("merged", counted)):
        merged = os.path.join(folder, f"{name}.dat")
        log_path = os.path.join(ROOT, folder, f"{name}.log")
        code = make("verilator-coverage-merge", {"SIM_OUT": out, "COVERAGE_FILES": " ".join(files),
                                                 "COVERAGE_MERGED": merged}, log_path, BUILD_TIMEOUT)
        if code != 0:
            print(f"coverage: merge failed, see {os.path.relpath(log_path, ROOT)}")
            return False
    command = [sys.executable, os.path.join(ROOT, "dv", "coverage_report.py"),
               "--points", os.path.join(folder, "points.dat"), "--data", os.path.join(folder, "merged.dat"),
               "--waivers", group["waivers"], "--files", group["files"], "--plan", group["plan"],
               "--out", os.path.join(folder, "coverage.txt"), "--hits", os.path.join(folder, "cover_hits.txt")]
    if group.get("shared"):
        command += ["--shared", group["shared"]]
    return subprocess.run(command, cwd=ROOT).returncode == 0


if __name__ == "__main__":
    sys.exit(main())
