#!/usr/bin/env python3
# Isolation scenarios in the system scheduling model

import argparse
import math
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pgh_model.matcher import Rules  # noqa: E402
from pgh_model.schedule import (  # noqa: E402
    BIN, LOSS_CAUSES, NUM_PARTITIONS, WARMUP, WINDOW, WINDOW_STEP, Change, PartitionSetup,
    Scenario, lowest_shares, simulate, window_losses)
from isolation_vectors import TRACED_RETIRE_CYCLES, decode_reads, read_vectors, \
    run_vectors  # noqa: E402

WEIGHTS = [4, 1, 2, 4, 8, 1, 2, 4]
HEAVY_WEIGHTS = [1, 5, 1, 1, 1, 1, 1, 1]
ALONE_START = 150_000
HOLD_CYCLES = 3600
DECODE_CYCLES = 1200
NUM_BUFFERS = 16
NUM_ENGINES = 4
TARGET = 0.95

# Windows of the top-level isolation tests
VECTOR_WINDOWS = {"isolation_idle": 30, "isolation_weight": 30}
VECTOR_DEFAULT_WINDOWS = 10
MEAN_COLUMNS = (("share", 6), ("received", 7), ("ready", 9), ("credit", 11), ("starved", 12),
                ("admit", 13), ("quota", 14), ("other", 15), ("own", 16), ("behind", 17),
                ("sense", 18), ("xfer", 19), ("bind", 20), ("verdict", 21),
                ("ready_wait", 22), ("claim_avg", 23), ("held_avg", 25), ("reads", 29))
TABLE_HEADER = "# Model of the top-level run, driven by {vectors}"


def supply(weights, masks):
    """Quotas and reserves sized by weight, as the buffer supply rule gives them."""
    total = sum(weights)
    reserves = []
    for weight, mask in zip(weights, masks):
        engines = min(bin(mask).count("1"), NUM_ENGINES * weight / total)
        reserves.append(max(1, math.ceil(engines * HOLD_CYCLES / DECODE_CYCLES)))
    assert sum(reserves) <= NUM_BUFFERS, f"reserves {reserves} exceed {NUM_BUFFERS} buffers"
    return [reserve + 1 for reserve in reserves], reserves


def build(name, seed, windows, rules=Rules()):
    weights = [4] * 8 if name == "equal" else list(WEIGHTS)
    if name == "heavy":
        weights = list(HEAVY_WEIGHTS)
    masks = [0xF] * 8
    if name == "mask":
        masks[0] = 0x3
    if name == "narrow":
        masks[7] = 0x8
    quotas, reserves = supply(weights, masks)
    if name == "fixed":
        quotas, reserves = [4] * 8, [2] * 8
    partitions = []
    for p in range(NUM_PARTITIONS):
        partitions.append(PartitionSetup(
            weight=weights[p], mask=masks[p], quota=quotas[p], reserve=reserves[p],
            contexts=4 if p == 0 else 16, hard_limit=8 if p == 0 else 20, soft_limit=60,
            dead=p == 0, retries=7 if name == "retries" else 0))
    changes = []
    if name == "idle":
        changes.append(Change(partition=4, start=WARMUP + 150_000, stop=WARMUP + 300_000))
    if name == "alone":
        for p in range(1, NUM_PARTITIONS):
            changes.append(Change(partition=p, start=WARMUP + ALONE_START, stop=1 << 40))
    if name == "weight":
        for p, q in ((4, 5), (5, 4)):
            changes.append(Change(partition=p, start=WARMUP + 150_000, weight=weights[q],
                                  quota=quotas[q], reserve=reserves[q]))
    return Scenario(name, partitions, changes, windows, seed, rules)


def report_alone(system):
    """Print the engines that partition 0 keeps busy once every other partition has drained."""
    first = (WARMUP + ALONE_START + WINDOW) // BIN
    last = system.cycle // BIN
    busy = sum(system.busy_bins.get(b, [0] * NUM_PARTITIONS)[0] for b in range(first, last))
    others = sum(sum(system.busy_bins.get(b, [0] * NUM_PARTITIONS)[1:]) for b in range(first, last))
    print(f"  partition 0 alone from cycle {first * BIN} to {last * BIN}: "
          f"{busy / ((last - first) * BIN):.2f} engines busy, others {others} engine cycles",
          flush=True)


def numbers(text):
    return [int(v) for v in text.split(",")]


def read_table(path):
    return read_table_lines(Path(path).read_text().splitlines())


def read_table_lines(lines):
    """Part records of a breakdown table, keyed by window and partition."""
    rows = {}
    for line in lines:
        fields = line.split()
        # Run logs prefix every line with the test name
        if len(fields) > 1 and fields[0].endswith(":"):
            fields = fields[1:]
        if not fields or fields[0] != "part":
            continue
        rows[(int(fields[2]), int(fields[3]))] = fields
    return rows


def lowest_judged(rows):
    judged = [(float(f[6]), w, p) for (w, p), f in rows.items() if p != 0 and f[5] == "1"]
    return min(judged) if judged else None


def compare_tables(model, top):
    """Print the judged shares of both tables side by side and return the largest difference."""
    largest = 0.0
    windows = sorted({w for w, _ in model} & {w for w, _ in top})
    print("  window  " + " ".join(f"  p{p} model/top" for p in range(1, NUM_PARTITIONS)))
    for w in windows:
        cells = []
        for p in range(1, NUM_PARTITIONS):
            m, t = model.get((w, p)), top.get((w, p))
            if m is None or t is None or m[5] != "1" or t[5] != "1":
                cells.append("          -   ")
                continue
            difference = float(m[6]) - float(t[6])
            largest = max(largest, abs(difference))
            cells.append(f"{float(m[6]):6.1f}/{float(t[6]):5.1f} ")
        print(f"  {w:6d}  " + " ".join(cells))

    # Mean breakdown per partition over the windows of both tables
    print("  partition  table " + " ".join(f"{name:>9s}" for name, _ in MEAN_COLUMNS))
    for p in range(NUM_PARTITIONS):
        for name, rows in (("model", model), ("top", top)):
            values = [[float(rows[(w, p)][k]) for _, k in MEAN_COLUMNS]
                      for w in windows if (w, p) in rows]
            if not values:
                continue
            means = [sum(column) / len(column) for column in zip(*values)]
            print(f"  {p:9d}  {name:5s} " + " ".join(f"{v:9.1f}" for v in means))
    return largest


def top_table(args, test):
    for path in (args.tables / f"top_{test}.txt", args.top / f"{test}.log"):
        if path.exists():
            rows = read_table(path)
            if rows:
                return path, rows
    return None, None


def run_vector_files(args):
    failed = 0
    for path in args.vectors:
        begun = time.time()
        vectors = read_vectors(path)
        test = vectors.name
        print(f"{test}: {sum(len(d) for d in vectors.descriptors.values())} descriptors "
              f"from {path}", flush=True)
        decode_reads(vectors, path.with_suffix(".reads.json"),
                     progress=lambda text: print(f"{test}: {text}", flush=True))
        windows = VECTOR_WINDOWS.get(test, VECTOR_DEFAULT_WINDOWS)
        if args.spread_channels:
            for p, items in vectors.descriptors.items():
                for d in items:
                    d.channel = (d.index + p) % 8

        # Run every retirement time, and keep the table of the first
        lowest = []
        for n, retire in enumerate(args.retire_cycles):
            trace = None
            if args.trace and n == 0:
                args.tables.mkdir(parents=True, exist_ok=True)
                trace = (args.tables / f"model_{test}.trace").open("w")
            system = run_vectors(vectors, windows, args.rules, test=test, retire_cycles=retire,
                                 in_order=not args.retire_any, contexts=args.contexts,
                                 rings=args.rings, trace=trace)
            if trace is not None:
                trace.close()
                print(f"{test}: event trace written to {trace.name}", flush=True)
            lines = system.table(windows)
            rows = read_table_lines(lines)
            low = lowest_judged(rows)
            if low is None:
                print(f"{test}: no judged window with retirement after {retire} cycles")
                failed += 1
                continue
            lowest.append(low)
            judged = len({w for (w, _), fields in rows.items() if fields[5] == "1"})
            print(f"{test}: retirement after {retire} cycles, {judged} of {windows} windows "
                  f"judged, model lowest share {low[0]:.1f}% (partition {low[2]}, window "
                  f"{low[1]}), {time.time() - begun:.1f} s", flush=True)
            if n == 0:
                model = rows
                out = args.tables / f"model_{test}.txt"
                out.parent.mkdir(parents=True, exist_ok=True)
                header = TABLE_HEADER.format(vectors=path) + f", retirement after {retire} cycles"
                holds = system.hold_lines()
                for line in holds:
                    print(f"{test}: {line}")
                out.write_text("\n".join([header] + [f"# {line}" for line in holds] + lines)
                               + "\n")
                print(f"{test}: breakdown written to {out}", flush=True)
        if not lowest:
            continue
        if len(lowest) > 1:
            print(f"{test}: model lowest share from {min(lowest)[0]:.1f}% to "
                  f"{max(lowest)[0]:.1f}% over {len(lowest)} retirement times", flush=True)

        # Compare the first table with the top-level one
        top_path, top = top_table(args, test)
        if top is None:
            print(f"{test}: no top-level table in {args.tables} or {args.top}, not compared")
            failed += 1
            continue
        largest = compare_tables(model, top)
        top_lowest = lowest_judged(top)
        print(f"{test}: top-level lowest share {top_lowest[0]:.1f}% (partition {top_lowest[2]}, "
              f"window {top_lowest[1]}) in {top_path}, lowest differs by "
              f"{lowest[0][0] - top_lowest[0]:+.1f} points, largest window difference "
              f"{largest:.1f} points", flush=True)
        if abs(lowest[0][0] - top_lowest[0]) > 1.0 or largest > 2.0:
            failed += 1
    print(f"{failed} vector runs not compared, or outside one point of the lowest or two points "
          "of any share")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Weighted engine shares with partition 0 in soft decode")
    parser.add_argument("scenarios", nargs="*",
                        default=["weighted", "equal", "mask", "idle", "weight", "fixed"],
                        help="also heavy (weight 5 among weight 1), narrow (partition 7 on "
                        "engine 3 only), retries (partition 0 with seven retries) and alone "
                        "(partitions 1 to 7 stop, figure only)")
    parser.add_argument("--seeds", type=int, default=5)
    parser.add_argument("--windows", type=int, default=20)
    parser.add_argument("--losses", action="store_true",
                        help="print the loss of every judged partition in every judged window")
    parser.add_argument("--rules", default="", type=Rules.parse,
                        help="rules beyond those built, for example short_hold,round_bonus=16")
    parser.add_argument("--vectors", nargs="+", type=Path,
                        help="drive the model from top-level vector files instead of scenarios")
    parser.add_argument("--tables", type=Path, default=Path("build/top/isolation"),
                        help="folder for model_<test>.txt, compared with top_<test>.txt there")
    parser.add_argument("--top", type=Path, default=Path("build/top/runs"),
                        help="folder of the top-level run logs, used without top_<test>.txt")
    parser.add_argument("--retire-cycles", default=[TRACED_RETIRE_CYCLES], type=numbers,
                        help="cycles from decode end to retirement, several separated by commas")
    parser.add_argument("--spread-channels", action="store_true",
                        help="move descriptor k of partition p to channel (k + p) mod 8")
    parser.add_argument("--trace", action="store_true",
                        help="write the events of the first run to model_<test>.trace")
    parser.add_argument("--retire-any", action="store_true",
                        help="retire a context as soon as it finishes, not in descriptor order")
    parser.add_argument("--contexts", type=numbers, default=None,
                        help="host contexts of partitions 0 to 7 instead of those of the vectors")
    parser.add_argument("--rings", type=numbers, default=None,
                        help="ring entries of partitions 0 to 7 instead of those of the vectors")
    args = parser.parse_args()
    if args.vectors:
        return run_vector_files(args)

    failed = 0
    for name in args.scenarios:
        for seed in range(1, args.seeds + 1):
            begun = time.time()
            scenario = build(name, seed, args.windows, args.rules)
            system, results = simulate(scenario)
            if name == "alone":
                print(f"{name} seed {seed}: {time.time() - begun:.1f} s", flush=True)
                report_alone(system)
                continue
            judged = sum(1 for result in results if result[3] is not None)
            lowest = lowest_shares(results)
            print(f"{name} seed {seed}: {judged} of {len(results)} windows judged, "
                  f"{time.time() - begun:.1f} s", flush=True)
            worst = min(share for share, _ in lowest.values())
            zero = lowest_shares(results, partitions=[0])
            if zero:
                print(f"  partition 0 weight {scenario.partitions[0].weight:2d}: lowest share "
                      f"{100 * zero[0][0]:5.1f}% in window {zero[0][1]}, highest "
                      f"{100 * max(r[3][0] for r in results if r[3]):5.1f}%")
            # Print the losses of every judged window, or of the lowest share only
            table = window_losses(system, results)
            if not args.losses:
                table = [min(table, key=lambda row: row[2])] if table else []
            print("  window partition  share  shortfall  " + "  ".join(
                f"{cause:>11s}" for cause in LOSS_CAUSES))
            for k, p, share, shortfall, causes in table:
                print(f"  {k:6d} {p:9d} {100 * share:5.1f}% {shortfall:10.0f}  " + "  ".join(
                    f"{causes[cause]:11.0f}" for cause in LOSS_CAUSES))
            for p, (share, window) in sorted(lowest.items()):
                first = WARMUP + window * WINDOW_STEP
                print(f"  partition {p} weight {scenario.partitions[p].weight:2d}: lowest share "
                      f"{100 * share:5.1f}% in window {window} (cycles {first} to "
                      f"{first + WINDOW})")
            # Show how far below zero the deficits went, in rounds of each weight
            print("  lowest deficit in rounds: " + " ".join(
                f"{low / (256 * system.settings[p].weight):.1f}"
                for p, low in enumerate(system.lowest_deficit)))
            if name != "fixed" and (worst < TARGET or judged < 10):
                failed += 1
            print(f"  lowest {100 * worst:5.1f}%", flush=True)
    print(f"{failed} scenario runs below {100 * TARGET:.0f}%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
