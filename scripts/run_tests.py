#!/usr/bin/env python3
"""Run make targets in parallel and summarize against the known-issues list."""
import argparse
import ctypes
import os
import signal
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


# Groups of the processor time summary, first match wins
GROUPS = [("mutant-", "mutant rows"), ("top-sim", "the two-port testbench build"),
          ("test-top", "top-level tests"), ("test-", "unit tests"), ("formal-", "proofs")]


def group(target):
    return next((name for prefix, name in GROUPS if target.startswith(prefix)), target)


# Run a command and reap every process that it leaves without a parent, such as the workers of a
# server that is stopped with its process group, so that their processor time is counted too
def reap(command):
    PR_SET_CHILD_SUBREAPER = 36
    ctypes.CDLL(None, use_errno=True).prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0)
    child = subprocess.Popen(command, start_new_session=True)

    def stop(signum, frame):
        try:
            os.killpg(child.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    signal.signal(signal.SIGTERM, stop)
    code = child.wait()
    # End whatever is left, then collect it
    me = os.getpid()
    while True:
        try:
            with open(f"/proc/{me}/task/{me}/children") as children:
                for pid in children.read().split():
                    os.kill(int(pid), signal.SIGKILL)
            os.wait()
        except ChildProcessError:
            break
        except ProcessLookupError:
            continue
    return code if code >= 0 else 1


# Reap the target ourselves to read the processor time of its whole process tree
def run(target, build, timeout, niceness):
    log = os.path.join(build, "logs", target + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    start = time.time()
    command = [sys.executable, os.path.abspath(__file__), "--reap", "make", "--no-print-directory", target]
    if niceness:
        command = ["nice", "-n", str(niceness)] + command
    with open(log, "w") as out:
        proc = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.time() - start > timeout:
                proc.terminate()
                pid, status, usage = os.wait4(proc.pid, 0)
                code = "timeout"
                break
            time.sleep(0.5)
        proc.returncode = code if code != "timeout" else -1
    return code, time.time() - start, usage.ru_utime + usage.ru_stime, log


# Run the critical path at normal priority and let the rest fill the idle cores
class Scheduler:
    def __init__(self, args, known):
        self.args = args
        self.known = known
        self.build = os.environ.get("BUILD", "build")
        self.lock = threading.Condition()
        holds = dict(hold.split("=", 1) for hold in args.hold)
        self.holds = {prefix: needed for prefix, needed in holds.items()
                      if needed in args.targets or needed.endswith("*")}
        self.done = {}
        self.queue = list(args.targets)
        self.running = {"critical": 0, "filler": 0}
        self.passed, self.failed, self.excused = [], [], []
        self.times = []
        self.start = time.time()

    def pool(self, target):
        return "critical" if any(target.startswith(p) for p in self.args.critical) else "filler"

    # A hold names targets exactly, or by a prefix ending in *
    def matches(self, target, name):
        return target.startswith(name[:-1]) if name.endswith("*") else target == name

    def blocked(self, target):
        for name, needed in self.holds.items():
            if not self.matches(target, name) or self.matches(target, needed):
                continue
            if any(self.matches(other, needed) and other not in self.done for other in self.args.targets):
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
            code, seconds, cpu, log = run(target, self.build, self.args.timeout, niceness)
            with self.lock:
                self.times.append((target, seconds, cpu))
                self.report(target, code, seconds, cpu, log)
                self.done[target] = code
                self.running[pool] -= 1
                self.lock.notify_all()

    def report(self, target, code, seconds, cpu, log):
        # Show the per-test summary lines of the target
        for line in open(log, errors="replace"):
            if any(key in line for key in ("PASS", "FAIL", "passed", "failed", "MEASURED", "KNOWN", "mutant ")):
                print(f"  {target}: {line.rstrip()}")
        if code == 0:
            self.passed.append(target)
            print(f"test: {target} passed in {seconds:.0f} s, {cpu:.0f} s of processor time", flush=True)
        elif target in self.known:
            self.excused.append(target)
            print(f"test: {target} FAILED as a known issue ({self.known[target]}) in {seconds:.0f} s, "
                  f"{cpu:.0f} s of processor time, log {log}", flush=True)
        else:
            self.failed.append(target)
            print(f"test: {target} FAILED (exit {code}) in {seconds:.0f} s, {cpu:.0f} s of processor time, "
                  f"log {log}", flush=True)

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
        # Keep the times, which size CI on machines with fewer cores
        with open(os.path.join(self.build, "logs", "times.txt"), "w") as out:
            out.write("target wall_s cpu_s\n")
            for target, seconds, cpu in sorted(self.times, key=lambda t: -t[2]):
                out.write(f"{target} {seconds:.0f} {cpu:.0f}\n")
        print(f"test: {sum(t[2] for t in self.times):.0f} s of processor time in all, "
              f"times in {self.build}/logs/times.txt")
        groups = {}
        for target, seconds, cpu in self.times:
            groups[group(target)] = groups.get(group(target), 0) + cpu
        for name, cpu in sorted(groups.items(), key=lambda g: -g[1]):
            print(f"test: {cpu:.0f} s of processor time in {name}")
        print(f"{len(self.passed)} passed, {len(self.failed)} failed, {len(self.excused)} known issues")
        return 1 if self.failed else 0


def main():
    if sys.argv[1:2] == ["--reap"]:
        sys.exit(reap(sys.argv[2:]))
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="+")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--critical", action="append", default=[],
                        help="targets with this prefix run at normal priority")
    parser.add_argument("--nice", type=int, default=10, help="niceness of the other targets")
    parser.add_argument("--hold", action="append", default=[],
                        help="NAME=TARGET: start NAME after TARGET; either may be a prefix ending in *")
    args = parser.parse_args()
    sys.exit(Scheduler(args, load_known()).run())


if __name__ == "__main__":
    main()
