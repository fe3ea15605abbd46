#!/usr/bin/env python3
"""Run the top-level tests in parallel against one reedsolo server."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))


def start_server(out):
    port_file = os.path.join(out, "rs_server.port")
    if os.path.exists(port_file):
        os.remove(port_file)
    log = open(os.path.join(out, "rs_server.log"), "w")
    # Start the server in its own process group, so that its decoder workers end with it
    server = subprocess.Popen([sys.executable, os.path.join(HERE, "bd_rs_server.py"), "--port-file", port_file],
                              stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
    for _ in range(100):
        if os.path.exists(port_file):
            with open(port_file) as f:
                return server, int(f.read())
        if server.poll() is not None:
            break
        time.sleep(0.1)
    stop_server(server)
    raise SystemExit("reedsolo server did not start, see %s" % log.name)


def stop_server(server):
    try:
        os.killpg(server.pid, signal.SIGTERM)
    except ProcessLookupError:
        pass
    server.wait()


def run_one(sim, out, name, port, seed, target, extra):
    log_path = os.path.join(out, name + ".log")

    # Give every run its own folder for the captures, because options can repeat a test name
    run_out = os.path.join(out, re.sub(r"[^A-Za-z0-9_]+", "_", name))
    os.makedirs(run_out, exist_ok=True)
    # Line-buffer the simulator output so that progress shows in the log while a test runs
    line_buffer = ["stdbuf", "-oL"] if shutil.which("stdbuf") else []
    args = line_buffer + [sim, "+verilator+rand+reset+2", "+verilator+seed+%d" % seed, "+test=" + name.split("@")[0],
            "+seed=%d" % seed, "+rs_port=%d" % port, "+out=" + run_out, "+target=" + target, "+test_options=" + name] + extra
    start = time.time()
    with open(log_path, "w") as log:
        rc = subprocess.call(args, stdout=log, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    text = open(log_path).read()
    summary = re.findall(r"^(\d+) passed, (\d+) failed", text, re.M)
    checks = summary[-1] if summary else ("0", "?")

    # Dissect the RX captures of both ports
    pcap_ok = True
    for side in ("a", "b"):
        pcap = os.path.join(run_out, "%s_%s.pcap" % (name.split("@")[0], side))
        expect = pcap + ".expect"
        if not os.path.exists(pcap) or not os.path.exists(expect):
            continue
        count = open(expect).read().strip()
        result = subprocess.run([sys.executable, os.path.join(HERE, "bd_pcap_check.py"), pcap] +
                                (["--frames", count] if count else []), capture_output=True, text=True)
        with open(log_path, "a") as log:
            log.write(result.stdout)
        pcap_ok = pcap_ok and result.returncode == 0
    ok = rc == 0 and pcap_ok and checks[1] == "0"
    return name, ok, rc, checks, pcap_ok, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--target", default="test-top")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    server, port = start_server(args.out)
    print("top: reedsolo server pid %d on port %d" % (server.pid, port), flush=True)
    start = time.time()
    results = []
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            jobs = []
            for name in args.tests:
                extra = []
                if "@" in name:
                    extra = ["+" + opt for opt in name.split("@")[1].split(",")]
                jobs.append(pool.submit(run_one, args.sim, args.out, name, port, args.seed, args.target, extra))
            for job in concurrent.futures.as_completed(jobs):
                name, ok, rc, checks, pcap_ok, seconds = job.result()
                results.append((name, ok))
                print("top: %-24s %s (%s checks passed, %s failed, pcap %s, exit %d) in %.0f s" %
                      (name, "PASS" if ok else "FAIL", checks[0], checks[1], "ok" if pcap_ok else "BAD", rc, seconds),
                      flush=True)
    finally:
        stop_server(server)
    passed = sum(1 for _, ok in results if ok)
    failed = len(results) - passed
    print("top: suite took %.0f s" % (time.time() - start))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
