#!/usr/bin/env python3
"""Empty module for a black box, from its first instance in a netlist."""

import re
import sys


def width(connection):
    # Count the bits of one port connection
    connection = connection.strip()
    if connection.startswith("{"):
        return sum(width(part) for part in split_top(connection[1:-1]))
    match = re.match(r"(\d+)'[bhd]", connection)
    if match:
        return int(match.group(1))
    match = re.search(r"\[(\d+):(\d+)\]$", connection)
    if match:
        return abs(int(match.group(1)) - int(match.group(2))) + 1
    return 1


def split_top(text):
    parts, depth, current = [], 0, ""
    for char in text:
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
            continue
        depth += char == "{"
        depth -= char == "}"
        current += char
    if current.strip():
        parts.append(current)
    return parts


def main():
    arguments = sys.argv[1:]
    tie_low = "--tie-low" in arguments
    if tie_low:
        arguments.remove("--tie-low")
    netlist, module, output = arguments[:3]
    with open(netlist) as handle:
        text = handle.read()
    match = re.search(r"\n  " + module + r" \S+\s*\((.*?)\n  \);", text, re.S)
    if not match:
        sys.exit(f"blackbox_stub: no instance of {module} in {netlist}")
    ports = re.findall(r"\.(\w+)\((.*?)\)(?:,\n|\n|$)", match.group(1), re.S)
    lines = [f"module {module} ("]
    lines.append(",\n".join(f"  {name}" for name, _ in ports))
    lines.append(");")
    for name, connection in ports:
        direction = "output" if name.endswith("_o") else "input"
        bits = width(connection)
        lines.append(f"  {direction} [{bits - 1}:0] {name};" if bits > 1 else f"  {direction} {name};")
        if tie_low and direction == "output":
            lines.append(f"  assign {name} = {bits}'b0;")
    lines.append("endmodule")
    with open(output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"blackbox_stub: {module} with {len(ports)} ports")


if __name__ == "__main__":
    main()
