#!/usr/bin/env python3

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import subprocess
import sys
import threading
import time

SIMULATORS = ("poppy", "verilator")
FAIL_MARKERS = ("TEST FAILED", "Error", "ERROR", "Assertion")
PASS_MARKER = "TEST PASSED"
DEFAULT_DUT = "kntb_top"
TIMESCALE = "1ns/1ps"
# many small groups of generated C++, so no single compiler process holds up a build
OUTPUT_GROUPS = 32
# large functions split up, because one function of the top-level testbench took the
# compiler over a quarter of an hour, and with the split the whole build takes minutes
SPLIT_STATEMENTS = 5000


class Test:
    def __init__(self, name, top, filelist, seed, plusargs, origin):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.seed = seed
        self.plusargs = plusargs
        self.origin = origin


def read_testlist(path):
    tests = []
    problems = []
    names = set()
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            origin = f"{path}:{number}"
            if len(fields) < 4:
                problems.append(f"{origin}: expected <name> <top> <filelist> <seed> [plusargs]")
                continue
            name, top, filelist, seed = fields[:4]
            if not seed.isdigit() or int(seed) == 0:
                # verilator takes seed 0 as a request for a random seed
                problems.append(f"{origin}: seed must be a positive integer")
                continue
            if name in names:
                problems.append(f"{origin}: test {name} is listed twice")
                continue
            names.add(name)
            tests.append(Test(name, top, filelist, int(seed), fields[4:], origin))
    return tests, problems


def read_known_failures(path):
    known = {}
    problems = []
    if not os.path.exists(path):
        return known, problems
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                problems.append(f"{path}:{number}: a known failure needs a reason")
                continue
            known[fields[0]] = fields[1]
    return known, problems


def expand_filelist(path, seen=None):
    # source files and "// dut:" modules, following -f and -F
    seen = seen if seen is not None else set()
    sources = []
    duts = []
    if path in seen:
        return sources, duts
    seen.add(path)
    with open(path) as handle:
        words = []
        for raw in handle:
            stripped = raw.strip()
            match = re.match(r"//\s*dut:\s*(.*)", stripped)
            if match:
                duts.extend(match.group(1).split())
                continue
            words.extend(shlex.split(raw.split("//", 1)[0]))
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if word == "-F":
                nested = os.path.join(os.path.dirname(path), nested)
            nested_sources, nested_duts = expand_filelist(nested, seen)
            sources.extend(nested_sources)
            duts.extend(nested_duts)
            index += 2
            continue
        if not word.startswith(("-", "+")):
            sources.append(word)
        index += 1
    return sources, duts


def random_start_modules(test):
    sources, duts = expand_filelist(test.filelist)
    duts = duts or [DEFAULT_DUT]
    text = ""
    for source in sources:
        if os.path.exists(source):
            with open(source, errors="replace") as handle:
                text += handle.read()
    missing = [dut for dut in duts if not re.search(rf"^\s*module\s+{re.escape(dut)}\b", text, re.M)]
    return duts, missing


def source_bytes(test):
    sources, _ = expand_filelist(test.filelist)
    return sum(os.path.getsize(source) for source in sources if os.path.exists(source))


def judge(log_path, returncode):
    with open(log_path, errors="replace") as handle:
        lines = handle.read().splitlines()
    failures = [line for line in lines if any(marker in line for marker in FAIL_MARKERS)]
    if returncode != 0:
        return False, f"exit code {returncode}"
    if failures:
        return False, failures[0].strip()[:160]
    if not any(PASS_MARKER in line for line in lines):
        return False, f"no line '{PASS_MARKER}'"
    return True, ""


def run_logged(command, log_path, timeout):
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            completed = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, timeout=timeout)
            return completed.returncode
        except subprocess.TimeoutExpired:
            log.write(f"\nTEST FAILED: timeout after {timeout} s\n")
            return 124
        except OSError as error:
            log.write(f"\nTEST FAILED: cannot start {command[0]}: {error}\n")
            return 127


# processor slots shared by builds and runs, with builds served first
class Slots:
    def __init__(self, count):
        self.free = count
        self.builds_waiting = 0
        self.condition = threading.Condition()

    def acquire(self, count, build):
        with self.condition:
            if build:
                self.builds_waiting += 1
            while self.free < count or (not build and self.builds_waiting):
                self.condition.wait()
            if build:
                self.builds_waiting -= 1
            self.free -= count

    def release(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


class Runner:
    def __init__(self, options):
        self.options = options
        self.build = options.build
        self.build_locks = {}
        self.build_results = {}
        self.lock = threading.Lock()
        # each compiler process of a large testbench takes over a gigabyte, so at most two
        # testbenches compile at once, sharing the processors between them
        self.compile_slots = threading.Semaphore(2)
        self.compile_jobs = max(1, options.jobs // 2)
        # a build holds fewer slots than its compiler jobs, because its front end runs alone
        # for minutes, and runs take the rest, so the processors stay busy while it builds
        self.build_share = max(1, self.compile_jobs // 2)
        self.slots = Slots(max(1, options.jobs))

    def run_in_slot(self, command, log_path):
        self.slots.acquire(1, build=False)
        try:
            return run_logged(command, log_path, self.options.timeout)
        finally:
            self.slots.release(1)

    def poppy(self, test):
        log_path = os.path.join(self.build, "poppy", test.name + ".log")
        duts, _ = random_start_modules(test)
        command = ["poppy", "sim", "-f", test.filelist, "--top", test.top,
                   "--seed", str(test.seed), "--timescale", TIMESCALE,
                   f"--two-state=random:{test.seed}"]
        # the first failed assertion or $error ends the run, as in Verilator, so a fault that
        # fires a checker in every cycle does not run on into the time limit
        command += ["--stop-after-errors", "1"]
        for dut in duts:
            command += ["--two-state-module", dut]
        command += [f"+TEST={test.name}"] + test.plusargs
        returncode = self.run_in_slot(command, log_path)
        return judge(log_path, returncode) + (log_path,)

    def verilator_build(self, test):
        key = f"{test.top}:{test.filelist}:{self.options.coverage}"
        with self.lock:
            if key not in self.build_locks:
                self.build_locks[key] = threading.Lock()
            build_lock = self.build_locks[key]
        with build_lock:
            if key in self.build_results:
                return self.build_results[key]
            digest = hashlib.sha1(key.encode()).hexdigest()[:8]
            folder = os.path.join(self.build, "verilator", f"{test.top}-{digest}")
            os.makedirs(folder, exist_ok=True)
            # testbench code is linted elsewhere, so its warnings do not stop the build
            command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
                       "-Wno-lint", "-Wno-style", "--timescale", TIMESCALE,
                       "--x-assign", "unique", "--x-initial", "unique"]
            if self.options.coverage:
                # toggle and expression coverage are not judged and would slow every run
                command += ["--coverage-line", "--coverage-user", self.options.coverage_config]
            command += ["-f", test.filelist, "--top-module", test.top,
                        "-Mdir", folder, "-o", "simulation", "-j", str(self.compile_jobs),
                        "--output-groups", str(OUTPUT_GROUPS),
                        "--output-split-cfuncs", str(SPLIT_STATEMENTS)]
            log_path = os.path.join(folder, "build.log")
            with self.compile_slots:
                self.slots.acquire(self.build_share, build=True)
                try:
                    returncode = run_logged(command, log_path, self.options.timeout)
                finally:
                    self.slots.release(self.build_share)
            result = (returncode == 0, os.path.join(folder, "simulation"), log_path)
            self.build_results[key] = result
            return result

    def verilator(self, test):
        log_path = os.path.join(self.build, "verilator", test.name + ".log")
        built, binary, build_log = self.verilator_build(test)
        if not built:
            with open(log_path, "w") as log:
                log.write(f"TEST FAILED: verilator build failed, see {build_log}\n")
            return judge(log_path, 1) + (log_path,)
        command = [binary, f"+TEST={test.name}", f"+verilator+seed+{test.seed}",
                   "+verilator+rand+reset+2"]
        # a run that stops early writes no data, and a run without coverage writes none, so a file
        # left from an earlier build must not stand in for this one
        coverage_file = os.path.join(self.build, "coverage", test.name + ".dat")
        if os.path.exists(coverage_file):
            os.remove(coverage_file)
        if self.options.coverage:
            os.makedirs(os.path.dirname(coverage_file), exist_ok=True)
            command.append(f"+verilator+coverage+file+{coverage_file}")
        command += test.plusargs
        returncode = self.run_in_slot(command, log_path)
        return judge(log_path, returncode) + (log_path,)

    def missing_duts(self, test):
        return random_start_modules(test)[1]

    def run(self, simulator, test):
        start = time.monotonic()
        if not os.path.exists(test.filelist):
            log_path = os.path.join(self.build, simulator, test.name + ".log")
            with open(log_path, "w") as log:
                log.write(f"TEST FAILED: file list {test.filelist} does not exist\n")
            passed, reason = False, f"file list {test.filelist} does not exist"
        elif self.missing_duts(test):
            log_path = os.path.join(self.build, simulator, test.name + ".log")
            reason = (f"random start module {' '.join(self.missing_duts(test))} "
                      f"is not in {test.filelist}")
            with open(log_path, "w") as log:
                log.write(f"TEST FAILED: {reason}\n")
            passed = False
        else:
            passed, reason, log_path = getattr(self, simulator)(test)
        return simulator, test, passed, reason, log_path, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="run the test list in both simulators")
    parser.add_argument("--testlist", default="dv/tests/testlist.txt")
    parser.add_argument("--known-failures", default="dv/tests/known_failures.txt")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    parser.add_argument("--simulator", action="append", choices=SIMULATORS,
                        help="run in this simulator only (repeatable)")
    parser.add_argument("--only", action="append", help="run this test only (repeatable)")
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator with coverage and keep one .dat per test")
    parser.add_argument("--coverage-config", default="rtl/lint/coverage.vlt",
                        help="Verilator configuration with the coverage exclusions")
    options = parser.parse_args()

    tests, problems = read_testlist(options.testlist)
    known, known_problems = read_known_failures(options.known_failures)
    problems += known_problems
    if options.only:
        tests = [test for test in tests if test.name in options.only]
    simulators = options.simulator or list(SIMULATORS)
    for simulator in simulators:
        os.makedirs(os.path.join(options.build, simulator), exist_ok=True)

    runner = Runner(options)
    jobs = [(simulator, test) for test in tests for simulator in simulators]
    results = []
    # Every Verilator build starts at once, the largest source first, because the largest builds
    # end last, while the first simulator's runs use the processors that the builds leave. The
    # slots, not the threads, bound the load.
    builds = {}
    if "verilator" in simulators:
        for test in tests:
            if os.path.exists(test.filelist) and not runner.missing_duts(test):
                builds.setdefault((test.top, test.filelist), test)
    build_order = sorted(builds.values(), key=lambda test: -source_bytes(test))
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(jobs))) as pool:
        for test in build_order:
            build_pool.submit(runner.verilator_build, test)
        futures = [pool.submit(runner.run, simulator, test) for simulator, test in jobs]
        for future in concurrent.futures.as_completed(futures):
            simulator, test, passed, reason, log_path, seconds = future.result()
            results.append((simulator, test, passed))
            if passed:
                verdict = "XPASS" if test.name in known else "PASS"
            else:
                verdict = "XFAIL" if test.name in known else "FAIL"
            detail = f" ({reason})" if reason else ""
            print(f"{verdict:5} {simulator:9} {test.name} {seconds:.1f} s {log_path}{detail}",
                  flush=True)

    for problem in problems:
        print(f"FAIL  {problem}")
    passed_count = sum(1 for _, _, passed in results if passed)
    failed_count = len(results) - passed_count + len(problems)
    unexpected = [(simulator, test) for simulator, test, passed in results
                  if not passed and test.name not in known]
    expected = len(results) - passed_count - len(unexpected)
    for name in sorted(set(test.name for _, test, passed in results if passed) & set(known)):
        print(f"note: {name} is listed as a known failure but passed")
    if expected:
        print(f"{expected} of the failures are listed as known failures")
    if not results:
        print("no test ran")
    print(f"{passed_count} passed, {failed_count} failed")
    return 1 if unexpected or problems or not results else 0


if __name__ == "__main__":
    sys.exit(main())
