#!/usr/bin/env python3

import argparse
import concurrent.futures
import hashlib
import heapq
import itertools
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


# options of one testbench's Verilator build, from lines "// verilator: <options>" of its file list
def verilator_options(filelist):
    options = []
    with open(filelist) as handle:
        for raw in handle:
            match = re.match(r"\s*//\s*verilator:\s*(.*)", raw)
            if match:
                options.extend(shlex.split(match.group(1)))
    return options


def source_bytes(test):
    sources, _ = expand_filelist(test.filelist)
    return sum(os.path.getsize(source) for source in sources if os.path.exists(source))


# seconds of each Verilator run (test name) and build (testbench top), from an earlier run
def read_durations(path):
    durations = {}
    if not path or not os.path.exists(path):
        return durations
    with open(path) as handle:
        for raw in handle:
            fields = raw.split("#", 1)[0].split()
            if len(fields) == 2:
                try:
                    durations[fields[0]] = float(fields[1])
                except ValueError:
                    pass
    return durations


def write_durations(path, durations):
    with open(path, "w") as handle:
        for name in sorted(durations):
            handle.write(f"{name} {durations[name]:.0f}\n")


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


def run_logged(command, log_path, timeout, mode="w"):
    with open(log_path, mode) as log:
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


# Processor slots shared by builds and runs, given out in order of priority and then of
# request. A waiter that needs more slots than are free holds up the ones behind it.
class Slots:
    def __init__(self, count):
        self.free = count
        self.waiting = []
        self.order = itertools.count()
        self.condition = threading.Condition()

    def acquire(self, count, priority):
        with self.condition:
            entry = (-priority, next(self.order))
            heapq.heappush(self.waiting, entry)
            while self.free < count or self.waiting[0] != entry:
                self.condition.wait()
            heapq.heappop(self.waiting)
            self.free -= count
            self.condition.notify_all()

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
        # Every front end starts at once on one slot, because the longest of them (unit testbenches
        # among them) take longer than the whole top-level build.
        # Each compiler process of a large testbench takes over a gigabyte, so at most two
        # testbenches compile at once, sharing the processors between them.
        self.compile_slots = Slots(2)
        self.compile_jobs = max(1, options.jobs // 2)
        # a compile holds fewer slots than its jobs, and runs take the rest, so the processors stay
        # busy through the compile's serial stretches
        self.build_share = max(1, self.compile_jobs // 2)
        self.slots = Slots(max(1, options.jobs))
        self.durations = read_durations(getattr(options, "durations", None))
        # a test or testbench not measured yet goes first, as if it were the longest
        self.unknown_duration = max(self.durations.values(), default=0.0) + 1.0
        self.measured = {}
        # builds come ahead of every run
        self.build_priority = 1e9

    def expected(self, name):
        return self.durations.get(name, self.unknown_duration)

    def run_in_slot(self, command, log_path, priority):
        self.slots.acquire(1, priority)
        try:
            start = time.monotonic()
            returncode = run_logged(command, log_path, self.options.timeout)
            return returncode, time.monotonic() - start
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
        returncode, _ = self.run_in_slot(command, log_path, self.expected(test.name))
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
            command = ["verilator", "--main", "--exe", "--timing", "--assert", "-Wno-fatal",
                       "-Wno-lint", "-Wno-style", "--timescale", TIMESCALE,
                       "--x-assign", "unique", "--x-initial", "unique"]
            if self.options.coverage:
                # toggle and expression coverage are not judged and would slow every run
                command += ["--coverage-line", "--coverage-user", self.options.coverage_config]
            command += verilator_options(test.filelist)
            command += ["-f", test.filelist, "--top-module", test.top,
                        "-Mdir", folder, "-o", "simulation",
                        "--output-groups", str(OUTPUT_GROUPS),
                        "--output-split-cfuncs", str(SPLIT_STATEMENTS)]
            compile_command = ["make", "-C", folder, "-f", f"V{test.top}.mk",
                               "-j", str(self.compile_jobs)]
            log_path = os.path.join(folder, "build.log")
            priority = self.build_priority + self.expected(test.top)
            start = time.monotonic()
            self.slots.acquire(1, priority)
            try:
                returncode = run_logged(command, log_path, self.options.timeout)
            finally:
                self.slots.release(1)
            if returncode == 0:
                self.compile_slots.acquire(1, priority)
                self.slots.acquire(self.build_share, priority)
                try:
                    returncode = run_logged(compile_command, log_path, self.options.timeout,
                                            mode="a")
                finally:
                    self.slots.release(self.build_share)
                    self.compile_slots.release(1)
            if returncode == 0:
                with self.lock:
                    self.measured[test.top] = time.monotonic() - start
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
        returncode, seconds = self.run_in_slot(command, log_path, self.expected(test.name))
        with self.lock:
            self.measured[test.name] = seconds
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
    parser.add_argument("--durations", default="dv/tests/durations.txt",
                        help="seconds of each Verilator run and build, longest started first")
    parser.add_argument("--record-durations", action="store_true",
                        help="write the measured Verilator seconds into the durations file")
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
    # longest first, so that no long run starts late and ends the list alone
    tests_by_length = sorted(tests, key=lambda test: -runner.expected(test.name))
    jobs = [(simulator, test) for test in tests_by_length for simulator in simulators]
    results = []
    # Every Verilator build starts at once, the longest first, while the first simulator's runs
    # use the processors that the builds leave. The slots, not the threads, bound the load.
    builds = {}
    if "verilator" in simulators:
        for test in tests:
            if os.path.exists(test.filelist) and not runner.missing_duts(test):
                builds.setdefault((test.top, test.filelist), test)
    build_order = sorted(builds.values(),
                         key=lambda test: (-runner.expected(test.top), -source_bytes(test)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(builds))) as build_pool, \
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

    if options.record_durations and runner.measured:
        write_durations(options.durations, {**runner.durations, **runner.measured})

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
