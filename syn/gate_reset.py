#!/usr/bin/env python3
"""Testbench for the reset check of unit netlists behind their RTL ports."""

import argparse
import re
import sys

# Handshakes, interrupts, APB selects and responses, TMR mismatch flags and resets
CONTROL = re.compile(r".(valid|ready|last)_o$|irq|pready|pslverr|psel_o$|mismatch|^rst_no$")
CLOCK = "clk_i"
RESET = "rst_ni"


def read_modules(paths):
    # Collect the ports of every module in the netlists
    modules = {}
    header = re.compile(r"^module (\S+)\s*\(")
    port = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);")
    for path in paths:
        name = None
        with open(path) as handle:
            for line in handle:
                match = header.match(line)
                if match:
                    name = match.group(1).lstrip("\\")
                    modules[name] = []
                    continue
                if name is None:
                    continue
                if line.startswith("endmodule"):
                    name = None
                    continue
                match = port.match(line)
                if match:
                    width = 1
                    if match.group(2) is not None:
                        width = abs(int(match.group(2)) - int(match.group(3))) + 1
                    modules[name].append((match.group(1), match.group(4).lstrip("\\"), width))
    return modules


def find_module(modules, unit):
    # Take the module of the unit itself or its first kept instance
    if unit in modules:
        return unit
    for name in sorted(modules):
        if name.startswith(unit + "$"):
            return name
    sys.exit(f"gate_reset: no module for {unit} in the netlists")


def write_testbench(modules, units, reset_cycles, check_cycles, period_ns):
    lines = ["`timescale 1ns/1ps", "", "module tb_gate_reset;", "",
             "  reg clk = 1'b0;", "  reg rst_n = 1'b0;", "  integer cycle;",
             "  integer failures = 0;", "  integer checked = 0;", "",
             f"  always #{period_ns / 2.0} clk = ~clk;", ""]
    checks = []
    for index, unit in enumerate(units):
        module = find_module(modules, unit)
        ports = modules[module]
        names = [name for _, name, _ in ports]
        if CLOCK not in names or RESET not in names:
            sys.exit(f"gate_reset: {module} has no {CLOCK} or {RESET}")
        connections = []
        lines.append(f"  // {unit}")
        for direction, name, width in ports:
            if name == CLOCK:
                connections.append(f".{name}(clk)")
            elif name == RESET:
                connections.append(f".{name}(rst_n)")
            elif direction == "input":
                connections.append(f".{name}({{{width}{{1'b0}}}})")
            else:
                wire = f"unit{index}_{name}"
                lines.append(f"  wire [{width - 1}:0] {wire};")
                connections.append(f".{name}({wire})")
                if CONTROL.search(name):
                    checks.append((unit, name, wire, width))
        if not any(check[0] == unit for check in checks):
            sys.exit(f"gate_reset: {module} has no control output")
        lines.append(f"  \\{module} unit{index} (")
        lines.append(",\n".join("    " + text for text in connections))
        lines.append("  );")
        lines.append("")

    # Hold reset, then look at every control output in the middle of each cycle
    lines += ["  initial begin",
              f"    $display(\"gate_reset: {len(units)} netlists, {len(checks)} control outputs, "
              f"{sum(check[3] for check in checks)} bits\");",
              f"    repeat ({reset_cycles}) @(posedge clk);",
              "    @(negedge clk) rst_n = 1'b1;",
              f"    for (cycle = 1; cycle <= {check_cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for unit, name, wire, width in checks:
        lines += [f"      checked = checked + 1;",
                  f"      if (^{wire} === 1'bx) begin",
                  "        failures = failures + 1;",
                  f"        if (failures <= 50) $display(\"FAIL {unit}.{name} = %b in cycle %0d after reset\", "
                  f"{wire}, cycle);",
                  "      end"]
    lines += ["      if (cycle % 25 == 0) $display(\"gate_reset: cycle %0d, %0d unknown\", cycle, failures);",
              "    end"]
    for unit in units:
        count = sum(1 for check in checks if check[0] == unit)
        lines.append(f"    $display(\"gate_reset: {unit} {count} control outputs\");")
    lines += ["    $display(\"%0d passed, %0d failed\", checked - failures, failures);",
              "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--output", required=True)
    parser.add_argument("--units", required=True, help="unit names, blank separated")
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--check-cycles", type=int, default=100)
    parser.add_argument("--period-ns", type=float, default=15.625)
    parser.add_argument("netlists", nargs="+")
    args = parser.parse_args()
    modules = read_modules(args.netlists)
    text = write_testbench(modules, args.units.split(), args.reset_cycles, args.check_cycles,
                           args.period_ns)
    with open(args.output, "w") as handle:
        handle.write(text)
    print(f"gate_reset: wrote {args.output}")


if __name__ == "__main__":
    main()
