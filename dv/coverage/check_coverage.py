#!/usr/bin/env python3

import argparse
import glob
import os
import re
import subprocess
import sys


def read_names(path, known=False):
    names = []
    if not os.path.exists(path):
        return names
    with open(path) as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].strip()
            if line:
                names.append(line.split()[0])
    return names


def read_points(path):
    # each point is a line C '<key>' <count>, the key a list of \x01 name \x02 value fields
    points = []
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = re.match(r"C '(.*)' (\d+)\s*$", raw)
            if not match:
                continue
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
    parser.add_argument("--out", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    options = parser.parse_args()

    problems = []
    os.makedirs(options.out, exist_ok=True)

    # one data file for every test expected to pass
    known = set(read_names(options.known_failures))
    tests = read_names(options.testlist)
    if not tests:
        problems.append(f"no test in {options.testlist}")
    files = []
    for name in tests:
        path = os.path.join(options.data, name + ".dat")
        if os.path.exists(path) and os.path.getsize(path) > 0:
            files.append(path)
        elif name not in known:
            problems.append(f"no coverage data for test {name} ({path})")
    if not files:
        print(f"coverage: FAIL, no data files in {options.data}; run the tests first")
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
    figures = {}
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
        figures[kind] = figure
        percent, hit, total = figure
        verdict = "ok" if percent >= options.goal else "below the goal"
        print(f"coverage: {kind} {percent:.1f}% ({hit}/{total}), goal {options.goal:.0f}%, {verdict}")
        if percent < options.goal:
            problems.append(f"{kind} coverage {percent:.1f}% is below {options.goal:.0f}%")

    # cover points of the test plan; ignore and illegal bins carry a bin_type
    try:
        points = read_points(merged)
    except OSError as error:
        problems.append(f"cannot read {merged}: {error}")
        points = []
    bins = {}
    for fields, count in points:
        if fields.get("t") == "covergroup" and "bin_type" not in fields:
            name = fields.get("h", "?")
            bins[name] = bins.get(name, 0) + count
    unhit = sorted(name for name, count in bins.items() if count == 0)
    if not bins:
        problems.append("no cover point bins in the data")
    else:
        print(f"coverage: cover points {len(bins) - len(unhit)}/{len(bins)} bins hit")
    with open(os.path.join(options.out, "bins.txt"), "w") as handle:
        for name in sorted(bins):
            handle.write(f"{bins[name]:10d} {name}\n")
    for name in unhit:
        problems.append(f"bin not hit: {name}")

    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
