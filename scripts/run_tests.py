#!/usr/bin/env python3
"""Run test targets in parallel and summarize against the known-issues list."""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

KNOWN = "dv/known_issues.txt"


def load_known():
    known = {}
    if not os.path.exists(KNOWN):
        return known
    for line in open(KNOWN):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def run(target, build, timeout):
    log = os.path.join(build, "logs", target + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    start = time.time()
    with open(log, "w") as out:
        try:
            proc = subprocess.run(["make", "--no-print-directory", target],
                                  stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return target, code, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="+")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1500)
    args = parser.parse_args()
    build = os.environ.get("BUILD", "build")
    known = load_known()
    passed, failed, excused = [], [], []
    print(f"test: running {len(args.targets)} targets, {args.jobs} at a time", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, t, build, args.timeout) for t in args.targets]
        for future in concurrent.futures.as_completed(futures):
            target, code, seconds, log = future.result()
            # Show the per-test summary lines of the target
            for line in open(log, errors="replace"):
                if any(key in line for key in ("PASS", "FAIL", "passed", "failed", "MEASURED", "KNOWN")):
                    print(f"  {target}: {line.rstrip()}")
            if code == 0:
                passed.append(target)
                print(f"test: {target} passed in {seconds:.0f} s", flush=True)
            elif target in known:
                excused.append(target)
                print(f"test: {target} FAILED as a known issue ({known[target]}), log {log}", flush=True)
            else:
                failed.append(target)
                print(f"test: {target} FAILED (exit {code}), log {log}", flush=True)
    print(f"{len(passed)} passed, {len(failed)} failed, {len(excused)} known issues")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
