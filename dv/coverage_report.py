#!/usr/bin/env python3
# RTL line and branch coverage summary

import argparse
import collections
import fnmatch
import os
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path, problems):
    """Coverage points of a Verilator coverage file as (fields, count)."""
    points = []
    with open(path, errors="replace") as lines:
        for number, line in enumerate(lines, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                problems.append(f"{path}:{number}: cannot parse: {line[:80]}")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path, problems):
    """Rows of file pattern, line span, kind and reason; a row without a reason is a problem."""
    rows = []
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3].strip():
                problems.append(f"{path}:{number}: needs file, line, kind and reason")
                continue
            try:
                lines = set() if fields[1] == "*" else set(span_lines(fields[1]))
            except ValueError:
                problems.append(f"{path}:{number}: cannot read line span {fields[1]}")
                continue
            rows.append({"file": fields[0], "line": fields[1], "lines": lines,
                         "kind": fields[2], "reason": fields[3], "used": 0})
    return rows


def span_lines(span):
    """Source lines of a span such as 111-117,120."""
    lines = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines += range(int(low), int(high or low) + 1)
    return lines


def excluded(rows, source, line, kind, label):
    for row in rows:
        if not fnmatch.fnmatch(source, row["file"]):
            continue
        if row["line"] != "*" and line not in row["lines"]:
            continue
        if row["kind"] not in ("*", kind, f"{kind} {label}"):
            continue
        row["used"] += 1
        return True
    return False


def cover_name(fields):
    """Name of a cp_ cover point, or None for every other point.

    A cover property is a user point whose label is in the o field. A covergroup bin has
    type covergroup and the hierarchy group.coverpoint.bin, and its point is named
    group.coverpoint.bin when the group carries the prefix, else coverpoint.bin. Ignore
    and illegal bins carry a bin_type and are left out.
    """
    kind = fields.get("t", "")
    if kind == "user" or fields.get("page", "").startswith("v_user"):
        label = fields.get("o", "")
        return label if label.startswith("cp_") else None
    if kind == "covergroup" or fields.get("page", "").startswith("v_covergroup"):
        if fields.get("bin_type"):
            return None
        parts = fields.get("h", "").split(".", 2)
        if len(parts) < 3:
            return None
        group, point, cover_bin = parts
        if group.startswith("cp_"):
            return f"{group}.{point}.{cover_bin}"
        if point.startswith("cp_") or cover_bin.startswith("cp_"):
            return f"{point}.{cover_bin}"
    return None


def plan_names(path):
    """Every literal cp_ name of the test plan, as ``cp_name`` or ``cp_name.bin``."""
    with open(path) as text:
        return set(re.findall(r"``(cp_[A-Za-z0-9_]+(?:\.[A-Za-z0-9_\[\]]+)?)``", text.read()))


def check_runs(folder, expected, problems):
    """Every simulation leaves one non-empty coverage file named after it."""
    names = sorted(name for name in os.listdir(folder) if name.endswith(".dat")) \
        if os.path.isdir(folder) else []
    print(f"coverage: {len(names)} coverage files in {folder}")
    if not names:
        problems.append(f"no coverage files in {folder}")
    for name in names:
        if not os.path.getsize(os.path.join(folder, name)):
            problems.append(f"empty coverage file {name}")
    for run in expected:
        if not any(name.startswith(run + ".") for name in names):
            problems.append(f"no coverage file of {run}")


def main():
    parser = argparse.ArgumentParser(description="Sum line and branch coverage per RTL file.")
    parser.add_argument("data", help="merged coverage file of verilator_coverage --write")
    parser.add_argument("--exclusions", required=True, help="exclusion table with reasons")
    parser.add_argument("--sources", nargs="+", required=True, help="RTL files to judge")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--uncovered", help="write the uncovered points to this file")
    parser.add_argument("--plan", help="test plan whose cp_ names must each be counted")
    parser.add_argument("--runs", help="folder of the coverage files of every simulation")
    parser.add_argument("--expect", nargs="*", default=[],
                        help="simulations that must each have left a coverage file")
    arguments = parser.parse_args()

    problems = []
    if arguments.runs:
        check_runs(arguments.runs, arguments.expect, problems)
    points = []
    if not os.path.isfile(arguments.data) or not os.path.getsize(arguments.data):
        problems.append(f"coverage file {arguments.data} is missing or empty")
    else:
        points = read_points(arguments.data, problems)
        if not points:
            problems.append(f"coverage file {arguments.data} holds no points")
    rows = read_exclusions(arguments.exclusions, problems)
    sources = {os.path.normpath(path) for path in arguments.sources}
    print(f"coverage: {len(points)} points read from {arguments.data}")

    # Merge instances of one source point over every hierarchy and testbench
    hits = collections.defaultdict(int)
    user = collections.defaultdict(int)
    plan_points = collections.defaultdict(lambda: [0, set()])
    for fields, count in points:
        source = os.path.relpath(os.path.normpath(fields.get("f", "")))
        kind = fields.get("t", "")
        name = cover_name(fields)
        if name:
            plan_points[name][0] += count
            plan_points[name][1].add(fields.get("h", ""))
            continue
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            user[(source, int(fields.get("l", 0)), fields.get("o", ""))] += count
            continue
        if source not in sources:
            continue

        # Count a line point on every source line of its block, and a branch point once
        if kind == "line":
            for line in span_lines(fields.get("S", fields["l"])):
                hits[(source, line, "", kind, "")] += count
        elif kind == "branch":
            key = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            hits[key] += count

    # Count each file's points, leaving out the listed exclusions
    totals = {source: {"line": [0, 0], "branch": [0, 0], "excluded": 0} for source in sources}
    uncovered = []
    reached = []
    for (source, line, column, kind, label), count in sorted(hits.items()):
        if excluded(rows, source, line, kind, label):
            totals[source]["excluded"] += 1
            if count:
                reached.append(f"{source}:{line} {kind} {label}".rstrip() + f" {count} times")
            continue
        totals[source][kind][1] += 1
        if count:
            totals[source][kind][0] += 1
        else:
            uncovered.append(f"{source}:{line}{':' + column if column else ''} {kind} {label}".rstrip())

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    # Print every file and the total
    print(f"{'file':32} {'lines':>16} {'branches':>16} {'excluded':>8}")
    line_sum = [0, 0]
    branch_sum = [0, 0]
    for source in sorted(sources):
        counts = totals[source]
        if not counts["line"][1] and not counts["branch"][1] and not counts["excluded"]:
            print(f"{os.path.basename(source):32} no line or branch points")
            continue
        for index in range(2):
            line_sum[index] += counts["line"][index]
            branch_sum[index] += counts["branch"][index]
        flag = "" if min(percent(counts["line"]), percent(counts["branch"])) >= arguments.target \
            else "  below target"
        print(f"{os.path.basename(source):32} "
              f"{counts['line'][0]:5}/{counts['line'][1]:<5} {percent(counts['line']):5.1f}% "
              f"{counts['branch'][0]:5}/{counts['branch'][1]:<5} {percent(counts['branch']):5.1f}% "
              f"{counts['excluded']:8}{flag}")
    print(f"{'total':32} {line_sum[0]:5}/{line_sum[1]:<5} {percent(line_sum):5.1f}% "
          f"{branch_sum[0]:5}/{branch_sum[1]:<5} {percent(branch_sum):5.1f}%")

    # List the exclusions with their reasons
    for row in rows:
        print(f"exclusion {row['file']} line {row['line']} {row['kind']}: {row['used']} points, "
              f"{row['reason']}")
        if not row["used"]:
            problems.append(f"exclusion {row['file']} line {row['line']} matches no point")

    # An excluded point that was reached is shown, because its reason may no longer hold
    for point in reached:
        print(f"excluded point reached: {point}")

    # Print the cover points of the RTL and the testbenches
    for (source, line, label), count in sorted(user.items()):
        print(f"cover {source}:{line} {label}: {count}")

    # Print the cp_ cover points of the test plan, each summed over its instances
    for name, (count, instances) in sorted(plan_points.items()):
        print(f"cover point {name}: {count} in {len(instances)} instances")
        if not count:
            problems.append(f"cover point {name} was never hit")
    if arguments.plan:
        named = plan_names(arguments.plan)
        print(f"coverage: {len(named)} cover points named in {arguments.plan}, "
              f"{len(plan_points)} found in the data")
        for name in sorted(named):
            if not any(point == name or point.startswith(name + ".") for point in plan_points):
                problems.append(f"cover point {name} of the test plan is not in the data")

    if arguments.uncovered:
        with open(arguments.uncovered, "w") as out:
            out.write("\n".join(uncovered) + "\n")
        print(f"coverage: {len(uncovered)} uncovered points written to {arguments.uncovered}")

    # Judge the totals against the target
    for name, pair in (("line", line_sum), ("branch", branch_sum)):
        if percent(pair) < arguments.target:
            problems.append(f"{name} coverage {percent(pair):.1f}% is below {arguments.target:.0f}%")
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"coverage figures: {'failed' if problems else 'passed'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
