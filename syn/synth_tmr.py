#!/usr/bin/env python3
"""TMR copies in a netlist"""

import re
import sys
from collections import Counter, defaultdict

COPIES = ("a", "b", "c")
FLOP = re.compile(r"sg13g2_s?df")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "always"}
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(\\\S+|[\w$\[\]]+)\s*\(")
COPY_MODULE = re.compile(r"^pgh_tmr_copy\$[^.]+\.(.+)\.u_copy_([abc])$")
COPY_FLOP = re.compile(r"^(.+)/u_copy_([abc])/[^/]+$")


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def registers(rtlil):
    # Width of every triplicated register of the elaborated design, by its path below the top
    widths = {}
    module = None
    modules = 0
    with open(rtlil) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "module":
                modules += 1
                match = re.match(r"pgh_tmr_reg\$[^.]+\.(.+)$", unescape(words[1]))
                module = match.group(1) if match else None
            elif module is not None and words[0] == "wire" and words[-1] == "\\d_i":
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                widths[module] = width
            elif line.startswith("end") and module is not None:
                if module not in widths:
                    sys.exit(f"synth_tmr: no d_i port in pgh_tmr_reg {module} of {rtlil}")
                module = None
    if modules == 0:
        sys.exit(f"synth_tmr: no module in {rtlil}")
    return widths


def netlist_flops(path):
    # Flops of each copy, from kept copy modules or from the instance names of a flat netlist
    flops = Counter()
    module_flops = Counter()
    instances = Counter()
    module = None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "module":
                module = unescape(words[1].split("(")[0])
                module_flops[module] += 0
                continue
            if words[0] in KEYWORDS:
                continue
            match = INSTANCE.match(line)
            if not match:
                continue
            cell, name = unescape(match.group(1)), unescape(match.group(2))
            instances[cell] += 1
            if not FLOP.match(cell):
                continue
            module_flops[module] += 1
            flat = COPY_FLOP.match(name)
            if flat:
                flops[(flat.group(1).replace("/", "."), flat.group(2))] += 1
    for module, count in module_flops.items():
        match = COPY_MODULE.match(module)
        if not match:
            continue
        if instances[module] != 1:
            sys.exit(f"synth_tmr: copy module {module} placed {instances[module]} times in {path}")
        flops[(match.group(1), match.group(2))] += count
    return flops


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: synth_tmr.py ELABORATED.rtlil NETLIST.v...")
    widths = registers(sys.argv[1])
    bits = sum(widths.values())
    failed = 0
    for netlist in sys.argv[2:]:
        flops = netlist_flops(netlist)
        misses = []
        found = defaultdict(dict)
        for (register, copy), count in flops.items():
            found[register][copy] = count
        for register, width in sorted(widths.items()):
            for copy in COPIES:
                count = found.get(register, {}).get(copy, 0)
                if count != width:
                    misses.append(f"{register} copy {copy}: {count} flops for {width} bits")
        for register in sorted(set(found) - set(widths)):
            misses.append(f"{register}: copies in the netlist but no such register")
        for miss in misses[:20]:
            print(f"MISS {netlist}: {miss}")
        if len(misses) > 20:
            print(f"MISS {netlist}: {len(misses) - 20} more")
        copied = sum(min(count, widths.get(register, 0)) for (register, _), count in flops.items())
        verdict = "FAILED" if misses else "kept"
        print(f"tmr {netlist}: {len(widths)} registers, {bits} bits, {copied} of {3 * bits} copy "
              f"flops, {verdict}")
        failed += bool(misses)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
