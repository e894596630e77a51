#!/usr/bin/env python3
"""Layout report check"""

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
COUNTS = ("cells", "macros", "core_area_um2", "unrouted_nets", "drc_violations", "unconstrained")
SLACKS = ("setup_wns_ns", "setup_tns_ns", "hold_wns_ns", "hold_tns_ns")
RESETS = ("recovery_wns_ns", "removal_wns_ns")
WORDS = ("unit", "parameters", "stage", "parasitics")
NUMBER = re.compile(r"-?\d+(\.\d+)?$")


def read_report(path, misses):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            misses.append(f"{path}:{number}: empty line")
            continue
        key = words[0]
        if key in WORDS:
            figures[key] = " ".join(words[1:])
        elif key in COUNTS or key == "utilization_percent":
            if len(words) != 2 or not NUMBER.match(words[1]):
                misses.append(f"{path}:{number}: unparsed line: {line}")
                continue
            figures[key] = float(words[1])
        elif key in SLACKS:
            if len(words) != 3 or words[1] not in CORNERS or not NUMBER.match(words[2]):
                misses.append(f"{path}:{number}: unparsed line: {line}")
                continue
            figures[(key, words[1])] = float(words[2])
        elif key in RESETS:
            # A unit without asynchronously reset flops has no such check
            if len(words) != 3 or words[1] not in CORNERS or not (
                    words[2] == "none" or NUMBER.match(words[2])):
                misses.append(f"{path}:{number}: unparsed line: {line}")
                continue
            figures[(key, words[1])] = None if words[2] == "none" else float(words[2])
        else:
            misses.append(f"{path}:{number}: unparsed line: {line}")
    return figures


def run_seconds(run, misses, unit):
    # Sum the elapsed times of the flow's stage logs, so that a resumed run counts every stage
    logs = run / "logs" / "ihp-sg13g2" / unit / "base"
    paths = sorted(path for path in logs.glob("[1-6]_*.log") if not path.name.endswith(".tmp.log"))
    names = {path.name for path in paths}
    for stage in ("1_2_yosys.log", "5_2_route.log", "6_report.log"):
        if stage not in names:
            misses.append(f"{logs}: no stage log {stage}")
    seconds = 0.0
    for path in paths:
        times = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.",
                           path.read_text(errors="replace"), re.MULTILINE)
        if not times:
            misses.append(f"{path}: no elapsed time")
        for hours, minutes, secs in times:
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds if paths else None


def tmr_bits(run, misses):
    # Both netlists of the run keep three flops for every bit of every triplicated register
    path = run / "tmr.txt"
    if not path.is_file():
        misses.append(f"{run}: no TMR check {path.name}")
        return None
    results = []
    for line in path.read_text().splitlines():
        match = re.match(r"tmr (\S+): (\d+) registers, (\d+) bits, (\d+) of (\d+) copy flops, (\w+)$",
                         line)
        if match:
            results.append(match)
        elif not line.startswith("MISS "):
            misses.append(f"{path}: unparsed line: {line}")
    if len(results) != 2:
        misses.append(f"{path}: {len(results)} netlists checked, not 2")
        return None
    for match in results:
        if match.group(6) != "kept":
            misses.append(f"{path}: {match.group(1)} {match.group(4)} of {match.group(5)} copy flops")
    if results[0].group(3) != results[1].group(3):
        misses.append(f"{path}: the netlists count different registers")
    return int(results[1].group(3))


def check(run):
    misses = []
    report = run / "pnr_report.txt"
    if not report.is_file():
        return [f"{run}: no report {report.name}"], None
    figures = read_report(report, misses)

    # Every figure present
    expected = list(WORDS) + list(COUNTS) + ["utilization_percent"]
    expected += [(key, corner) for key in SLACKS + RESETS for corner in CORNERS]
    for key in expected:
        if key not in figures:
            misses.append(f"{report}: missing {' '.join(key) if isinstance(key, tuple) else key}")
    if misses:
        return misses, None

    # Signed off after routing
    if figures["stage"] != "6_final":
        misses.append(f"{report}: stage {figures['stage']}, not 6_final")
    if figures["parasitics"] != "extracted":
        misses.append(f"{report}: parasitics {figures['parasitics']}, not extracted")
    for key in ("unrouted_nets", "drc_violations", "unconstrained"):
        if figures[key] != 0:
            misses.append(f"{report}: {key} {figures[key]:.0f}")
    for key in SLACKS + RESETS:
        for corner in CORNERS:
            if figures[(key, corner)] is not None and figures[(key, corner)] < 0:
                misses.append(f"{report}: {key} {corner} {figures[(key, corner)]:.3f}")
    figures["seconds"] = run_seconds(run, misses, figures["unit"])
    figures["tmr_bits"] = tmr_bits(run, misses)
    return misses, figures


def main():
    if len(sys.argv) < 2:
        print("usage: check.py RUN_FOLDER...")
        return 2
    failed = 0
    header = ("unit", "parameters", "cells", "macros", "core mm2", "util %", "setup slow", "tns",
              "setup fast", "tns", "hold slow", "ths", "hold fast", "ths", "recovery slow",
              "removal fast", "drc", "unrouted", "tmr bits", "minutes")
    print(" | ".join(header))
    for folder in sys.argv[1:]:
        run = Path(folder)
        misses, figures = check(run)
        if figures:
            row = [figures["unit"], figures["parameters"], f"{figures['cells']:.0f}",
                   f"{figures['macros']:.0f}", f"{figures['core_area_um2'] / 1e6:.3f}",
                   f"{figures['utilization_percent']:.1f}"]
            for key in ("setup", "hold"):
                for corner in CORNERS:
                    row.append(f"{figures[(key + '_wns_ns', corner)]:.3f}")
                    row.append(f"{figures[(key + '_tns_ns', corner)]:.3f}")
            for key, corner in (("recovery_wns_ns", "slow"), ("removal_wns_ns", "fast")):
                slack = figures[(key, corner)]
                row.append("none" if slack is None else f"{slack:.3f}")
            row += [f"{figures['drc_violations']:.0f}", f"{figures['unrouted_nets']:.0f}",
                    "?" if figures["tmr_bits"] is None else str(figures["tmr_bits"]),
                    "?" if figures["seconds"] is None else f"{figures['seconds'] / 60:.0f}"]
            print(" | ".join(row))
        for miss in misses:
            print(f"MISS {miss}")
        if misses:
            failed += 1
    print(f"pnr: {len(sys.argv) - 1} units checked, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
