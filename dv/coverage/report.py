#!/usr/bin/env python3
"""Merge the Verilator coverage data of the test runs and judge it against the coverage figure."""
import argparse
import glob
import os
import re
import subprocess
import sys

FIGURE = 90.0


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


KINDS = ("model", "constant", "unused", "unreachable")


# Find the lines of a function from its header to endfunction
def function_lines(file, name):
    lines = open(file).read().split("\n")
    for start, text in enumerate(lines, 1):
        if re.search(r"\bfunction\b.*\b" + re.escape(name) + r"\s*[;(]", text):
            for end in range(start, len(lines) + 1):
                if re.search(r"\bendfunction\b", lines[end - 1]):
                    return start, end
    return None


# Read exclusions as path[:first[-last]] or path@function, a kind and a reason
def load_exclusions(path):
    rules = []
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or fields[1] not in KINDS or len(fields[2].split()) < 4:
            fail(f"{path}:{number}: an exclusion needs a place, a kind ({', '.join(KINDS)}) and its reason")
        where, kind, _ = fields
        match = re.fullmatch(r"([^:@]+)(?::(\d+)(?:-(\d+))?|@(\w+))?", where)
        if not match or not os.path.exists(match.group(1)):
            fail(f"{path}:{number}: cannot find '{where}'")
        first = int(match.group(2)) if match.group(2) else None
        last = int(match.group(3)) if match.group(3) else first
        if match.group(4):
            span = function_lines(match.group(1), match.group(4))
            if not span:
                fail(f"{path}:{number}: no function {match.group(4)} in {match.group(1)}")
            first, last = span
        rules.append({"file": match.group(1), "first": first, "last": last, "kind": kind, "text": line,
                      "used": 0, "ran": 0})
    return rules


# Code that is excluded as never run must indeed never have run
def excluded(rules, file, line, count):
    for rule in rules:
        if file == rule["file"] and (rule["first"] is None or rule["first"] <= line <= rule["last"]):
            rule["used"] += 1
            rule["ran"] += count > 0
            return True
    return False


def load_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            name, _, reason = line.strip().partition(" ")
            if name and not name.startswith("#"):
                known[name] = reason
    return known


# Expand a Verilator line list such as 4-5,9
def lines_of(text):
    out = []
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            out.extend(range(int(first), int(last) + 1))
        elif part:
            out.append(int(part))
    return out


def parse(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(open(path, errors="replace"), 1):
        line = line.rstrip("\n")
        if line.startswith("#") or not line:
            continue
        match = pattern.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line '{line[:80]}'")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "t" not in fields or "f" not in fields:
            fail(f"{path}:{number}: point without type or file")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def unit_of(file):
    parts = file.split("/")
    if parts[0] != "rtl":
        return None
    return "top" if len(parts) == 2 else parts[1]


def percent(hit, total):
    return 100.0 * hit / total if total else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--units", required=True)
    args = parser.parse_args()
    units = args.units.split()
    root = os.getcwd() + "/"

    # Merge every run's data file with the tool
    files = sorted(f for f in glob.glob(os.path.join(args.data, "*", "*.dat"))
                   if not f.startswith(os.path.join(args.out, "")))
    folders = sorted({os.path.basename(os.path.dirname(f)) for f in files})
    if not files:
        fail(f"no coverage data under {args.data}; run make test first")
    print(f"coverage: merging {len(files)} data files from {', '.join(folders)}")
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        fail(f"verilator_coverage --write failed: {result.stderr.strip()[:400]}")
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], capture_output=True)
    points = parse(merged)
    rules = load_exclusions(args.exclusions)
    known = load_known(args.known)

    # Gather lines and branches of the RTL, each over all instances and builds
    lines = {}
    branches = {}
    excluded_lines = set()
    excluded_branches = set()
    covers = {}
    for point in points:
        file = point["f"][len(root):] if point["f"].startswith(root) else point["f"]
        kind = point["t"]
        if kind in ("user", "covergroup"):
            name = point.get("o") if kind == "user" else point.get("h")
            key = (file, name)
            covers[key] = covers.get(key, 0) + point["count"]
            continue
        if kind not in ("line", "branch") or not file.startswith("rtl/"):
            continue
        if kind == "branch":
            key = (file, int(point["l"]), point.get("n"), point.get("o"))
            if excluded(rules, file, key[1], point["count"]):
                excluded_branches.add(key)
            else:
                branches[key] = branches.get(key, 0) + point["count"]
        for number in lines_of(point.get("S", point["l"])):
            key = (file, number)
            if excluded(rules, file, number, point["count"]):
                excluded_lines.add(key)
            else:
                lines[key] = max(lines.get(key, 0), point["count"])

    # Fold into units and the whole port
    table = {}
    for (file, _), count in lines.items():
        for name in (unit_of(file), "whole port"):
            entry = table.setdefault(name, [0, 0, 0, 0])
            entry[0] += count > 0
            entry[1] += 1
    for (file, *_), count in branches.items():
        for name in (unit_of(file), "whole port"):
            entry = table.setdefault(name, [0, 0, 0, 0])
            entry[2] += count > 0
            entry[3] += 1

    # Write the gaps for whoever closes them
    with open(os.path.join(args.out, "gaps.txt"), "w") as out:
        for (file, number), count in sorted(lines.items()):
            if count == 0:
                out.write(f"line {file}:{number}\n")
        for (file, number, column, comment), count in sorted(branches.items(), key=lambda k: (k[0][0], k[0][1])):
            if count == 0:
                out.write(f"branch {file}:{number}:{column} {comment}\n")

    # Judge every unit and the whole port
    problems = 0
    excused = 0
    summary = ["unit          lines                branches"]
    for name in units + ["common", "include", "top", "whole port"]:
        if name not in table:
            if name in units or name == "whole port":
                print(f"coverage: FAIL {name}: no line or branch points in the data")
                problems += 1
            continue
        hit_lines, all_lines, hit_branches, all_branches = table[name]
        line_pct = percent(hit_lines, all_lines)
        branch_pct = percent(hit_branches, all_branches)
        if line_pct is None or branch_pct is None:
            print(f"coverage: FAIL {name}: no figure ({all_lines} lines, {all_branches} branches)")
            problems += 1
            continue
        text = (f"{name:12s} {line_pct:6.2f} % ({hit_lines}/{all_lines})  "
                f"{branch_pct:6.2f} % ({hit_branches}/{all_branches})")
        summary.append(text)
        print(f"MEASURED coverage {text}")
        if name in ("common", "include", "top"):
            continue
        if line_pct < FIGURE or branch_pct < FIGURE:
            issue = "coverage-" + name.replace("whole port", "port")
            if issue in known:
                print(f"KNOWN {issue}: under {FIGURE:.0f} % ({known[issue]})")
                excused += 1
            else:
                print(f"coverage: FAIL {name} under {FIGURE:.0f} % and not in the known issues as {issue}")
                problems += 1

    # Every exclusion must still match something, and only a model may run
    for rule in rules:
        if not rule["used"]:
            print(f"coverage: FAIL exclusion matches no point: {rule['text']}")
            problems += 1
        elif rule["ran"] and rule["kind"] != "model":
            print(f"coverage: FAIL {rule['ran']} points excluded as {rule['kind']} ran: {rule['text']}")
            problems += 1
    print(f"coverage: {len(excluded_lines)} lines and {len(excluded_branches)} branches excluded "
          f"by {len(rules)} exclusions")

    # Cover points are hit or known
    hit = sorted(k for k, v in covers.items() if v > 0)
    missed = sorted(k for k, v in covers.items() if v == 0)
    for file, name in hit:
        summary.append(f"cover hit {covers[(file, name)]:>9d} {name} ({file})")
    for file, name in missed:
        issue = "cover-" + name
        summary.append(f"cover MISSED {name} ({file})")
        if issue in known:
            print(f"KNOWN {issue}: not hit ({known[issue]})")
            excused += 1
        else:
            print(f"coverage: FAIL cover point {name} ({file}) not hit and not in the known issues as {issue}")
            problems += 1
    print(f"MEASURED coverage cover points {len(hit)} hit of {len(covers)}")
    if not covers:
        print("coverage: FAIL no cover points in the data; build with --coverage-user")
        problems += 1

    with open(os.path.join(args.out, "summary.txt"), "w") as out:
        out.write("\n".join(summary) + "\n")
    print(f"coverage: report in {args.out} (summary.txt, gaps.txt, annotated/)")
    print(f"coverage: {excused} known issues, {problems} failures")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
