#!/usr/bin/env python3
"""Run the fcor testbench cases against one reedsolo server and sum their results."""
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from bd_top_run import start_server, stop_server  # noqa: E402

CASES = [
    ("mix", "s100", ["+stim={b}/mix.txt", "+stamp_seed=21"]),
    ("alarm", "s100", ["+stim={b}/alarm.txt", "+deg_window=100", "+deg_set=100", "+deg_clr=20",
                       "+alarm_sets=1", "+alarm_clears=1"]),
    ("switch", "s100", ["+stim={b}/switch.txt", "+byp_on=300", "+byp_off=700", "+late_shift=1"]),
    ("chain-mix", "s100", ["+stim={b}/mix.txt", "+chain", "+late_shift=97"]),
    ("chain-switch", "s100", ["+stim={b}/switch.txt", "+byp_on=300", "+byp_off=700", "+chain"]),
    ("syms20-mix", "s20", ["+stim={b}/mix.txt", "+max_cw=120"]),
    ("syms20-switch", "s20", ["+stim={b}/switch.txt", "+max_cw=100", "+byp_on=900", "+byp_off=2200"]),
    ("syms20-chain", "s20", ["+stim={b}/mix.txt", "+max_cw=120", "+chain"]),
    ("relock", "s100", ["+stim={b}/relock.txt", "+cuts=12", "+late_shift=30"]),
    ("chain-relock", "s100", ["+stim={b}/relock.txt", "+cuts=12", "+chain"]),
    ("syms20-relock", "s20", ["+stim={b}/relock.txt", "+max_cw=120", "+cuts=5", "+chain"]),
    ("tail", "s100", ["+stim={b}/tail.txt", "+cuts=3"]),
    ("chain-tail", "s100", ["+stim={b}/tail.txt", "+cuts=3", "+chain"]),
    ("syms20-tail", "s20", ["+stim={b}/tail.txt", "+max_cw=60", "+cuts=3", "+chain"]),
    ("stamp-inphase", "stamp", ["+stim={b}/stamp.txt", "+lanes=inphase", "+first=3", "+seed=1"]),
    ("stamp-inphase-mid", "stamp", ["+stim={b}/stamp.txt", "+lanes=inphase", "+first=70", "+seed=2"]),
    ("stamp-own", "stamp", ["+stim={b}/stamp.txt", "+lanes=own", "+first=40", "+seed=3"]),
    ("stamp-skew", "stamp", ["+stim={b}/stamp.txt", "+lanes=inphase", "+skew=8", "+first=17", "+seed=4"]),
    ("stamp-own-skew", "stamp", ["+stim={b}/stamp.txt", "+lanes=own", "+skew=8", "+first=100", "+seed=5"]),
    ("stamp-phase", "stamp", ["+stim={b}/stamp.txt", "+lanes=phase", "+skew=6", "+first=9", "+seed=6"]),
]

# Testbench of each build
BINARIES = {"s100": "Vtb_fcor", "s20": "Vtb_fcor", "stamp": "Vtb_fcor_stamp"}

SHOWN = ("FAIL", "tb_fcor: mode", "tb_fcor: alarm", "tb_fcor: rs check", "tb_fcor_stamp: lanes",
         "tb_fcor_stamp: checked", "%Error", "%Warning")


def run_case(build, name, model, args):
    cmd = [f"{build}/{model}/{BINARIES[model]}"] + [a.format(b=build) for a in args]
    print(f"run_fcor: case {name}", flush=True)
    proc = subprocess.run(cmd, capture_output=True, text=True, timeout=600)
    out = proc.stdout + proc.stderr
    with open(os.path.join(build, f"{name}.log"), "w") as log:
        log.write(out)
    for line in out.splitlines():
        if line.startswith(SHOWN) or "Assertion" in line:
            print("  " + line)
    m = re.findall(r"^(\d+) passed, (\d+) failed", out, re.M)
    if not m:
        print(f"run_fcor: case {name} gave no result (exit {proc.returncode})")
        return 0, 1
    passed, failed = int(m[-1][0]), int(m[-1][1])
    if proc.returncode != 0 and failed == 0:
        failed = 1
    print(f"run_fcor: case {name}: {passed} passed, {failed} failed", flush=True)
    return passed, failed


def main():
    build = sys.argv[1]
    extra = sys.argv[2:]
    passed = failed = 0
    server, port = start_server(build)
    print(f"run_fcor: reedsolo server on port {port}", flush=True)
    try:
        for name, model, args in CASES:
            p, f = run_case(build, name, model, args + [f"+rs_port={port}"] + extra)
            passed += p
            failed += f
    finally:
        stop_server(server)
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
