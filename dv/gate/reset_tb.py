#!/usr/bin/env python3
"""Reset check testbench for a synthesized netlist."""

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?([A-Za-z_][A-Za-z0-9_$]*)\s*;")


def read_ports(path, top):
    ports = []
    inside = False
    with open(path) as netlist:
        for line in netlist:
            if not inside:
                inside = re.match(r"^\s*module\s+\\?%s\s*\(" % re.escape(top), line) is not None
                continue
            if re.match(r"^\s*endmodule", line):
                return ports
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = int(msb) - int(lsb) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    sys.exit("reset_tb: module %s not found in %s" % (top, path))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, help="file that holds the top module")
    parser.add_argument("--top", required=True)
    parser.add_argument("--control", required=True, help="comma-separated control outputs")
    parser.add_argument("--cycles", type=int, default=400)
    parser.add_argument("--stimulus", type=int, default=0, help="cycles of random inputs after the check")
    parser.add_argument("--trace", default="trace.txt", help="file for the outputs of every random cycle")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    names = {name for _, name, _ in ports}
    control = [name for name in args.control.split(",") if name]
    missing = [name for name in control if name not in names]
    if missing:
        sys.exit("reset_tb: control outputs not in %s: %s" % (args.top, " ".join(missing)))

    # Sort the ports into clocks, active-low resets, other inputs and outputs
    clocks = [name for direction, name, _ in ports if direction == "input" and name.startswith("clk")]
    resets = [name for direction, name, _ in ports if direction == "input" and re.match(r"rst\w*_n$", name)]
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in clocks and name not in resets]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    if not clocks or not resets:
        sys.exit("reset_tb: no clock or no active-low reset among the ports of %s" % args.top)
    print("reset_tb: %s has %d clocks, %d resets, %d inputs, %d outputs, %d of them checked" %
          (args.top, len(clocks), len(resets), len(inputs), len(outputs), len(control)))

    lines = ["// Reset check of %s from X" % args.top, "`timescale 1ps / 1fs", "",
             "module bd_gate_reset_tb;"]
    for name in clocks + resets:
        lines.append("  reg %s;" % name)
    for name, width in inputs:
        lines.append("  reg [%d:0] %s;" % (width - 1, name))
    for name, width in outputs:
        lines.append("  wire [%d:0] %s;" % (width - 1, name))
    lines += ["  integer cycle;", "  integer bad_cycles;", "  integer trace;", "  integer seed;", ""]

    # Give each clock its own period, so that their edges drift apart
    lines.append("  // Clocks")
    for index, name in enumerate(clocks):
        half = 1176 + 7 * index
        lines += ["  initial begin", "    %s = 1'b0;" % name]
        if index > 0:
            lines.append("    #%d;" % (300 * index))
        lines += ["    forever #%d %s = ~%s;" % (half, name, name), "  end", ""]

    lines.append("  %s u_dut (" % args.top)
    connections = ["      .%s(%s)" % (name, name) for _, name, _ in ports]
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

    lines.append("  // Count unknown bits of the control outputs at every edge after reset")
    lines.append("  always @(posedge %s) begin" % clocks[0])
    lines.append("    if (cycle >= 16 && cycle <= %d) begin" % args.cycles)
    for name in control:
        lines += ["      if (^%s === 1'bx) begin" % name,
                  "        if (bad_cycles < 40) $display(\"[%%0d] %s is %%b\", cycle, %s);" % (name, name),
                  "        bad_cycles = bad_cycles + 1;", "      end"]
    lines += ["    end",
              "    if (cycle > 0 && cycle % 100 == 0) $display(\"[%0d] %0d unknown control samples\", cycle, bad_cycles);",
              "    cycle = cycle + 1;", "  end", ""]

    # Trace every output just after each falling edge from the start, when asked to
    if args.stimulus:
        lines += ["  always @(negedge %s) begin" % clocks[0], "    #1;",
                  "    $fdisplay(trace, \"%%0d %s\", cycle, %s);" %
                  (" ".join("%b" for _ in outputs), ", ".join(name for name, _ in outputs)), "  end", ""]

    lines += ["  initial begin", "    cycle = -1000;", "    bad_cycles = 0;"]
    if args.stimulus:
        lines += ["    seed = 1;", "    trace = $fopen(\"%s\", \"w\");" % args.trace]
    lines.append("    // Hold the inputs idle and the resets asserted for eight cycles of the slowest clock")
    for name, width in inputs:
        lines.append("    %s = %d'd0;" % (name, width))
    for name in resets:
        lines.append("    %s = 1'b0;" % name)
    lines.append("    repeat (8) @(posedge %s);" % clocks[-1])
    lines.append("    #300;")
    lines.append("    $display(\"reset released\");")
    for name in resets:
        lines.append("    %s = 1'b1;" % name)
    lines.append("    cycle = 0;")
    lines.append("    repeat (%d) @(posedge %s);" % (args.cycles, clocks[0]))
    lines.append("    #1;")

    # Print the control outputs, and every data output that still holds an unknown bit
    lines.append("    $display(\"after %d cycles:\");" % args.cycles)
    for name, width in outputs:
        if name in control:
            lines.append("    $display(\"  control output %s = %%b\", %s);" % (name, name))
        else:
            lines.append("    if (^%s === 1'bx) $display(\"  data output %s has unknown bits: %%b\", %s);" %
                         (name, name, name))

    # Drive random inputs and trace every output, to compare two sets of cell models
    if args.stimulus:
        lines += ["    $display(\"driving random inputs for %d cycles\");" % args.stimulus,
                  "    repeat (%d) begin" % args.stimulus, "      @(negedge %s);" % clocks[0]]
        for name, width in inputs:
            words = ", ".join(["$random(seed)"] * ((width + 31) // 32))
            lines.append("      %s = {%s};" % (name, words))
        lines += ["    end", "    @(posedge %s);" % clocks[0], "    $fclose(trace);"]
    lines += ["    if (bad_cycles > 0) begin",
              "      $display(\"FAIL: control outputs unknown in %0d cases\", bad_cycles);",
              "      $fatal(1);", "    end",
              "    $display(\"PASS: %d control outputs known in every cycle from 16 to %d after reset\");" %
              (len(control), args.cycles),
              "    $finish;", "  end", "endmodule", ""]

    with open(args.out, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main()
