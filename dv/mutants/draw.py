#!/usr/bin/env python3
"""Draw mutant lines for one unit."""

import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"

# Fixed operator list: class, pattern, replacement (first match in the line is mutated)
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("control", r"if \(!", "if ("),
    ("datapath", r" \+ ", " - "),
    ("datapath", r" - ", " + "),
    ("datapath", r" \^ ", " | "),
    ("datapath", r" & ", " | "),
    ("datapath", r"<<", ">>"),
    ("datapath", r"~", ""),
]

SKIP = re.compile(r"^\s*//|PGH_ASSERT|PGH_COVER|\$display|\$error|localparam|parameter|import|`include")


# Width expressions of size casts, such as (Width + 1)'(value), are never mutated
CAST = re.compile(r"\([^()]*\)'")


def mutate(text, wanted_class):
    casts = [match.span() for match in CAST.finditer(text)]
    for op_class, pattern, replacement in OPERATORS:
        if op_class != wanted_class:
            continue
        for match in re.finditer(pattern, text):
            if not any(start <= match.start() < end for start, end in casts):
                return text[:match.start()] + replacement + text[match.end():]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("--file", help="draw only from this file of the unit's list, such as a shared module")
    args = parser.parse_args()

    # List the unit's own files
    listed = (ROOT / f"rtl/pgh_{args.unit}.f").read_text().split()
    own = [f for f in listed if re.fullmatch(rf"rtl/pgh_{args.unit}[a-z_]*\.sv", f) and not f.endswith("_pkg.sv")]
    if args.file:
        own = [f for f in listed if f == args.file]
    if not own:
        raise SystemExit(f"no RTL files for unit {args.unit}")

    rows = [line for line in TABLE.read_text().splitlines() if line.startswith("M")]
    next_id = max((int(r.split("\t")[0][1:]) for r in rows), default=0) + 1
    drawn = {(r.split("\t")[3], r.split("\t")[4]) for r in rows}

    # Draw each class with shuf over its candidate lines
    for op_class, wanted in (("control", (args.count + 1) // 2), ("datapath", args.count // 2)):
        candidates = []
        for file in own:
            checker = 0
            macro_depth = 0
            for number, text in enumerate((ROOT / file).read_text().split("\n"), 1):
                # Skip simulation-only checker blocks, which no synthesized design contains
                if re.match(r"\s*`ifn?def", text):
                    checker += 1 if checker or "SYNTHESIS" in text else 0
                elif checker and re.match(r"\s*`endif", text):
                    checker -= 1

                # Skip the continuation lines of an assertion macro
                continued = macro_depth > 0
                if continued or re.search(r"`PGH_(ASSERT|COVER)", text):
                    macro_depth += text.count("(") - text.count(")")
                    macro_depth = max(macro_depth, 0)
                if continued or checker or SKIP.search(text) or (file, str(number)) in drawn:
                    continue
                if mutate(text, op_class) is not None:
                    candidates.append(f"{file}:{number}")
        picked = subprocess.run(["shuf", "-n", str(wanted)], input="\n".join(candidates) + "\n",
                                capture_output=True, text=True, check=True).stdout.split()
        for entry in picked:
            file, number = entry.rsplit(":", 1)
            text = (ROOT / file).read_text().split("\n")[int(number) - 1]
            row = [f"M{next_id:02d}", op_class, args.unit, file, number, text, mutate(text, op_class),
                   f"test-{args.unit}"]
            with TABLE.open("a") as table:
                table.write("\t".join(row) + "\n")
            print(f"drew M{next_id:02d} ({op_class}) {file}:{number}")
            next_id += 1


if __name__ == "__main__":
    main()
