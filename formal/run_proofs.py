#!/usr/bin/env python3

import argparse
import concurrent.futures
import glob
import os
import re
import signal
import subprocess
import sys
import time

DONE = re.compile(r"\bDONE \((\w+), rc=(\d+)\)")
ELAPSED = re.compile(r"summary: Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)")


class Proof:
    def __init__(self, sby_file, task):
        self.sby_file = sby_file
        self.task = task
        base = os.path.splitext(os.path.basename(sby_file))[0]
        self.name = f"{base}_{task}" if task else base


def list_proofs(folder):
    proofs = []
    for sby_file in sorted(glob.glob(os.path.join(folder, "*.sby"))):
        listing = subprocess.run(["sby", "--dumptasks", sby_file], capture_output=True, text=True)
        if listing.returncode != 0:
            raise SystemExit(f"{sby_file}: sby --dumptasks failed\n{listing.stderr}")
        tasks = listing.stdout.split()
        proofs += [Proof(sby_file, task) for task in tasks] if tasks else [Proof(sby_file, None)]
    return proofs


def read_durations(path):
    durations = {}
    if os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                fields = raw.split("#", 1)[0].split()
                if len(fields) == 2:
                    durations[fields[0]] = float(fields[1])
    return durations


# The result and time come from the proof's own log. Only PASS passes, so a proof that ends
# UNKNOWN, FAIL, ERROR or TIMEOUT, or that was stopped before sby printed its result, fails.
def read_log(log_path):
    status, seconds = None, None
    with open(log_path, errors="replace") as handle:
        for line in handle:
            match = DONE.search(line)
            if match:
                status = match.group(1)
            match = ELAPSED.search(line)
            if match:
                seconds = int(match.group(1))
    return status, seconds


def run(proof, build, wall_seconds):
    folder = os.path.join(build, proof.name)
    log_path = folder + ".log"
    command = ["sby", "-f", "-d", folder, os.path.basename(proof.sby_file)]
    if proof.task:
        command.append(proof.task)
    start = time.monotonic()
    with open(log_path, "w") as log:
        # a session of its own, so that a proof stopped at the wall budget takes its solvers with it
        process = subprocess.Popen(command, cwd=os.path.dirname(proof.sby_file), stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            process.wait(timeout=wall_seconds)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nstopped after {wall_seconds} s without a result\n")
    status, seconds = read_log(log_path)
    wall = time.monotonic() - start
    return proof, status or "NONE", seconds, wall, process.returncode, log_path


def main():
    parser = argparse.ArgumentParser(description="run every formal proof side by side")
    parser.add_argument("--folder", default="formal")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--wall-seconds", type=int, default=900)
    parser.add_argument("--durations", default="formal/durations.txt",
                        help="seconds of each proof in an earlier run, longest started first")
    options = parser.parse_args()

    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    proofs = list_proofs(options.folder)
    if not proofs:
        print(f"no proof in {options.folder}")
        return 1
    durations = read_durations(options.durations)
    longest = max(durations.values(), default=0.0) + 1.0
    proofs.sort(key=lambda proof: -durations.get(proof.name, longest))

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run, proof, build, options.wall_seconds) for proof in proofs]
        for future in concurrent.futures.as_completed(futures):
            proof, status, seconds, wall, returncode, log_path = future.result()
            passed = status == "PASS" and returncode == 0
            results.append((proof.name, status, seconds, wall, passed))
            shown = f"{seconds} s" if seconds is not None else f"no time in log, {wall:.0f} s wall"
            print(f"{'PASS' if passed else 'FAIL':4} {proof.name} {status} {shown} {log_path}",
                  flush=True)

    print()
    print(f"{'proof':32} {'result':8} {'seconds':>8}")
    for name, status, seconds, _, _ in sorted(results):
        print(f"{name:32} {status:8} {seconds if seconds is not None else '-':>8}")
    failed = [name for name, _, _, _, passed in results if not passed]
    print(f"{len(results) - len(failed)} of {len(results)} proofs passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
