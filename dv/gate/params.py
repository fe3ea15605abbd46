#!/usr/bin/env python3
"""Parameters between the glue netlist, the unit netlists and the RTL units."""

import argparse
import re
import sys


def declare(text, top, names):
    header = re.search(r"^module\s+\\?%s\s*\(.*?\);" % re.escape(top), text, re.M | re.S)
    if header is None:
        sys.exit("params: module %s not found" % top)
    lines = "".join("\n  parameter %s = 0;" % name for name in names)
    print("params: %s declares %s" % (top, " ".join(names)))
    return text[:header.end()] + lines + text[header.end():]


def keep(text, wanted):
    def trim(match):
        unit = match.group(2)
        kept = [line for line in match.group(3).split("\n")
                if re.match(r"\s*\.(\w+)\(", line) and re.match(r"\s*\.(\w+)\(", line).group(1) in wanted.get(unit, ())]
        print("params: %s keeps %d parameters" % (unit, len(kept)))
        if not kept:
            return match.group(1) + " "
        kept = [line.rstrip(",") for line in kept]
        return match.group(1) + " #(\n" + ",\n".join(kept) + "\n  ) "

    return re.sub(r"^(  (bd_\w+)) #\(\n(.*?)\n  \) ", trim, text, flags=re.M | re.S)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", help="declare the parameters in this module, which ignores them")
    parser.add_argument("--names", nargs="*", default=[], help="parameters, or unit=NAME,NAME with --keep")
    parser.add_argument("--keep", action="store_true", help="drop every other parameter of the unit instances")
    args = parser.parse_args()

    with open(args.netlist) as netlist:
        text = netlist.read()

    # Give a unit netlist the parameters that the port passes it
    if args.top:
        text = declare(text, args.top, args.names)

    # Pass on only the parameters that each RTL unit declares
    if args.keep:
        wanted = {}
        for item in args.names:
            unit, _, names = item.partition("=")
            wanted[unit] = set(filter(None, names.split(",")))
        text = keep(text, wanted)

    with open(args.out, "w") as out:
        out.write(text)


if __name__ == "__main__":
    main()
