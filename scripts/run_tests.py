#!/usr/bin/env python3
"""Run make targets in parallel and summarize against the known-issues list."""
import argparse
import os
import subprocess
import sys
import threading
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


def run(target, build, timeout, niceness):
    log = os.path.join(build, "logs", target + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    start = time.time()
    command = ["make", "--no-print-directory", target]
    if niceness:
        command = ["nice", "-n", str(niceness)] + command
    with open(log, "w") as out:
        try:
            code = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return code, time.time() - start, log


# Run the critical path at normal priority and let the rest fill the idle cores
class Scheduler:
    def __init__(self, args, known):
        self.args = args
        self.known = known
        self.build = os.environ.get("BUILD", "build")
        self.lock = threading.Condition()
        holds = dict(hold.split("=", 1) for hold in args.hold)
        self.holds = {prefix: needed for prefix, needed in holds.items() if needed in args.targets}
        self.done = {}
        self.queue = list(args.targets)
        self.running = {"critical": 0, "filler": 0}
        self.passed, self.failed, self.excused = [], [], []
        self.start = time.time()

    def pool(self, target):
        return "critical" if any(target.startswith(p) for p in self.args.critical) else "filler"

    # A hold names a target exactly, or a prefix ending in *
    def blocked(self, target):
        for name, needed in self.holds.items():
            match = target.startswith(name[:-1]) if name.endswith("*") else target == name
            if match and target != needed and needed not in self.done:
                return True
        return False

    # Take the first runnable target, critical ones ahead of the rest
    def take(self, pool):
        for target in self.queue:
            if self.pool(target) == pool and not self.blocked(target):
                self.queue.remove(target)
                return target
        return None

    def worker(self, pool):
        while True:
            with self.lock:
                target = self.take(pool)
                while target is None and self.queue:
                    self.lock.wait()
                    target = self.take(pool)
                if target is None:
                    return
                self.running[pool] += 1
                print(f"test: {target} started at {time.time() - self.start:.0f} s", flush=True)
            niceness = 0 if pool == "critical" else self.args.nice
            code, seconds, log = run(target, self.build, self.args.timeout, niceness)
            with self.lock:
                self.report(target, code, seconds, log)
                self.done[target] = code
                self.running[pool] -= 1
                self.lock.notify_all()

    def report(self, target, code, seconds, log):
        # Show the per-test summary lines of the target
        for line in open(log, errors="replace"):
            if any(key in line for key in ("PASS", "FAIL", "passed", "failed", "MEASURED", "KNOWN", "mutant ")):
                print(f"  {target}: {line.rstrip()}")
        if code == 0:
            self.passed.append(target)
            print(f"test: {target} passed in {seconds:.0f} s", flush=True)
        elif target in self.known:
            self.excused.append(target)
            print(f"test: {target} FAILED as a known issue ({self.known[target]}), log {log}", flush=True)
        else:
            self.failed.append(target)
            print(f"test: {target} FAILED (exit {code}) in {seconds:.0f} s, log {log}", flush=True)

    def run(self):
        jobs = self.args.jobs
        print(f"test: running {len(self.queue)} targets, {jobs} on the critical path and "
              f"{jobs} more at nice {self.args.nice}", flush=True)
        threads = [threading.Thread(target=self.worker, args=(pool,))
                   for pool in ("critical", "filler") for _ in range(jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        print(f"test: all targets done in {time.time() - self.start:.0f} s")
        print(f"{len(self.passed)} passed, {len(self.failed)} failed, {len(self.excused)} known issues")
        return 1 if self.failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="+")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--critical", action="append", default=[],
                        help="targets with this prefix run at normal priority")
    parser.add_argument("--nice", type=int, default=10, help="niceness of the other targets")
    parser.add_argument("--hold", action="append", default=[],
                        help="NAME=TARGET: start NAME (or every target that starts with NAME*) after TARGET")
    args = parser.parse_args()
    sys.exit(Scheduler(args, load_known()).run())


if __name__ == "__main__":
    main()
