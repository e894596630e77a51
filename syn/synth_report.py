#!/usr/bin/env python3
"""Per-unit table of a make synth run."""

import json
import re
import sys
from collections import Counter


def module_key(name):
    return name.lstrip("\\")


def load(prefix, suffix=".stat.json"):
    with open(prefix + suffix) as handle:
        modules = {module_key(k): v for k, v in json.load(handle)["modules"].items()}
    return modules


def totals(modules, name, memo):
    # Sum leaf cells, flops, macros and TMR copy area below one module
    if name in memo:
        return memo[name]
    cells = 0
    flops = 0
    tmr_area = 0.0
    macros = Counter()
    for cell_type, count in modules[name]["num_cells_by_type"].items():
        cell_type = module_key(cell_type)
        if cell_type in modules:
            child = totals(modules, cell_type, memo)
            cells += count * child["cells"]
            flops += count * child["flops"]
            tmr_area += count * child["tmr_area"]
            if cell_type.startswith("pgh_tmr_copy"):
                tmr_area += count * modules[cell_type]["area"]
            for macro, number in child["macros"].items():
                macros[macro] += count * number
        elif cell_type.startswith("RM_IHPSG13_"):
            macros[cell_type] += count
        else:
            cells += count
            if re.match(r"sg13g2_s?df", cell_type):
                flops += count
    memo[name] = {"cells": cells, "flops": flops, "tmr_area": tmr_area, "macros": macros,
                  "area": modules[name].get("area", 0.0)}
    return memo[name]


def model_instances(prefix):
    # Find the instances that the timing run linked to a timing model
    instances = set()
    with open(prefix + ".sta.log") as handle:
        for line in handle:
            match = re.match(r"sta: (\S+) linked to ", line)
            if match:
                instances.add(match.group(1).replace("\\", ""))
    return instances


def endpoint_slacks(prefix):
    # Worst slack and failing endpoints per instance, each endpoint counted in every kept
    # instance above it
    models = model_instances(prefix)
    worst = {}
    failing = Counter()
    pattern = re.compile(r"^(\S+) \(\S+\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((?:MET|VIOLATED)\)")
    with open(prefix + ".endpoints.txt") as handle:
        for line in handle:
            match = pattern.match(line)
            if not match:
                continue
            endpoint, slack = match.group(1).replace("\\", ""), float(match.group(2))
            parts = endpoint.split("/")
            if len(parts) == 1:
                instances = ["(ports)"]
            elif parts[0] in models:
                instances = [parts[0] + " (model)"]
            elif len(parts) == 2:
                instances = ["(own logic)"]
            else:
                instances = [".".join(parts[:depth]) for depth in range(1, len(parts) - 1)]
            for instance in instances + ["(all)"]:
                worst[instance] = min(worst.get(instance, slack), slack)
                if slack < 0:
                    failing[instance] += 1
    if not worst:
        sys.exit(f"synth_report: no endpoint parsed in {prefix}.endpoints.txt")
    return worst, failing


def unconstrained(prefix):
    # Count the unconstrained endpoints and ports that the timing run listed
    count = 0
    with open(prefix + ".checks.txt") as handle:
        for line in handle:
            match = re.match(r"Warning: There (?:is|are) (\d+) ", line)
            if match:
                count += int(match.group(1))
            elif line.strip() and not line.startswith("  "):
                sys.exit(f"synth_report: unparsed line in {prefix}.checks.txt: {line.rstrip()}")
    return count


def instance_types(modules, top):
    # Map each instance below the top to its module
    types = {}
    for name in modules:
        match = re.match(r"(\w+)\$" + re.escape(top) + r"\.(.+)$", name)
        if match and match.group(1) != "pgh_tmr_copy":
            types[match.group(2)] = name
    return types


def blocks(prefix, count, depth=2):
    # Largest blocks below one unit, two levels deep, with loop copies added up
    top = prefix.rstrip("/").split("/")[-1]
    modules = load(prefix, ".cells.json")
    groups = Counter()
    flops = Counter()
    for name, module in modules.items():
        if name == top:
            group = "(own logic)"
        else:
            match = re.match(r"\w+\$" + re.escape(top) + r"\.(.+)$", name)
            if not match:
                continue
            path = re.sub(r"\[\d+\]", "[*]", match.group(1))
            group = ".".join(path.split(".")[:depth])
        for cell_type, number in module["num_cells_by_type"].items():
            cell_type = module_key(cell_type)
            if cell_type in modules or cell_type.startswith("RM_IHPSG13_"):
                continue
            groups[group] += number
            if re.match(r"sg13g2_s?df", cell_type):
                flops[group] += number
    whole = totals(modules, top, {})["cells"]
    if sum(groups.values()) != whole:
        sys.exit(f"synth_report: blocks of {top} add up to {sum(groups.values())}, not {whole}")
    print(f"# {top}: {whole} cells with every module kept")
    print(f"{'block':<36} {'cells':>9} {'flops':>7} {'share':>6}")
    for group, cells in groups.most_common(count):
        print(f"{group:<36} {cells:>9} {flops[group]:>7} {100.0 * cells / whole:>5.1f}%")


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "--blocks":
        for prefix in sys.argv[2:]:
            blocks(prefix, 5)
        return
    if len(sys.argv) < 2:
        sys.exit("usage: synth_report.py [--blocks] <run prefix>...")
    print(f"{'instance':<28} {'cells':>9} {'flops':>7} {'area um2':>12} {'TMR um2':>10} "
          f"{'worst ns':>9} {'fail':>6}  macros")
    problems = []
    for prefix in sys.argv[1:]:
        top = prefix.rstrip("/").split("/")[-1]
        print(f"# {top}")
        modules = load(prefix)
        worst, failing = endpoint_slacks(prefix)
        untimed = unconstrained(prefix)
        if worst["(all)"] < 0:
            problems.append(f"{top} misses timing by {-worst['(all)']:.3f} ns "
                            f"at {failing['(all)']} endpoints")
        if untimed:
            problems.append(f"{top} has {untimed} unconstrained endpoints or ports")
        memo = {}
        rows = sorted(instance_types(modules, top).items()) + [("(whole " + top + ")", top)]
        rows += [(name, None) for name in sorted(worst) if name.endswith(" (model)")]
        rows += [(name, None) for name in ("(own logic)", "(ports)") if name in worst]
        for instance, module in rows:
            if module is None:
                print(f"{instance:<28} {'':>9} {'':>7} {'':>12} {'':>10} {worst[instance]:>9.3f} "
                      f"{failing.get(instance, 0):>6}")
                continue
            total = totals(modules, module, memo)
            slack_key = instance if not instance.startswith("(whole") else None
            if slack_key is None:
                slack = worst["(all)"]
                fails = failing["(all)"]
            else:
                slack = worst.get(slack_key, float("nan"))
                fails = failing.get(slack_key, 0)
            macro_text = ", ".join(f"{count} {name.replace('RM_IHPSG13_', '')}"
                                   for name, count in sorted(total["macros"].items()))
            print(f"{instance:<28} {total['cells']:>9} {total['flops']:>7} {total['area']:>12.0f} "
                  f"{total['tmr_area']:>10.0f} {slack:>9.3f} {fails:>6}  {macro_text}")
    for problem in problems:
        print(f"synth_report: {problem}")
    if problems:
        print("synth_report: FAILED", flush=True)
        sys.exit(1)


if __name__ == "__main__":
    main()
