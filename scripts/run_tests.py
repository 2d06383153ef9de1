#!/usr/bin/env python3
# ============================================================================
# run_tests.py: build and run unit and top-level tests in Verilator
# ============================================================================
"""Unit tests are the folders dv/unit/<name>/ with a sim.f and top module
tb_<name>. An optional `defines` file adds +define+ lines to the build, and an
optional `variants` file adds further builds, one per line as
`<suffix> <arguments...>`, named <name>_<suffix>. A variant whose suffix is
`full` is built at full size without the `defines` file and runs only with
--full, like the full-size top-level tests.

Top-level tests are the lines `<name> <config> <plusargs...>` of
dv/tests/top_tests.txt. dv/top/tb_acl_top.sv is built once per config from
dv/top/sim.f.

Tests start longest first by the run times in dv/tests/test_times.txt, a
copy of the file that every run writes to its build folder.

Every build but the full-size ones is compiled with line, branch and
cover-property coverage, and every test writes coverage.dat in its own folder
for make coverage. Full-size builds leave coverage out, because their tests
are bound by simulating the array.

With --netlist, the top-level tests of one config are built on a
synthesized netlist of that config instead of the RTL, from dv/netlist/sim.f,
and the unit tests are left out.

Tests named in dv/tests/known_issues.txt (`<name> <reason>`) still run. A
failure there is reported as KNOWN-FAIL and a pass as UNEXPECTED-PASS, and
neither fails the run.
"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import subprocess
import sys
import threading
import time
import zlib

UNIT_DIR = "dv/unit"
TOP_DIR = "dv/top"
TOP_BENCH = "tb_acl_top"
TOP_TESTS = "dv/tests/top_tests.txt"
KNOWN_ISSUES = "dv/tests/known_issues.txt"
TEST_TIMES = "dv/tests/test_times.txt"
CASES_DIR = "dv/tests/cases"
BUILD_ROOT = os.environ.get("DW_BUILD_ROOT", "build/sim")
BUILD_JOBS = 1
TOP_BUILD_JOBS = 1
SIM_THREADS = 1

CONFIG_DEFINES = {
    "full": [],
    "small": ["+define+DW_ACL_CFG_SMALL"],
    "proof": ["+define+DW_ACL_CFG_PROOF"],
}

# Verilator's gate and DFG passes pull each stage's neighbours into its code,
# which then exists once per stage instance (768 copies at full size, about
# 400 MB of C++). Without them one copy of the stage code serves every row,
# and the small build's C++ shrinks from 63 MB to 38 MB. The full build also
# keeps the stage out of its row (dv/top/full.vlt), because inlined, each row
# held 48 copies of it. Verilation then took 11.8 GB for 413 MB of C++, and
# with the stage kept apart 3.2 GB for 293 MB.
CONFIG_OPTIONS = {
    "full": ["-fno-dfg", "-fno-gate", "dv/top/full.vlt"],
    "small": ["-fno-dfg", "-fno-gate"],
}

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
]

# The top-level build verilates first and compiles after, with no grouping
# of the generated files
VERILATOR_TOP = ["verilator", "--cc", "--exe", "--main"] + VERILATOR[2:]
LONG_FUNCTION_LINES = 1000
LONG_FUNCTION_OPT = "-O0"

# Line and branch coverage of the RTL and the cover properties of the
# checkers. The control file turns line coverage off for the testbench and
# must come before the sources.
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
COVERAGE_FILE = "coverage.dat"

# Unit tests run for seconds, so their C++ is compiled without optimization,
# which halves the build time
UNIT_OPTIONS = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]

SKIPPED_FULL = "full-size top-level test, run by make test-full"
SKIPPED_FULL_UNIT = "full-size unit test, run by make test-full"
FULL_VARIANT = "full"

NETLIST_SIM = "dv/netlist/sim.f"
NETLIST = None
NETLIST_CONFIG = None

# The cell models' specify blocks are ignored, and only they carry a
# timescale. The proof netlist is flattened into about 120 MB of C++, so
# DFG is left out to save memory in Verilator and the C++ is compiled
# without optimization, which a test of a few thousand cycles can afford.
NETLIST_OPTIONS = ["-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD", "-fno-dfg"]
NETLIST_MAKE = ["OPT_FAST=-O0", "OPT_SLOW=-O0"]

FAILURE_TEXT = re.compile(r"TEST FAILED|%Error|%Fatal|Assertion failed")


class Build:
    def __init__(self, name, config, top, arguments):
        self.name = name
        self.config = config
        self.top = top
        self.arguments = arguments
        self.directory = os.path.join(BUILD_ROOT, config, name)
        self.binary = os.path.join(self.directory, "sim")
        self.log = os.path.join(self.directory, "build.log")
        self.lock = threading.Lock()
        self.done = False
        self.error = None

    def run(self, timeout):
        with self.lock:
            if not self.done:
                self.error = self._compile(timeout)
                self.done = True
        return self.error

    def coverage(self):
        return [] if self.config == "full" or NETLIST else COVERAGE_OPTIONS

    def threads(self):
        if self.config == "full" and self.top == TOP_BENCH and SIM_THREADS > 1:
            return ["--threads", str(SIM_THREADS)]
        return []

    def _compile(self, timeout):
        os.makedirs(self.directory, exist_ok=True)
        if self.top == TOP_BENCH:
            return self._compile_top(timeout)
        command = (VERILATOR + self.coverage() +
                   ["-j", str(BUILD_JOBS), "--top-module", self.top, "-Mdir", self.directory,
                    "-o", "sim"] + self.arguments)
        with open(self.log, "w") as log:
            return self._step(command, log, timeout) or self._check_binary()

    def _compile_top(self, timeout):
        # The testbench's tasks are all inlined into a few coroutines of tens
        # of thousands of lines, and the compiler spends most of the build on
        # them. Those files are compiled without optimization, the rest as
        # usual, each file on its own so that the jobs share the work.
        deadline = time.time() + timeout
        command = (VERILATOR_TOP + self.coverage() + self.threads() +
                   ["--top-module", self.top, "-Mdir", self.directory, "-o", "sim"] +
                   self.arguments)
        with open(self.log, "w") as log:
            error = self._step(command, log, timeout)
            if error:
                return error
            slow_files = long_function_files(self.directory)
            with open(os.path.join(self.directory, "long_functions.mk"), "w") as extra:
                for name in slow_files:
                    extra.write(f"{name[:-4]}.o: OPT_FAST = {LONG_FUNCTION_OPT}\n")
                    extra.write(f"{name[:-4]}.o: VK_PCH_I_FAST =\n")
            log.write(f"compiled with {LONG_FUNCTION_OPT}: {' '.join(slow_files) or 'none'}\n")
            command = ["make", "-C", self.directory, "-j", str(TOP_BUILD_JOBS), "-f",
                       f"V{self.top}.mk", "-f", "long_functions.mk", "sim"]
            if NETLIST:
                command += NETLIST_MAKE
            error = self._step(command, log, max(1, deadline - time.time()))
            return error or self._check_binary()

    def _step(self, command, log, timeout):
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"build timed out after {timeout:.0f} s"
        except OSError as error:
            return f"build could not start: {error}"
        if result.returncode != 0:
            return f"build failed (log: {self.log})"
        return None

    def _check_binary(self):
        if not os.path.isfile(self.binary):
            return f"build failed, no binary (log: {self.log})"
        return None


def long_function_files(directory):
    """Generated C++ files that hold long testbench coroutines and no long
    function of the design."""
    found = []
    for name in sorted(os.listdir(directory)):
        if not name.endswith(".cpp") or "__Slow" in name:
            continue
        longest = {True: 0, False: 0}
        header = None
        with open(os.path.join(directory, name)) as handle:
            for number, line in enumerate(handle):
                if line.endswith("{\n") and line[:1].isalpha():
                    header, start = line, number
                elif line.startswith("}") and header is not None:
                    coroutine = header.startswith("VlCoroutine")
                    longest[coroutine] = max(longest[coroutine], number - start)
                    header = None
        if longest[True] > LONG_FUNCTION_LINES and longest[False] <= LONG_FUNCTION_LINES:
            found.append(name)
    return found


class Test:
    def __init__(self, name, build, plusargs, problem=None):
        self.name = name
        self.build = build
        self.plusargs = plusargs
        self.problem = problem
        self.skipped = None
        self.passed = False
        self.reason = ""
        self.seconds = 0.0
        self.run_seconds = None
        self.log = None


def read_lines(path):
    lines = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].strip()
            if line:
                lines.append(line)
    return lines


def config_of(defines):
    for config, config_defines in CONFIG_DEFINES.items():
        if config_defines and config_defines[0] in defines:
            return config
    return "full"


def unit_tests(with_full):
    tests = []
    for name in sorted(os.listdir(UNIT_DIR)):
        folder = os.path.join(UNIT_DIR, name)
        if not os.path.isdir(folder):
            continue
        sim_file = os.path.join(folder, "sim.f")
        bench = os.path.join(folder, f"tb_{name}.sv")
        if not os.path.isfile(sim_file):
            # A folder of shared testbench code has neither file
            if os.path.isfile(bench):
                tests.append(Test(name, None, [], problem=f"{folder} has tb_{name}.sv but no sim.f"))
            continue

        defines = []
        defines_file = os.path.join(folder, "defines")
        if os.path.isfile(defines_file):
            defines = read_lines(defines_file)
        config = config_of(defines)
        base = ["-f", sim_file] + defines + UNIT_OPTIONS
        top = f"tb_{name}"
        tests.append(Test(name, Build(name, config, top, base), []))

        variants_file = os.path.join(folder, "variants")
        if os.path.isfile(variants_file):
            for line in read_lines(variants_file):
                suffix, *arguments = line.split()
                variant = f"{name}_{suffix}"
                if suffix == FULL_VARIANT:
                    # Optimized, because its run is bound by the full-size tables
                    test = Test(variant, Build(variant, "full", top, ["-f", sim_file] + arguments),
                                [])
                    if not with_full:
                        test.build = None
                        test.skipped = SKIPPED_FULL_UNIT
                    tests.append(test)
                    continue
                variant_config = config_of(defines + arguments)
                tests.append(Test(variant, Build(variant, variant_config, top, base + arguments),
                                  []))
    return tests


def top_tests(with_full):
    problems = []
    bench = os.path.join(TOP_DIR, f"{TOP_BENCH}.sv")
    sim_file = os.path.join(TOP_DIR, "sim.f")
    for path in (bench, sim_file, TOP_TESTS):
        if not os.path.isfile(path):
            problems.append(f"{path} is missing")
    if problems:
        return [Test("top_level", None, [], problem="; ".join(problems))]

    lines = read_lines(TOP_TESTS)
    if not lines:
        return [Test("top_level", None, [], problem=f"{TOP_TESTS} lists no test")]

    builds = {}
    tests = []
    for line in lines:
        name, *rest = line.split()
        if not rest or rest[0] not in CONFIG_DEFINES:
            tests.append(Test(name, None, [], problem=f"bad line in {TOP_TESTS}: {line}"))
            continue
        config, plusargs = rest[0], rest[1:]
        if config == "full" and not with_full:
            skipped = Test(name, None, [])
            skipped.skipped = SKIPPED_FULL
            tests.append(skipped)
            continue
        if NETLIST and config != NETLIST_CONFIG:
            skipped = Test(name, None, [])
            skipped.skipped = f"{config} build, the netlist is of the {NETLIST_CONFIG} build"
            tests.append(skipped)
            continue
        if config not in builds and NETLIST:
            arguments = (["-f", NETLIST_SIM, NETLIST] + CONFIG_DEFINES[config] + NETLIST_OPTIONS)
            builds[config] = Build(TOP_BENCH, config, TOP_BENCH, arguments)
        if config not in builds:
            arguments = (["-f", sim_file] + CONFIG_DEFINES[config] +
                         CONFIG_OPTIONS.get(config, []))
            builds[config] = Build(TOP_BENCH, config, TOP_BENCH, arguments)
        tests.append(Test(name, builds[config], plusargs))
    return tests


def known_issues():
    issues = {}
    if os.path.isfile(KNOWN_ISSUES):
        for line in read_lines(KNOWN_ISSUES):
            name, _, reason = line.partition(" ")
            issues[name] = reason.strip() or "no reason given"
    return issues


def read_times(path):
    times = {}
    if os.path.isfile(path):
        for line in read_lines(path):
            name, _, seconds = line.partition(" ")
            try:
                times[name] = float(seconds)
            except ValueError:
                pass
    return times


def write_times(path, times):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("# Run seconds per test, written by scripts/run_tests.py. A copy in\n")
        handle.write(f"# {TEST_TIMES} makes later runs start the longest tests first.\n")
        for name in sorted(times):
            handle.write(f"{name} {times[name]:.0f}\n")


def run_test(test, build_timeout, run_timeout):
    start = time.time()
    try:
        if test.skipped:
            return test
        if test.problem:
            test.reason = test.problem
            return test
        error = test.build.run(build_timeout)
        if error:
            test.reason = error
            return test

        directory = os.path.join(BUILD_ROOT, test.build.config, test.name)
        os.makedirs(directory, exist_ok=True)
        test.log = os.path.join(directory, "run.log")
        coverage = os.path.join(directory, COVERAGE_FILE)
        if os.path.exists(coverage):
            os.remove(coverage)
        arguments = list(test.plusargs)
        if not any(argument.startswith("+verilator+seed+") for argument in arguments):
            seed = zlib.crc32(test.name.encode()) % 1000000 + 1
            arguments.insert(0, f"+verilator+seed+{seed}")
        arguments.insert(0, "+verilator+rand+reset+2")
        arguments.append("+verilator+coverage+file+" + COVERAGE_FILE)
        if test.build.top == TOP_BENCH:
            arguments.append("+cases=" + os.path.abspath(CASES_DIR))
        command = [os.path.abspath(test.build.binary)] + arguments
        run_start = time.time()
        try:
            with open(test.log, "w") as log:
                log.write(" ".join(command) + "\n")
                log.flush()
                result = subprocess.run(command, cwd=directory, stdout=log,
                                        stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                        timeout=run_timeout)
        except subprocess.TimeoutExpired:
            test.reason = f"timed out after {run_timeout} s (log: {test.log})"
            return test

        test.run_seconds = time.time() - run_start
        with open(test.log, errors="replace") as log:
            text = log.read()
        if result.returncode != 0:
            test.reason = f"exit code {result.returncode} (log: {test.log})"
        elif FAILURE_TEXT.search(text):
            test.reason = f"failure reported (log: {test.log})"
        elif "TEST PASSED" not in text:
            test.reason = f"no TEST PASSED line (log: {test.log})"
        else:
            test.passed = True
        return test
    finally:
        test.seconds = time.time() - start


def log_tail(path, lines=12):
    if not path or not os.path.isfile(path):
        return []
    with open(path, errors="replace") as handle:
        text = handle.read().splitlines()
    flagged = [line for line in text if FAILURE_TEXT.search(line)]
    return (flagged or text)[-lines:]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--filter", action="append",
                        help="glob on test names, repeated to run the tests of any")
    parser.add_argument("--unit-only", action="store_true")
    parser.add_argument("--full", action="store_true",
                        help="also run the full-size top-level tests")
    parser.add_argument("--netlist", help="top-level tests on this netlist instead of the RTL")
    parser.add_argument("--netlist-config", default="proof", choices=sorted(CONFIG_DEFINES),
                        help="config the netlist was synthesized from")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--run-timeout", type=int, default=1200)
    parser.add_argument("--build-jobs", type=int, default=1,
                        help="compiler jobs within one unit build")
    parser.add_argument("--top-build-jobs", type=int, default=0,
                        help="compiler jobs within one top-level build (default: --jobs)")
    parser.add_argument("--threads", type=int, default=1,
                        help="simulation threads of the full-size top-level build")
    options = parser.parse_args()
    patterns = options.filter or ["*"]
    global BUILD_JOBS, TOP_BUILD_JOBS, NETLIST, NETLIST_CONFIG, BUILD_ROOT, SIM_THREADS
    BUILD_JOBS = options.build_jobs
    SIM_THREADS = options.threads
    TOP_BUILD_JOBS = options.top_build_jobs or max(options.jobs, options.build_jobs)
    if options.netlist:
        NETLIST = os.path.abspath(options.netlist)
        NETLIST_CONFIG = options.netlist_config
        BUILD_ROOT = os.environ.get("DW_BUILD_ROOT", "build/netlist/sim")
        if not os.path.isfile(NETLIST):
            print(f"no netlist at {NETLIST}")
            print("tests: 0 passed, 1 failed")
            return 1
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

    tests = [] if NETLIST else unit_tests(options.full)
    if not options.unit_only:
        tests += top_tests(options.full)
    tests = [test for test in tests
             if any(fnmatch.fnmatch(test.name, pattern) for pattern in patterns)]
    issues = known_issues()

    # Top-level builds are the longest, so the first test of each build goes
    # first and the rest last, where they cannot hold workers on a build lock
    # while unit tests wait.
    first, later, seen = [], [], set()
    for test in tests:
        if test.build and test.build.top == TOP_BENCH:
            (later if test.build in seen else first).append(test)
            seen.add(test.build)
    first.sort(key=lambda test: ["full", "small", "proof"].index(test.build.config))
    rest = [test for test in tests if test not in first and test not in later]
    times = read_times(TEST_TIMES)
    unknown = max(times.values(), default=0) + 1
    rest.sort(key=lambda test: -times.get(test.name, unknown))
    later.sort(key=lambda test: -times.get(test.name, unknown))
    tests = first + rest + later
    if not tests:
        print(f"no test matches {' '.join(patterns)}")
        print("tests: 0 passed, 1 failed")
        return 1

    print(f"running {len(tests)} tests, {options.jobs} at a time")
    sys.stdout.flush()
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_test, test, options.build_timeout, options.run_timeout)
                   for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test = future.result()
            known = issues.get(test.name)
            if test.skipped:
                print(f"SKIP        {test.name}: {test.skipped}")
            elif test.passed and known:
                print(f"UNEXPECTED-PASS  {test.name}  ({test.seconds:.0f} s): "
                      f"listed as known issue '{known}'; remove it from {KNOWN_ISSUES}")
            elif test.passed:
                print(f"PASS        {test.name}  ({test.seconds:.0f} s)")
            elif known:
                print(f"KNOWN-FAIL  {test.name}  ({test.seconds:.0f} s): {known}; {test.reason}")
            else:
                print(f"FAIL        {test.name}  ({test.seconds:.0f} s): {test.reason}")
                for line in log_tail(test.log):
                    print(f"            | {line}")
            sys.stdout.flush()

    for test in tests:
        if test.run_seconds is not None:
            times[test.name] = test.run_seconds
    write_times(os.path.join(BUILD_ROOT, "test_times.txt"), times)

    names = {test.name for test in tests}
    for name in sorted(issues):
        if name not in names and patterns == ["*"]:
            print(f"note: known issue {name} names no test")

    skipped = sum(bool(test.skipped) for test in tests)
    tests = [test for test in tests if not test.skipped]
    passed = sum(test.passed for test in tests)
    unexpected = sum(test.passed and test.name in issues for test in tests)
    known_failed = sum(not test.passed and test.name in issues for test in tests)
    failed = len(tests) - passed
    if unexpected:
        print(f"*** {unexpected} known issue(s) passed unexpectedly ***")
    print(f"known issues: {known_failed} failed as listed, {unexpected} passed")
    print(f"tests: {passed} passed, {failed} failed, {skipped} skipped")
    return 1 if failed - known_failed else 0


if __name__ == "__main__":
    sys.exit(main())
