#!/usr/bin/env python3
# Event traces of an isolation run, top level against the system model

import argparse
import bisect
import heapq
import sys
from collections import defaultdict, deque
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from isolation_vectors import NUM_CHANNELS, NUM_PARTITIONS, read_vectors, \
    unpack_ranks  # noqa: E402

NUM_BUFFERS = 16
# Judged span, and the cycles left at the end of the shorter trace for reads to finish
FIRST = 50_000
SETTLE = 20_000

# The buffer unit releases a read's claim at the last column of its engine load, 151 cycles
# after the load handshake. The model handles the release at the next slot.
RELEASE_AFTER_LOAD = 151
DECISION_PERIOD = 12

PHASES = ("queued", "reading", "ready", "engine", "retiring")

# Steps from the verdict to the decode start, per read
STEPS = ("free", "grant", "fill", "length", "start")


def read_trace(path):
    events = []
    with open(path) as lines:
        for line in lines:
            fields = line.split()
            if len(fields) > 2 and fields[1] == "ranks":
                events.append((int(fields[0]), fields[1], unpack_ranks(fields[2])))
            elif len(fields) > 1:
                events.append((int(fields[0]), fields[1], [int(v) for v in fields[2:]]))
    events.sort(key=lambda event: event[0])
    return events


def percentile(values, fraction):
    ordered = sorted(values)
    return ordered[min(int(fraction * len(ordered)), len(ordered) - 1)] if ordered else 0


def mean(values):
    return sum(values) / len(values) if values else 0.0


class Trace:
    """Per-descriptor times and per-channel issue choices of one trace."""

    def __init__(self, path, side, vectors, end=None):
        self.side = side
        self.events = [event for event in read_trace(path) if end is None or event[0] < end]
        self.last = (end if end is not None else self.events[-1][0]) - SETTLE
        self.index = {p: {(d.channel, d.die, d.block, d.page, d.codeword): d.index for d in items}
                      for p, items in vectors.descriptors.items()}
        self.quota = [vectors.partitions[p].quota for p in range(NUM_PARTITIONS)]
        self.mask = [vectors.partitions[p].mask for p in range(NUM_PARTITIONS)]
        self.reserve = [vectors.partitions[p].reserve for p in range(NUM_PARTITIONS)]
        self.follow()

    def follow(self):
        times = defaultdict(dict)
        owner = {}
        queued_at = {}
        engine_jobs = defaultdict(deque)
        retired_at = defaultdict(dict)
        load_times = defaultdict(list)
        report_times = defaultdict(list)
        waiting = defaultdict(dict)
        claims = [0] * NUM_PARTITIONS
        releases = []
        last_choice = {}
        self.takes = 0
        self.round_robin = 0
        for time, kind, fields in self.events:
            # Return the claims whose loads have ended
            while releases and releases[0][0] <= time:
                claims[heapq.heappop(releases)[1]] -= 1

            if kind == "queued":
                channel, p, x, step = fields
                waiting[channel][x] = p
                if step == 0:
                    queued_at[(p, x)] = time
            elif kind == "issue":
                channel, p, x, step = fields[:4]
                key = (p, self.index[p][(channel, *fields[4:8])])
                if step == 0 and (p, x) in queued_at:
                    times[key]["queued"] = queued_at.pop((p, x))
                times[key].setdefault("issue", time)
                times[key]["reads"] = times[key].get("reads", 0) + 1
                owner[(p, x)] = key
                self.judge_choice(time, channel, p, waiting[channel], claims, last_choice)
                waiting[channel].pop(x, None)
                claims[p] += 1
            elif kind == "verdict":
                p, x = fields[2], fields[3]
                times[owner[(p, x)]]["verdict"] = time
            elif kind == "load":
                engine, p, x = fields[0], fields[2], fields[3]
                engine_jobs[engine].append((p, x))
                times[owner[(p, x)]]["load"] = time
                load_times[engine].append(time)
                release = time + RELEASE_AFTER_LOAD
                if self.side == "model":
                    release = -(-release // DECISION_PERIOD) * DECISION_PERIOD
                heapq.heappush(releases, (release, p))
            elif kind == "usage":
                engine = fields[0]
                p, x = engine_jobs[engine].popleft()
                times[owner[(p, x)]]["end"] = time
                report_times[engine].append(time)
            elif kind == "retired":
                p, count = fields
                retired_at[p][count - 1] = time
        for (p, index), item in times.items():
            if index in retired_at[p]:
                item["retired"] = retired_at[p][index]
        self.times = times
        self.retired_at = retired_at
        self.load_times = load_times
        self.report_times = report_times
        self.follow_loads()

    def follow_loads(self):
        """Times of every read from its verdict through the slots and its engine load."""
        slots = []
        verdicts = {}
        filling = defaultdict(deque)
        reads = []
        for time, kind, fields in self.events:
            if kind == "slot":
                slots.append((time, fields[0]))
            elif kind == "verdict":
                verdicts[(fields[2], fields[3])] = time
            elif kind == "load":
                engine, p, x = fields[0], fields[2], fields[3]
                read = {"partition": p, "verdict": verdicts.pop((p, x), None), "load": time}
                reads.append(read)
                filling[engine].append(read)
            elif kind in ("fill", "filled", "start"):
                engine = fields[0]
                pending = [r for r in filling[engine] if kind not in r]
                if pending:
                    pending[0][kind] = time
                if kind == "start":
                    while filling[engine] and "start" in filling[engine][0]:
                        filling[engine].popleft()
        times = [t for t, _ in slots]
        for read in reads:
            if read["verdict"] is None:
                continue

            # Find the first slot after the verdict with an engine of the mask free
            first = bisect.bisect_right(times, read["verdict"])
            mask = self.mask[read["partition"]]
            for k in range(first, len(slots)):
                if slots[k][1] & mask:
                    read["free"] = slots[k][0]
                    break

            # Find the slot that granted the read, one period before its command
            k = bisect.bisect_right(times, read["load"] - DECISION_PERIOD) - 1
            if k >= 0:
                read["grant"] = slots[k][0]
        self.reads = reads

    def load_steps(self, p):
        """Mean cycles of each step from verdict to decode start of partition p's reads."""
        spans = defaultdict(list)
        for read in self.reads:
            if read["partition"] != p or not FIRST <= (read["verdict"] or -1) < self.last:
                continue
            marks = [read.get(name) for name in ("verdict", "free", "grant", "fill", "filled",
                                                 "start")]
            if None in marks:
                continue
            for name, start, stop in zip(STEPS, marks, marks[1:]):
                spans[name].append(stop - start)
        return {name: mean(spans[name]) for name in STEPS}, len(spans["free"])

    def credit(self):
        """Per partition, the fraction of slots with credit and the mean rank at the sample."""
        ranks = [fields for time, kind, fields in self.events
                 if kind == "ranks" and FIRST <= time < self.last]
        count = max(len(ranks), 1)
        return [(sum(r[p] > 0 for r in ranks) / count, sum(r[p] for r in ranks) / count)
                for p in range(NUM_PARTITIONS)]

    def engine_gaps(self):
        """Cycles from every usage report to the next decode start on the same engine."""
        starts = defaultdict(list)
        for time, kind, fields in self.events:
            if kind == "start" and FIRST <= time < self.last:
                starts[fields[0]].append(time)
        gaps = []
        for engine, reports in self.report_times.items():
            following = starts[engine]
            for report in reports:
                k = bisect.bisect_left(following, report)
                if FIRST <= report < self.last and k < len(following):
                    gaps.append(following[k] - report)
        return gaps

    def judge_choice(self, time, channel, p, waiting, claims, last_choice):
        """Count the issues that take the first eligible partition after the previous one."""
        if not FIRST <= time < self.last:
            last_choice[channel] = p
            return
        others = sum(self.reserve)
        eligible = {q for q in set(waiting.values())
                    if claims[q] < self.quota[q]
                    and claims[q] + others - self.reserve[q] < NUM_BUFFERS}
        self.takes += 1
        if channel in last_choice:
            pointer = (last_choice[channel] + 1) % NUM_PARTITIONS
            first = next(((pointer + n) % NUM_PARTITIONS for n in range(NUM_PARTITIONS)
                          if (pointer + n) % NUM_PARTITIONS in eligible), None)
            self.round_robin += first == p
        last_choice[channel] = p

    def phases(self, p):
        """Mean cycles of the single-read descriptors of partition p issued in the judged span."""
        spans = defaultdict(list)
        for (q, index), item in self.times.items():
            if q != p or item["reads"] > 1 or not FIRST <= item.get("issue", -1) < self.last:
                continue
            for name, start, stop in (("queued", "queued", "issue"),
                                      ("reading", "issue", "verdict"),
                                      ("ready", "verdict", "load"), ("engine", "load", "end"),
                                      ("retiring", "end", "retired")):
                if start in item and stop in item:
                    spans[name].append(item[stop] - item[start])
        return {name: mean(spans[name]) for name in PHASES}, len(spans["reading"])

    def retirement(self):
        """Cycles from the last decode to retirement of descriptors that no older one held back."""
        latencies = []
        for (p, index), item in self.times.items():
            if "end" not in item or "retired" not in item or not FIRST <= item["end"] < self.last:
                continue
            if item["end"] >= self.retired_at[p].get(index - 1, 0):
                latencies.append(item["retired"] - item["end"])
        return latencies

    def grant_delays(self):
        """Cycles from a decode's report to the next load of the same engine."""
        delays = []
        for engine, reports in self.report_times.items():
            loads = self.load_times[engine]
            for k in range(1, min(len(reports), len(loads) - 1)):
                if FIRST <= reports[k - 1] < self.last:
                    delays.append(loads[k + 1] - reports[k - 1])
        return delays


def print_partition_means(traces, names, means, form):
    """Print one row a partition and trace of the means that means(trace, p) returns."""
    print("  partition  side    reads " + " ".join(f"{name:>9s}" for name in names))
    for p in range(NUM_PARTITIONS):
        for trace in traces:
            values, count = means(trace, p)
            print(f"  {p:9d}  {trace.side:5s} {count:7d} "
                  + " ".join(f"{values[name]:9{form}}" for name in names))


def main():
    parser = argparse.ArgumentParser(description="Compare the event traces of an isolation run")
    parser.add_argument("--vectors", type=Path, required=True)
    parser.add_argument("--top", type=Path, required=True, help="trace of the testbench (+trace)")
    parser.add_argument("--model", type=Path, required=True,
                        help="trace of simulate_isolation.py --trace")
    args = parser.parse_args()

    vectors = read_vectors(args.vectors, keep_pages=False)
    sides = (("top", args.top), ("model", args.model))
    for side, path in sides:
        if not path.exists():
            print(f"no {side} trace at {path}")
            return 1

    # Cut both traces where the shorter one ends, because the model stops after its windows
    end = min(read_trace(path)[-1][0] for _, path in sides) + 1
    traces = []
    for side, path in sides:
        print(f"reading the {side} trace {path} up to cycle {end}", flush=True)
        traces.append(Trace(path, side, vectors, end))

    # Print the phases of every partition's descriptors
    print(f"mean cycles per descriptor with one read, issued from cycle {FIRST} to "
          f"{traces[0].last}")
    print_partition_means(traces, PHASES, Trace.phases, ".0f")

    # Print the steps from verdict to decode start
    print("mean cycles per read from the verdict to the first slot with a free engine of its "
          "mask, to its grant slot, to the first column taken by the engine, to the last, and "
          "to the decode start")
    print_partition_means(traces, STEPS, Trace.load_steps, ".1f")
    print("slots with credit and mean rank at the sample")
    credits = [trace.credit() for trace in traces]
    for trace, values in zip(traces, credits):
        print(f"  {trace.side:5s} " + " ".join(f"p{p} {100 * share:5.1f}% {rank:8.0f}"
                                                for p, (share, rank) in enumerate(values)))
    for trace in traces:
        gaps = trace.engine_gaps()
        print(f"{trace.side}: next decode start {percentile(gaps, 0.5)} cycles after a usage "
              f"report (median of {len(gaps)}, 90% {percentile(gaps, 0.9)})")

    # Print the timing rules that the model takes as given
    for trace in traces:
        latencies = trace.retirement()
        delays = trace.grant_delays()
        print(f"{trace.side}: retirement {percentile(latencies, 0.5)} cycles after the last decode "
              f"(10% {percentile(latencies, 0.1)}, 90% {percentile(latencies, 0.9)}, "
              f"{len(latencies)} descriptors), next load of an engine {percentile(delays, 0.5)} "
              f"cycles after its report (median of {len(delays)})")
        print(f"{trace.side}: {trace.round_robin} of {trace.takes} channel issues take the first "
              "partition after the previous one that had a queued read and could claim")
    return 0


if __name__ == "__main__":
    sys.exit(main())
