#!/usr/bin/env python3
# TMR netlist flop map

import argparse
import json
import re
import sys

COPIES = "abc"
POSITION_LIMIT = 64


def fail(message):
    print(f"flop map: {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--instance", required=True)
    parser.add_argument("--registers", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.netlist) as handle:
        modules = json.load(handle)["modules"]
    if args.top not in modules:
        fail(f"no module {args.top} in {args.netlist}")
    module = modules[args.top]

    # Index the bits of every copy wire
    copy_pattern = re.compile(r"^(u_\w+)\.u_copy_([abc])\.copy_q$")
    bit_owner = {}
    widths = {}
    for name, net in module["netnames"].items():
        match = copy_pattern.match(name)
        if not match:
            continue
        register, copy = match.group(1), COPIES.index(match.group(2))
        widths.setdefault(register, set()).add(len(net["bits"]))
        for position, bit in enumerate(net["bits"]):
            if isinstance(bit, str):
                fail(f"{name}[{position}] is tied to constant {bit}")
            bit_owner.setdefault(bit, []).append((register, copy, position))

    # Index the inverters, because abc -dff can store a copy bit inverted
    inverter_output = {}
    for cell in module["cells"].values():
        if cell["type"] == "$_NOT_":
            inverter_output.setdefault(cell["connections"]["A"][0], []).append(
                cell["connections"]["Y"][0])

    # Find the flop behind each copy bit, directly or through one inverter
    flops = {}
    inverted = {}
    flop_total = 0
    for cell_name, cell in module["cells"].items():
        if "DFF" not in cell["type"] and "LATCH" not in cell["type"]:
            continue
        flop_total += 1
        if not cell["type"].startswith("$_DFF_"):
            fail(f"{cell_name} is a {cell['type']}, so an upset in it could outlast a cycle")
        q_bit = cell["connections"]["Q"][0]
        owners = [(owner, False) for owner in bit_owner.get(q_bit, [])]
        for output in inverter_output.get(q_bit, []):
            owners += [(owner, True) for owner in bit_owner.get(output, [])]
        if len(owners) != 1:
            fail(f"flop {cell_name} drives {len(owners)} copy bits")
        owner, inversion = owners[0]
        if owner in flops:
            fail(f"copy bit {owner} has two flops")
        flops[owner] = cell_name
        inverted[owner] = inversion

    # Demand one flop for each bit of each copy
    register_widths = []
    for register in args.registers:
        if register not in widths:
            fail(f"no copies of {register} in the netlist")
        if len(widths[register]) != 1:
            fail(f"copies of {register} differ in width")
        width = widths[register].pop()
        if width > POSITION_LIMIT:
            fail(f"{register} is wider than {POSITION_LIMIT} bits")
        for copy in range(len(COPIES)):
            for position in range(width):
                if (register, copy, position) not in flops:
                    fail(f"{register} copy {COPIES[copy]} bit {position} has no flop")
        register_widths.append(width)
    protected_bits = sum(register_widths)
    if flop_total != len(COPIES) * protected_bits:
        fail(f"{flop_total} flops for {protected_bits} protected bits")

    # Write the access routines
    lines = ["// Flop access generated from the netlist", ""]
    lines += ["function automatic int netlist_width(input int register);", "  case (register)"]
    for index, width in enumerate(register_widths):
        lines.append(f"    {index}: return {width};")
    lines += ["    default: return 0;", "  endcase", "endfunction", ""]

    key = "(register * 3 + copy) * 64 + position"
    lines += [
        "task automatic flip_flop(input int register, input int copy, input int position);",
        f"  case ({key})",
    ]
    for index, register in enumerate(args.registers):
        for copy in range(len(COPIES)):
            for position in range(register_widths[index]):
                path = f"{args.instance}.\\{flops[(register, copy, position)]} .Q"
                lines.append(f"    {(index * 3 + copy) * 64 + position}: {path} = ~{path};")
    lines += [
        '    default: $fatal(1, "no flop for register %0d copy %0d bit %0d", register, copy, position);',
        "  endcase",
        "endtask",
        "",
    ]

    lines += [
        "function automatic logic flop_value(input int register, input int copy, input int position);",
        f"  case ({key})",
    ]
    for index, register in enumerate(args.registers):
        for copy in range(len(COPIES)):
            for position in range(register_widths[index]):
                path = f"{args.instance}.\\{flops[(register, copy, position)]} .Q"
                if inverted[(register, copy, position)]:
                    path = f"~{path}"
                lines.append(f"    {(index * 3 + copy) * 64 + position}: return {path};")
    lines += ["    default: return 1'bx;", "  endcase", "endfunction"]

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"flop map: {flop_total} flops ({sum(inverted.values())} inverted), {protected_bits} "
          f"protected bits in {len(args.registers)} registers, written to {args.out}")


if __name__ == "__main__":
    main()
