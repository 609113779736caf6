#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"C '(.*)' (\d+)\s*$")


def read_listed(path, need_reason):
    # <name> [reason] a line, # starts a comment
    listed = {}
    problems = []
    if not os.path.exists(path):
        return listed, problems
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 1)
            if need_reason and len(fields) < 2:
                problems.append(f"{path}:{number}: {fields[0]} is listed without a reason")
                continue
            if fields[0] in listed:
                problems.append(f"{path}:{number}: {fields[0]} is listed twice")
                continue
            listed[fields[0]] = fields[1] if len(fields) > 1 else ""
    return listed, problems


def read_points(path):
    # a point is C '<key>' <count>, its key a list of \x01 name \x02 value fields; a testbench without
    # design or covergroups writes the header alone
    points = []
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].strip() != HEADER:
        raise ValueError(f"{path} does not start with '{HEADER}'")
    for number, raw in enumerate(lines[1:], 2):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = POINT.match(raw)
        if not match:
            raise ValueError(f"{path}:{number} is not a coverage point")
        fields = {}
        for part in match.group(1).split("\x01"):
            if "\x02" in part:
                name, value = part.split("\x02", 1)
                fields[name] = value
        points.append((fields, int(match.group(2))))
    return points


def summary(report, kind):
    with open(report) as handle:
        for line in handle:
            match = re.match(rf"\s*{kind}\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\)", line)
            if match:
                return float(match.group(1)), int(match.group(2)), int(match.group(3))
    return None


def main():
    parser = argparse.ArgumentParser(description="merge the per-test coverage data and judge it")
    parser.add_argument("--data", required=True, help="folder with one .dat per test")
    parser.add_argument("--testlist", required=True)
    parser.add_argument("--known-failures", required=True)
    parser.add_argument("--known-misses", required=True, help="bins that may stay unhit, each with its reason")
    parser.add_argument("--out", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    options = parser.parse_args()

    problems = []
    notes = []
    os.makedirs(options.out, exist_ok=True)

    known, listed_problems = read_listed(options.known_failures, need_reason=True)
    problems += listed_problems
    misses, listed_problems = read_listed(options.known_misses, need_reason=True)
    problems += listed_problems
    if not os.path.exists(options.known_misses):
        problems.append(f"{options.known_misses} does not exist")

    # one data file for every test expected to pass, and the file of a known failure when it wrote one
    tests, _ = read_listed(options.testlist, need_reason=False)
    if not tests:
        problems.append(f"no test in {options.testlist}")
    files = []
    for name in tests:
        path = os.path.join(options.data, name + ".dat")
        if not os.path.exists(path):
            if name in known:
                notes.append(f"known failure {name} left no data")
            else:
                problems.append(f"no coverage data for test {name} ({path})")
            continue
        try:
            read_points(path)
        except (OSError, ValueError) as error:
            problems.append(f"cannot read the data of test {name}: {error}")
            continue
        files.append(path)
        if name in known:
            notes.append(f"known failure {name} contributes its data")
    if not files:
        for problem in problems:
            print(f"coverage: {problem}")
        print(f"coverage: FAIL, no readable data file in {options.data}; run make test COVERAGE=1 first")
        return 1

    # merge
    merged = os.path.join(options.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout)
        print("coverage: FAIL, the data files could not be merged")
        return 1

    # line and branch figures
    for kind in ("line", "branch"):
        report = os.path.join(options.out, kind + ".txt")
        with open(report, "w") as handle:
            result = subprocess.run(["verilator_coverage", "--filter-type", kind, "--annotate",
                                     os.path.join(options.out, kind), merged],
                                    stdout=handle, stderr=subprocess.STDOUT)
        figure = summary(report, kind) if result.returncode == 0 else None
        if figure is None or figure[2] == 0:
            problems.append(f"no {kind} summary in {report}")
            continue
        percent, hit, total = figure
        verdict = "ok" if percent >= options.goal else "below the goal"
        print(f"coverage: {kind} {percent:.1f}% ({hit}/{total}), goal {options.goal:.0f}%, {verdict}")
        if percent < options.goal:
            problems.append(f"{kind} coverage {percent:.1f}% is below {options.goal:.0f}%")

    # cover points of the test plan, summed over the tests; ignore and illegal bins carry a bin_type
    try:
        merged_points = read_points(merged)
    except (OSError, ValueError) as error:
        problems.append(f"cannot read {merged}: {error}")
        merged_points = []
    bins = {}
    for fields, count in merged_points:
        if fields.get("t") == "covergroup" and "bin_type" not in fields:
            name = fields.get("h", "?")
            bins[name] = bins.get(name, 0) + count
    with open(os.path.join(options.out, "bins.txt"), "w") as handle:
        for name in sorted(bins):
            handle.write(f"{bins[name]:10d} {name}\n")
    unhit = sorted(name for name, count in bins.items() if count == 0)
    if not bins:
        problems.append("no cover point bins in the data")
    else:
        print(f"coverage: cover points {len(bins) - len(unhit)}/{len(bins)} bins hit")
    for name in unhit:
        if name in misses:
            print(f"coverage: known miss {name} ({misses[name]})")
        else:
            problems.append(f"bin not hit: {name}")
    for name in sorted(misses):
        if name not in bins:
            problems.append(f"known miss {name} names no bin of the data")
        elif bins[name] > 0:
            notes.append(f"{name} is listed as a known miss but was hit {bins[name]} times")

    for note in notes:
        print(f"coverage: note: {note}")
    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
