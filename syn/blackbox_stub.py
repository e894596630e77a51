#!/usr/bin/env python3
"""Black-box stand-ins in a netlist."""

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


def bits(connection):
    # List the bits of one port connection, most significant first
    connection = connection.strip()
    if connection.startswith("{"):
        return [bit for part in split_top(connection[1:-1]) for bit in bits(part)]
    match = re.fullmatch(r"(\d+)'b([01xz]+)", connection)
    if match:
        value = match.group(2).rjust(int(match.group(1)), "0")
        return [f"1'b{digit}" for digit in value]
    match = re.fullmatch(r"(\\\S+\s|[A-Za-z_][\w$]*)\s*\[(\d+):(\d+)\]", connection)
    if match:
        name, high, low = match.group(1).strip(), int(match.group(2)), int(match.group(3))
        step = -1 if high >= low else 1
        return [f"{name} [{index}]" for index in range(high, low + step, step)]
    match = re.fullmatch(r"(\\\S+|[A-Za-z_][\w$]*)(\s*\[\d+\])?", connection)
    if match:
        # Close an escaped name with a space
        return [match.group(1) + " " + (match.group(2) or "").strip()]
    sys.exit(f"blackbox_stub: cannot split the connection {connection}")


def model_pins(library, module):
    # Read the pin names of one cell of a Liberty file
    with open(library) as handle:
        text = handle.read()
    match = re.search(r'\bcell\s*\(\s*"?' + re.escape(module) + r'"?\s*\)', text)
    if not match:
        sys.exit(f"blackbox_stub: no cell {module} in {library}")
    following = re.search(r'\n\s*cell\s*\(', text[match.end():])
    body = text[match.end():match.end() + following.start()] if following else text[match.end():]
    return set(re.findall(r'\bpin\s*\(\s*"?([\w\[\]]+)"?\s*\)', body))


def connect_bits(netlist, module, library, output):
    # Connect every instance of the module bit by bit to the pins of its timing model,
    # which carries the split ports of the unit's own netlist (<port>_<bit>_)
    pins = model_pins(library, module)
    with open(netlist) as handle:
        text = handle.read()
    instance = re.compile(r"\n  " + module + r" (\S+)\s*\((.*?)\n  \);", re.S)
    count = 0

    def rewrite(match):
        nonlocal count
        count += 1
        connected = set()
        lines = []
        for name, connection in re.findall(r"\.(\w+)\((.*?)\)(?:,\n|\n|$)", match.group(2), re.S):
            port_pins = sorted((pin for pin in pins if re.fullmatch(re.escape(name) + r"(_\d+_)?", pin)),
                               key=lambda pin: int(pin[len(name) + 1:-1]) if pin != name else 0)
            if not port_pins:
                sys.exit(f"blackbox_stub: {match.group(1)}.{name} has no pin in {library}")
            if not connection.strip():
                continue
            wires = bits(connection)
            if port_pins == [name]:
                names = [name]
            else:
                names = [f"{name}_{index}_" for index in range(len(wires) - 1, -1, -1)]
            if len(wires) != len(port_pins) or set(names) != set(port_pins):
                sys.exit(f"blackbox_stub: {match.group(1)}.{name} has {len(wires)} bits, "
                         f"the model {len(port_pins)}")
            lines += [f"    .{pin}({wire})" for pin, wire in zip(names, wires)]
            connected.update(names)
        print(f"blackbox_stub: {match.group(1)} connected to {len(connected)} of the "
              f"{len(pins)} pins of {module}")
        return f"\n  {module} {match.group(1)} (\n" + ",\n".join(lines) + "\n  );"

    text = instance.sub(rewrite, text)
    if count == 0:
        sys.exit(f"blackbox_stub: no instance of {module} in {netlist}")
    with open(output, "w") as handle:
        handle.write(text)


def main():
    arguments = sys.argv[1:]
    tie_low = "--tie-low" in arguments
    if tie_low:
        arguments.remove("--tie-low")
    if arguments and arguments[0] == "--model":
        library, netlist, module, output = arguments[1:5]
        connect_bits(netlist, module, library, output)
        return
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
