#!/usr/bin/env python3
"""Light ASAP7 cell primitives from the liberty files."""

import argparse
import gzip
import itertools
import re
import sys
import time

GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r"^\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")
HEAD = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+\s|[A-Za-z_]\w*)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
ATTRIBUTE_LINE = re.compile(r"^\s*\(\*.*\*\)\s*$")
PREFIX = "bd_light_"


def open_liberty(path):
    if path.endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


def read_cells(path):
    """Pins, output functions and flip-flop group of every cell in one liberty file."""
    cells = {}
    stack = []
    cell = None
    with open_liberty(path) as liberty:
        for line in liberty:
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                stack.append((kind, name))
                if kind == "cell":
                    cell = {"pins": [], "outputs": [], "functions": {}, "ff": None, "other": False}
                    cells[name] = cell
                elif kind == "ff" and cell is not None:
                    cell["ff"] = {"vars": [part.strip() for part in name.split(",")]}
                elif kind in ("latch", "statetable") and cell is not None:
                    cell["other"] = True
                line = line[group.end():]
            attribute = ATTRIBUTE.match(line)
            if attribute and stack and cell is not None:
                key, value = attribute.groups()
                kind, name = stack[-1]
                if kind == "pin" and key == "direction":
                    (cell["outputs"] if value.strip() == "output" else cell["pins"]).append(name)
                elif kind == "pin" and key == "function":
                    cell["functions"][name] = value.strip()
                elif kind == "ff":
                    cell["ff"][key] = value.strip()
            for _ in range(line.count("}") - line.count("{")):
                if stack and stack.pop()[0] == "cell":
                    cell = None
    return cells


def compile_function(text):
    """Liberty function as a Python function of a dict of 0/1 pin values."""
    if "'" in text or "^" in text:
        raise ValueError("operator not handled in %r" % text)
    python = text.replace("!", " not ").replace("*", " and ").replace("&", " and ")
    python = python.replace("+", " or ").replace("|", " or ")
    python = re.sub(r"\b([A-Za-z_]\w*)\b", lambda match: match.group(0) if match.group(0) in
                    ("not", "and", "or") else "pins[%r]" % match.group(0), python)
    code = compile(python.strip(), text, "eval")
    return lambda pins: int(bool(eval(code, {}, {"pins": pins})))


def ternary(function, levels):
    """Value of a function over 0, 1 and x inputs: known only where every completion agrees."""
    unknown = [pin for pin, level in levels.items() if level == "x"]
    values = set()
    for completion in itertools.product((0, 1), repeat=len(unknown)):
        pins = {pin: int(level) for pin, level in levels.items() if level != "x"}
        pins.update(zip(unknown, completion))
        values.add(function(pins))
        if len(values) > 1:
            return "x"
    return str(values.pop())


def combinational(name, cell):
    output = cell["outputs"][0]
    function = compile_function(cell["functions"][output])
    inputs = cell["pins"]
    if not inputs:
        return "", [output], str(function({}))
    rows = []
    for levels in itertools.product("01x", repeat=len(inputs)):
        value = ternary(function, dict(zip(inputs, levels)))
        if value != "x":
            rows.append("    %s : %s;" % (" ".join(levels), value))
    return primitive(name, output, inputs, False, rows)


def sequential(name, cell):
    """Flip-flop with the state as output: clear and preset are levels, the clock an edge."""
    ff = cell["ff"]
    output = cell["outputs"][0]
    if cell["functions"][output] != ff["vars"][0]:
        raise ValueError("%s: output %s is not the state" % (name, output))
    clock = re.fullmatch(r"(!?)\s*(\w+)", ff["clocked_on"].strip())
    if not clock:
        raise ValueError("%s: derived clock %s" % (name, ff["clocked_on"]))
    falling, clock = bool(clock.group(1)), clock.group(2)
    others = [pin for pin in cell["pins"] if pin != clock]
    following = compile_function(ff["next_state"])
    clear = compile_function(ff["clear"]) if "clear" in ff else (lambda pins: 0)
    preset = compile_function(ff["preset"]) if "preset" in ff else (lambda pins: 0)
    both = {"L": "0", "H": "1"}.get(ff.get("clear_preset_var1"), "x")
    capture, settle, release = ("(10)", "(1x) (x0)", "(01) (x1) (0x)") if falling else \
        ("(01)", "(0x) (x1)", "(10) (x0) (1x)")

    rows = []
    for levels in itertools.product("01x", repeat=len(others)):
        pins = dict(zip(others, levels))
        cleared, preset_level = ternary(clear, pins), ternary(preset, pins)
        line = " ".join(levels)

        # Clear and preset win over every clock edge
        if (cleared, preset_level) != ("0", "0"):
            outcomes = set()
            for pair in itertools.product(*[("0", "1") if level == "x" else (level,)
                                            for level in (cleared, preset_level)]):
                outcomes.add({("1", "1"): both, ("1", "0"): "0", ("0", "1"): "1"}.get(pair, "x"))
            value = outcomes.pop() if len(outcomes) == 1 else "x"
            rows.append("    ? %s : ? : %s;" % (line, value))
            continue

        # Take the next state on the active edge, and keep it on an edge to or from X only if it agrees
        value = ternary(following, pins)
        if value != "x":
            rows.append("    %s %s : ? : %s;" % (capture, line, value))
            for edge in settle.split():
                rows.append("    %s %s : %s : %s;" % (edge, line, value, value))
        for edge in release.split():
            rows.append("    %s %s : ? : -;" % (edge, line))

    # Hold while an input other than the clock changes, unless a level row above applies
    for index in range(len(others)):
        line = " ".join("*" if position == index else "?" for position in range(len(others)))
        rows.append("    ? %s : ? : -;" % line)
    return primitive(name, output, [clock] + others, True, rows)


def primitive(name, output, inputs, state, rows):
    text = ["primitive %s%s (%s, %s);" % (PREFIX, name, output, ", ".join(inputs)),
            "  output %s;" % output]
    if state:
        text.append("  reg %s;" % output)
    text += ["  input %s;" % ", ".join(inputs), "  table"] + rows + ["  endtable", "endprimitive", ""]
    return "\n".join(text), [output] + inputs, None


def library(paths):
    models = {}
    skipped = []
    for path in paths:
        for name, cell in read_cells(path).items():
            if name in models:
                continue
            if cell["other"] or len(cell["outputs"]) != 1 or cell["outputs"][0] not in cell["functions"]:
                skipped.append(name)
                continue
            try:
                models[name] = (sequential(name, cell) if cell["ff"] else combinational(name, cell)) + (cell,)
            except ValueError as error:
                print("light_cells: %s has no primitive: %s" % (name, error))
                skipped.append(name)
    return models, skipped


def verilog(text, connections):
    """Liberty function as a Verilog expression over the connected nets."""
    text = text.replace("!", "~").replace("*", "&").replace("+", "|")
    return re.sub(r"\b([A-Za-z_]\w*)\b", lambda match: "(%s )" % connections[match.group(0)]
                  if match.group(0) in connections else match.group(0), text)


def assignments(instance, cell, connections):
    """Two-state form of one cell for Verilator: an assignment, or a register and its always block."""
    output = cell["outputs"][0]
    if not cell["ff"]:
        function = cell["functions"][output].strip()
        value = "1'b%s" % function if function in ("0", "1") else verilog(function, connections)
        return "  assign %s = %s;\n" % (connections[output] + " ", value)

    ff = cell["ff"]
    state = "\\%s.%s " % (instance.lstrip("\\").strip(), ff["vars"][0])
    clock = re.fullmatch(r"(!?)\s*(\w+)", ff["clocked_on"].strip())
    events = ["%s %s " % ("negedge" if clock.group(1) else "posedge", connections[clock.group(2)])]
    branches = []
    order = ("preset", "clear") if ff.get("clear_preset_var1") == "H" else ("clear", "preset")
    for kind in order:
        if kind not in ff:
            continue
        level = re.fullmatch(r"(!?)\s*(\w+)", ff[kind].strip())
        net = connections[level.group(2)]
        active = "0" if level.group(1) else "1"

        # A pin tied to a constant needs no event, and is either always or never active
        constant = re.fullmatch(r"1'[bh]([01])", net.replace(" ", ""))
        if constant:
            if constant.group(1) == active:
                sys.exit("light_cells: %s is held in %s" % (instance, kind))
            continue
        events.append("%s %s " % ("negedge" if active == "0" else "posedge", net))
        branches.append(("%s(%s )" % ("~" if active == "0" else "", net), "1'b0" if kind == "clear" else "1'b1"))
    branches.append((None, verilog(ff["next_state"], connections)))
    lines = ["  reg %s;" % state, "  always @(%s)" % " or ".join(events)]
    for index, (condition, value) in enumerate(branches):
        keyword = "if" if index == 0 else "else if"
        if condition is None:
            keyword = "else" if index else ""
            lines.append("    %s %s <= %s;" % (keyword, state, value))
        else:
            lines.append("    %s (%s) %s <= %s;" % (keyword, condition, state, value))
    lines.append("  assign %s = %s;" % (connections[output] + " ", verilog(cell["functions"][output],
                                                                             {ff["vars"][0]: state})))
    return "\n".join(lines) + "\n"


def rewrite(netlist, out, models, plain=False):
    """Cell instances as primitive instances, whose ports go by position, or in two-state form."""
    counts = {"cells": 0, "kept": 0}
    start = time.time()
    with open(netlist) as source, open(out, "w") as result:
        lines = iter(source)
        for line in lines:
            # Drop the source attributes, which cost memory in the simulator and say nothing here
            if ATTRIBUTE_LINE.match(line):
                continue
            head = HEAD.match(line)
            if not head or head.group(1) not in models:
                if head and head.group(1) not in ("module", "assign"):
                    counts["kept"] += 1
                result.write(line)
                continue

            # Gather the pin connections up to the closing parenthesis
            connections = {}
            for body in lines:
                if body.strip() == ");":
                    break
                pin = PIN.match(body)
                if not pin:
                    sys.exit("light_cells: cannot read %r in %s" % (body, head.group(2)))
                connections[pin.group(1)] = pin.group(2).strip()
            _text, ports, constant, cell = models[head.group(1)]
            missing = [port for port in ports[1:] if not connections.get(port)]
            if missing:
                sys.exit("light_cells: %s leaves input %s open" % (head.group(2).strip(), " ".join(missing)))
            if not connections.get(ports[0]):
                continue

            if plain:
                result.write(assignments(head.group(2).strip(), cell, connections))
                counts["cells"] += 1
                continue

            # Give a tie cell as an assignment
            if constant is not None:
                result.write("  assign %s = 1'b%s;\n" % (connections[ports[0]] + " ", constant))
                counts["cells"] += 1
                continue

            # An escaped name ends at white space, so keep one after each net
            nets = ", ".join(connections[port] + " " for port in ports)
            result.write("  %s%s %s (%s);\n" % (PREFIX, head.group(1), head.group(2).strip() +
                                                 (" " if head.group(2).startswith("\\") else ""), nets))
            counts["cells"] += 1
            if counts["cells"] % 250000 == 0:
                print("light_cells: %d cells of %s so far" % (counts["cells"], netlist), flush=True)
    print("light_cells: %s: %d cells %s, %d other instances kept, %.0f s" %
          (netlist, counts["cells"], "as assignments" if plain else "as primitives", counts["kept"],
           time.time() - start))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--primitives", help="file for the primitive library")
    parser.add_argument("--netlist", help="netlist to rewrite with the primitives")
    parser.add_argument("--out", help="rewritten netlist")
    parser.add_argument("--plain", action="store_true", help="two-state assignments for Verilator")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()
    if bool(args.netlist) != bool(args.out) or not (args.primitives or args.netlist):
        parser.error("give --primitives, or --netlist with --out, or both")

    models, skipped = library(args.liberty)
    if not models:
        sys.exit("light_cells: no cell functions found in %s" % " ".join(args.liberty))
    if args.primitives:
        with open(args.primitives, "w") as out:
            out.write("// Generated by dv/gate/light_cells.py from the ASAP7 liberty files\n\n")
            for name in sorted(models):
                out.write(models[name][0])
        print("light_cells: %d primitives written to %s, %d cells without one (%s)" %
              (len(models), args.primitives, len(skipped), " ".join(sorted(skipped))))
    if args.netlist:
        rewrite(args.netlist, args.out, models, args.plain)


if __name__ == "__main__":
    main()
