#!/usr/bin/env python3
"""One unit's netlist behind a module with the ports of its RTL."""

import argparse
import re
import sys

HEADER = re.compile(r"^module (\S+)\s*\(")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);")
# synth.tcl splits every port into bits named <port>_<bit>_
BIT = re.compile(r"^(\w+_(?:i|o|ni|no))_(\d+)_$")


def split_modules(path):
    # Map each module name to its text
    modules = {}
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            match = HEADER.match(line)
            if match:
                name = match.group(1)
                lines = []
            if name is not None:
                lines.append(line)
            if line.startswith("endmodule") and name is not None:
                modules[name] = "".join(lines)
                name = None
    return modules


def children(text, modules):
    # Find the modules that one module instantiates
    found = set()
    for match in re.finditer(r"^  (\S+)\s+(?:#\(|\S+\s+\()", text, re.MULTILINE):
        if match.group(1) in modules:
            found.add(match.group(1))
    return found


def bus_ports(text):
    # Gather the bits of each port, in the order of the netlist
    ports = {}
    for line in text.splitlines():
        match = PORT.match(line)
        if not match:
            continue
        if match.group(2) is not None:
            sys.exit(f"gate_unit: port {match.group(4)} is not split into bits")
        direction, name = match.group(1), match.group(4)
        bit = BIT.match(name)
        base, index = (bit.group(1), int(bit.group(2))) if bit else (name, None)
        entry = ports.setdefault(base, {"direction": direction, "bits": {}})
        if entry["direction"] != direction:
            sys.exit(f"gate_unit: port {base} has bits in both directions")
        entry["bits"][index] = name
    for base, entry in ports.items():
        bits = entry["bits"]
        if None in bits and len(bits) > 1:
            sys.exit(f"gate_unit: port {base} is both whole and split")
        if None not in bits and sorted(bits) != list(range(len(bits))):
            sys.exit(f"gate_unit: port {base} misses bits")
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="RTL module name")
    parser.add_argument("--parameters", default="", help="parameter names the RTL instance sets")
    parser.add_argument("--output", required=True)
    parser.add_argument("netlist")
    args = parser.parse_args()
    modules = split_modules(args.netlist)

    # Take the unit itself or its first kept instance
    root = None
    for name in sorted(modules):
        if name.lstrip("\\") == args.unit or name.lstrip("\\").startswith(args.unit + "$"):
            root = name
            break
    if root is None:
        sys.exit(f"gate_unit: no module for {args.unit} in {args.netlist}")

    # Collect the modules below it
    keep = [root]
    index = 0
    while index < len(keep):
        for child in sorted(children(modules[keep[index]], modules)):
            if child not in keep:
                keep.append(child)
        index += 1

    # Free the RTL name for the wrapper
    netlist_name = root
    if root == args.unit:
        netlist_name = args.unit + "_netlist"
        modules[root] = re.sub(r"^module \S+?\s*\(", f"module {netlist_name}(", modules[root], count=1)

    # Write the wrapper, which takes the parameters that the RTL instance sets and ignores them
    ports = bus_ports(modules[root])
    lines = [f"// Netlist of {args.unit} from {args.netlist}", "",
             f"module {args.unit} ({', '.join(ports)});"]

    # Keep the netlist in one Verilator module however often the top instantiates it, since
    # inlining copies every cell into each instance and multiplies the build's memory
    lines.append("  /*verilator no_inline_module*/")
    lines += [f"  parameter {name} = 0;" for name in args.parameters.split()]
    connections = []
    for base, entry in ports.items():
        bits = entry["bits"]
        if None in bits:
            lines.append(f"  {entry['direction']} {base};")
            connections.append(f"    .{base}({base})")
            continue
        lines.append(f"  {entry['direction']} [{len(bits) - 1}:0] {base};")
        connections += [f"    .{bits[bit]}({base}[{bit}])" for bit in range(len(bits))]
    lines.append(f"  {netlist_name} netlist (")
    lines.append(",\n".join(connections))
    lines += ["  );", "endmodule", ""]

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines))
        for name in keep:
            handle.write(modules[name])
    print(f"gate_unit: {args.unit} from {root.lstrip(chr(92))}, {len(keep)} modules, "
          f"{len(ports)} ports")


if __name__ == "__main__":
    main()
