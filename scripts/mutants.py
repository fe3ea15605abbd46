#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/mutants.tsv."""
import argparse
import concurrent.futures
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants/mutants.tsv"
HEADER = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL\n"
          "# and run against the named test, which must fail. Never applied to the product.\n")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "joined", "result"]
UNITS = ["fenc", "fsyn", "fkes", "fcor", "lane", "pcs", "cdc", "mtx", "mrx", "csr", "llr", "cbf"]
SEED = "baudette-mutant-draw"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), (" && ", " || "), (" || ", " && "),
    (" >= ", " > "), (" < ", " <= "), (" > ", " >= "),
    (" + 1", " + 2"), (" - 1", " - 2"), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    (" ^ ", " | "), (" & ", " | "), (" | ", " & "), ("~", ""), ("!", ""),
]
SKIP = re.compile(r"^\s*(module|input|output|inout|wire|reg|localparam|parameter|function|"
                  r"endfunction|integer|genvar|`|//|end|begin|for \(|always|assign \w+ = \w+;)")
CONTROL = re.compile(r"\b(if|case|state\w*|\w*valid\w*|\w*ready\w*|\w*req\w*|\w*start\w*|"
                     r"\w*first\w*|\w*lock\w*|\w*cnt\w*|\w*count\w*|\w*fire\w*|\w*poison\w*|"
                     r"\w*err\w*|\w*_en\b|\w*ptr\w*|\w*full\w*|\w*empty\w*)\b")


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    for line in open(TABLE):
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as out:
        out.write(HEADER)
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def candidates(units):
    found = []
    for unit in units:
        folder = os.path.join("rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(folder, name)
            for number, text in enumerate(open(path), 1):
                code = text.split("//")[0].rstrip()
                if not code.strip() or SKIP.match(code):
                    continue
                ops = [op for op in OPERATORS if op[0] in code]
                if not ops:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                found.append((unit, kind, path, number, code.strip(), ops))
    return found


def shuf(items, count):
    if not items:
        return []
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    seed = subprocess.run(["bash", "-c", f"yes '{SEED}' | head -c 100000"],
                          capture_output=True).stdout
    with open("/tmp/bd_mutant_seed", "wb") as out:
        out.write(seed)
    picked = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/bd_mutant_seed"],
                            input=lines.encode(), capture_output=True, check=True).stdout.decode()
    return [items[int(i)] for i in picked.split()]


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    units = args.units or UNITS
    pool = [c for c in candidates(units) if (c[2], c[4]) not in taken]
    # Add a fixed share for units that join later, or fill the table up to its count
    if args.per_unit:
        share = args.per_unit
        want = share * len(units)
    else:
        want = args.count - len(rows)
        share = max(1, want // len(units))
    if want <= 0:
        print(f"mutants: table already has {len(rows)} rows")
        return
    # Give every unit an equal share, half of the rows in control logic
    picked = []
    for index, unit in enumerate(units):
        lines = [c for c in pool if c[0] == unit]
        control = [c for c in lines if c[1] == "control"]
        data = [c for c in lines if c[1] == "data"]
        n_control = (share + 1) // 2 if index % 2 == 0 else share // 2
        chosen = shuf(control, n_control)
        chosen += shuf(data, share - len(chosen))
        if len(chosen) < share:
            chosen += shuf([c for c in control if c not in chosen], share - len(chosen))
        picked += chosen
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for unit, kind, path, number, code, ops in picked[:want]:
        old, new = ops[(number * 7) % len(ops)]
        mutated = code.replace(old, new, 1)
        rows.append(dict(id=next_id, unit=unit, kind=kind, file=path, line=number,
                         old=code, new=mutated, test=f"test-{unit}", joined="no", result="-"))
        next_id += 1
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows")


def apply(root, row):
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return False
    lines = open(path).read().split("\n")
    hits = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if not hits:
        return False
    target = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    lines[target] = lines[target].replace(row["old"], row["new"], 1)
    open(path, "w").write("\n".join(lines))
    return True


def make_copy(root, row):
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree(".", root, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    return apply(root, row)


# Lines in which a testbench or its checker reports a failed check, and the runner lines that
# only say a simulator stopped, which are no kill on their own
CHECK_FAILED = re.compile(r"Assertion failed in|%Fatal|^\s*(\[\d+\]\s*)?(FAIL|ERROR|MISMATCH)\b")
RUNNER_LINE = re.compile(r"stopped early|simulat\w+ stopped|stopped before its result|gave no result|"
                         r"build failed|^\s*\d+ passed, \d+ failed")
BUILD_ERROR = re.compile(r"^FAIL [\w-]+: build failed|^%Error: Exiting due to", re.M)
MUTANT_TIMEOUT = 2400
TAIL_SECONDS = 2


# Stream the test output and end the run at the first check that the testbench reports failed.
# A runner may print a failed case before the lines that explain it, so a few more seconds of
# output are kept for the log.
def watch(command, log):
    # Line-buffer every simulator and script, or a failure waits in a buffer until the run ends
    env = dict(os.environ, PYTHONUNBUFFERED="1")
    proc = subprocess.Popen(["stdbuf", "-oL", "-eL"] + command, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, start_new_session=True, env=env)
    lines = queue.Queue()

    def read():
        for line in proc.stdout:
            lines.put(line)
        lines.put(None)

    threading.Thread(target=read, daemon=True).start()
    start = time.time()
    failed_at = None
    reported = None
    with open(log, "wb") as out:
        while True:
            limit = start + MUTANT_TIMEOUT if failed_at is None else failed_at + TAIL_SECONDS
            try:
                line = lines.get(timeout=max(0.0, limit - time.time()))
            except queue.Empty:
                break
            if line is None:
                break
            out.write(line)
            text = line.decode(errors="replace")
            if failed_at is None and CHECK_FAILED.search(text) and not RUNNER_LINE.search(text):
                failed_at = time.time()
                reported = text.strip()
        out.flush()
    # Stop the whole process group, simulator included
    if proc.poll() is None:
        os.killpg(proc.pid, signal.SIGKILL)
    code = proc.wait()
    if reported:
        return "killed", reported
    if time.time() - start >= MUTANT_TIMEOUT:
        return "timeout", None
    return code, None


def run_one(row, build):
    # A row proved equivalent is checked by its proof, run on the product tree
    proof = re.match(r"equivalent: proved by ([\w-]+)", row["result"])
    if proof:
        code = subprocess.run(["make", "--no-print-directory", proof.group(1)]).returncode
        return row, "proved" if code == 0 else "proof-failed"
    root = os.path.join(build, "mutants", f"m{row['id']}")
    if not make_copy(root, row):
        return row, "line-gone"
    log = os.path.join(root, "mutant.log")
    code, reported = watch(["make", "--no-print-directory", "-C", root, row["test"], "BUILD=build"], log)
    if code == "killed":
        print(f"mutant {row['id']}: stopped at {reported}", flush=True)
        return row, "killed"
    if code == "timeout":
        return row, "timeout"
    if code == 0:
        return row, "survived"
    if BUILD_ERROR.search(open(log, errors="replace").read()):
        return row, "build-error"
    return row, "no-check-failed"


def run(args):
    rows = read_table()
    if args.ids:
        active = [r for r in rows if r["id"] in args.ids]
        missing = set(args.ids) - {r["id"] for r in active}
        if missing:
            sys.exit(f"mutants: no rows {' '.join(sorted(missing))} in the table")
    else:
        active = [r for r in rows if r["joined"] == "yes"]
    print(f"mutants: running {len(active)} of the {len(rows)} rows", flush=True)
    build = os.path.abspath(os.environ.get("BUILD", "build"))
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result in pool.map(lambda r: run_one(r, build), active):
            waived = row["result"].startswith("waived")
            print(f"mutant {row['id']} ({row['unit']}, {row['kind']}) {row['file']}:{row['line']}: "
                  f"{result}{' (waived)' if waived and result == 'survived' else ''}", flush=True)
            if result not in ("killed", "proved") and not waived:
                bad += 1
    print(f"mutants: {len(active) - bad} killed, proved or waived, {bad} not")
    sys.exit(1 if bad else 0)


def joined(args):
    rows = [r for r in read_table() if r["joined"] == "yes"]
    if args.holds:
        print(" ".join(f"mutant-{r['id']}={r['test']}" for r in rows))
    else:
        print(" ".join(r["id"] for r in rows))


def copy(args):
    rows = [r for r in read_table() if r["id"] == args.id]
    if not rows:
        sys.exit(f"mutants: no row {args.id}")
    if not make_copy(args.out, rows[0]):
        sys.exit(f"mutants: line of row {args.id} is gone")
    print(f"mutants: row {args.id} applied to a copy in {args.out}")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--units", nargs="+", choices=UNITS)
    d.add_argument("--per-unit", type=int)
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=4)
    r.add_argument("--ids", nargs="+", help="run only these rows, joined or not")
    c = sub.add_parser("copy", help="apply one row to a copy of the tree")
    c.add_argument("id")
    c.add_argument("out")
    j = sub.add_parser("list", help="print the rows that have joined")
    j.add_argument("--holds", action="store_true", help="pair each row with the test it needs")
    args = parser.parse_args()
    {"draw": draw, "run": run, "copy": copy, "list": joined}[args.cmd](args)


if __name__ == "__main__":
    main()
