#!/usr/bin/env python3
"""List the TMR registers and RAM arrays of the elaborated top level."""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TMR_MODULE = "pgh_tmr_reg"
COPY_MODULE = "pgh_tmr_copy"
ARRAY_MODULES = ("pgh_ram_array_1p", "pgh_ram_array_1r1w")
SCOPE_TYPES = ("BEGIN", "GENBLOCK")


def cells_of(node, prefix, found):
    if isinstance(node, list):
        for item in node:
            cells_of(item, prefix, found)
        return
    if not isinstance(node, dict):
        return
    kind = node.get("type")
    if kind == "CELL":
        found.append((prefix + node["name"], node["modp"]))
        return
    if kind in SCOPE_TYPES and node.get("name"):
        prefix = prefix + node["name"] + "."
    for value in node.values():
        if isinstance(value, (list, dict)):
            cells_of(value, prefix, found)


def instances(tree, top, root):
    modules = {module["addr"]: module for module in tree["modulesp"]}
    start = next(m for m in tree["modulesp"] if m["name"] == top)
    result = []
    pending = [(start["addr"], root)]
    while pending:
        address, path = pending.pop()
        found = []
        cells_of(modules[address].get("stmtsp", []), "", found)
        for name, child in found:
            child_path = f"{path}.{name}"
            result.append((child_path, modules[child]["origName"],
                           modules[address]["origName"]))
            pending.append((child, child_path))
    return sorted(result)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("file_list")
    parser.add_argument("output")
    parser.add_argument("--top", default="pgh_top")
    parser.add_argument("--root", default="tb_pgh_top.u_top")
    parser.add_argument("--verilator", default="verilator")
    arguments = parser.parse_args()

    # Elaborate the top and read its instance tree
    with tempfile.TemporaryDirectory() as folder:
        output = Path(folder) / "top.tree.json"
        command = [arguments.verilator, "--json-only", "--json-only-output", str(output),
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl", "-f", arguments.file_list,
                   "--top-module", arguments.top, "--Mdir", folder]
        run = subprocess.run(command, capture_output=True, text=True)
        if run.returncode != 0:
            sys.stderr.write(run.stdout + run.stderr)
            sys.exit(f"elaboration of {arguments.top} failed")
        tree = json.loads(output.read_text())
    found = instances(tree, arguments.top, arguments.root)

    # Keep registers with all three copies and every array
    paths = {path: module for path, module, _ in found}
    registers = []
    for path, module, owner in found:
        if module != TMR_MODULE:
            continue
        copies = [f"{path}.u_copy_{letter}" for letter in "abc"]
        if any(paths.get(copy) != COPY_MODULE for copy in copies):
            sys.exit(f"{path} does not hold three {COPY_MODULE} copies")
        registers.append((path, owner))
    arrays = [(path, module) for path, module, _ in found if module in ARRAY_MODULES]
    if not registers or not arrays:
        sys.exit("no TMR register or RAM array found")

    # Write one line per target, RAMs with the kind they share with their siblings
    lines = [f"tmr {path} {owner}" for path, owner in registers]
    for path, module in arrays:
        wrapper = path.rsplit(".", 1)[0]
        kind = re.sub(r"\[\d+\]", "", wrapper.split(".", 2)[2])
        lines.append(f"ram {path}.words_q {kind} {module.rsplit('_', 1)[1]}")
    Path(arguments.output).write_text("\n".join(lines) + "\n")
    print(f"{len(registers)} TMR registers and {len(arrays)} RAM arrays in {arguments.top}, "
          f"listed in {arguments.output}")


if __name__ == "__main__":
    main()
