#!/usr/bin/env python3
# Matcher test vectors

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pgh_model.matcher import (  # noqa: E402
    BOOKING_MAX,
    DECISION_PERIOD,
    DEFICIT_MAX,
    DEFICIT_MIN,
    NUM_CHANNELS,
    NUM_ENGINES,
    NUM_PARTITIONS,
    QUANTUM,
    ROUND_STEP,
    PartitionSettings,
    SlotMatcher,
    check_matching,
    decide,
    max_cost,
)

RANK_MIN = DEFICIT_MIN - BOOKING_MAX
RANK_MAX = DEFICIT_MAX
LOAD_CYCLES = 148 + 12
MAX_READY_PER_SLOT = 3

# Core size of the second random run, the formal harness's size
SMALL_CHANNELS = 3
SMALL_ENGINES = 2


def pack_request(request):
    word = 0
    for i in range(NUM_CHANNELS):
        for j in range(NUM_ENGINES):
            if request[i][j]:
                word |= 1 << (i * NUM_ENGINES + j)
    return word


def core_line(start, request, value):
    accepted = decide(request, value, start)
    assert not check_matching(request, accepted)
    values = " ".join(str(value[i][j]) for i in range(NUM_CHANNELS) for j in range(NUM_ENGINES))
    engines = " ".join(str(a) for a in accepted)
    return f"{start} {pack_request(request):08x} {values} {engines}\n"


def matrix(pairs, values=None):
    request = [[0] * NUM_ENGINES for _ in range(NUM_CHANNELS)]
    value = [[0] * NUM_ENGINES for _ in range(NUM_CHANNELS)]
    for n, (i, j) in enumerate(pairs):
        request[i][j] = 1
        value[i][j] = values[n] if values else 0
    return request, value


def directed_cases():
    cases = []

    # Grant ping-pong from the design review, at every start
    pairs = [(0, 0), (1, 0), (0, 1), (5, 1), (1, 2)]
    for start in range(NUM_CHANNELS):
        cases.append((start,) + matrix(pairs, [9, 1, 9, 1, 9]))

    # Chain wrapping from channel 7 over a channel that never requested
    pairs = [(6, 0), (6, 1), (7, 0), (7, 2), (1, 2)]
    for start in range(NUM_CHANNELS):
        cases.append((start,) + matrix(pairs, [50, 50, 3, 50, 1]))
    request, value = matrix([(7, 0), (7, 1), (1, 1)], [10, 10, 1])
    for start in range(NUM_CHANNELS):
        cases.append((start, request, value))

    # Full, empty and single requests with ties
    full = [(i, j) for i in range(NUM_CHANNELS) for j in range(NUM_ENGINES)]
    for start in range(NUM_CHANNELS):
        cases.append((start,) + matrix(full))
        cases.append((start,) + matrix([]))
        cases.append((start,) + matrix([(start, start % NUM_ENGINES)], [-5]))

    # Value extremes
    extremes = [RANK_MIN if (i + j) % 2 else RANK_MAX for i, j in full]
    for start in range(NUM_CHANNELS):
        cases.append((start,) + matrix(full, extremes))
    return cases


def random_cases(rng, count, probability=0.5):
    request = rng.random((count, NUM_CHANNELS, NUM_ENGINES)) < probability
    wide = rng.integers(RANK_MIN, RANK_MAX + 1, (count, NUM_CHANNELS, NUM_ENGINES))
    narrow = rng.integers(-2, 3, (count, NUM_CHANNELS, NUM_ENGINES))
    use_narrow = rng.random(count) < 0.5
    value = np.where(use_narrow[:, None, None], narrow, wide)
    start = rng.integers(0, NUM_CHANNELS, count)
    return request.astype(int).tolist(), value.tolist(), start.tolist()


def write_core(path, count, seed):
    rng = np.random.default_rng(seed)
    directed = directed_cases()
    requests, values, starts = random_cases(rng, count)
    with open(path, "w") as out:
        for start, request, value in directed:
            out.write(core_line(start, request, value))
        for n in range(count):
            out.write(core_line(starts[n], requests[n], values[n]))
            if (n + 1) % 20000 == 0:
                print(f"  {n + 1} random cases written")
    print(f"wrote {len(directed)} directed and {count} random core cases to {path}")


def write_small_core(path, count, seed, channels, engines):
    """Random core cases at a size whose channel count is not a power of two."""
    rng = np.random.default_rng(seed)
    with open(path, "w") as out:
        for _ in range(count):
            request = (rng.random((channels, engines)) < 0.5).astype(int).tolist()
            value = rng.integers(-2000, 2000, (channels, engines)).tolist()
            start = int(rng.integers(channels))
            accepted = decide(request, value, start)
            assert not check_matching(request, accepted)
            word = sum(1 << (i * engines + j) for i in range(channels) for j in range(engines)
                       if request[i][j])
            values = " ".join(str(value[i][j]) for i in range(channels) for j in range(engines))
            out.write(f"{start} {word:08x} {values} {' '.join(str(a) for a in accepted)}\n")
    print(f"wrote {count} random core cases of {channels} channels and {engines} engines to {path}")


# Slot-level runs

MIXED_SETTINGS = [
    PartitionSettings(engine_mask=0xF, weight=2, hard_limit=10, soft_limit=20),
    PartitionSettings(engine_mask=0x1, weight=15, hard_limit=8, soft_limit=20),
    PartitionSettings(engine_mask=0x3, weight=4, hard_limit=6, soft_limit=16),
    PartitionSettings(engine_mask=0xC, weight=1, hard_limit=12, soft_limit=24),
    PartitionSettings(engine_mask=0x6, weight=3, hard_limit=5, soft_limit=30),
    PartitionSettings(engine_mask=0xF, weight=8, hard_limit=4, soft_limit=12),
    PartitionSettings(engine_mask=0x8, weight=1, hard_limit=9, soft_limit=18),
    PartitionSettings(engine_mask=0xA, weight=5, hard_limit=7, soft_limit=28),
]
ASYMMETRIC_SETTINGS = [
    PartitionSettings(engine_mask=0x1, weight=15, hard_limit=8, soft_limit=20),
    PartitionSettings(engine_mask=0xF, weight=1, hard_limit=8, soft_limit=20),
] + [PartitionSettings(engine_mask=0xF, weight=1, hard_limit=8, soft_limit=20)] * 6
RULES_SETTINGS = [
    PartitionSettings(engine_mask=0xF, weight=4, hard_limit=8, soft_limit=60),
    PartitionSettings(engine_mask=0x1, weight=6, hard_limit=8, soft_limit=20),
    PartitionSettings(engine_mask=0xF, weight=15, hard_limit=8, soft_limit=20),
    PartitionSettings(engine_mask=0xF, weight=1, hard_limit=8, soft_limit=20),
    PartitionSettings(engine_mask=0x6, weight=3, hard_limit=6, soft_limit=30),
    PartitionSettings(engine_mask=0xF, weight=2, hard_limit=28, soft_limit=12),
    PartitionSettings(engine_mask=0x8, weight=1, hard_limit=9, soft_limit=18),
    PartitionSettings(engine_mask=0xA, weight=5, hard_limit=7, soft_limit=40),
]
SOFT_PARTITION = 0
BUFFERS = 16
CONTEXTS = 128


class Engine:
    def __init__(self):
        self.load_end = -1
        self.jobs = []

    def free(self, cycle):
        halves = sum(1 for job in self.jobs if job["end"] > cycle)
        return cycle >= self.load_end and halves < 2

    def start_job(self, cycle, partition, limit, cycles):
        self.load_end = cycle + LOAD_CYCLES
        begin = max([self.load_end] + [job["end"] for job in self.jobs])
        self.jobs.append({"partition": partition, "limit": limit, "cycles": cycles,
                          "end": begin + cycles})

    def finished(self, first, last):
        done = [job for job in self.jobs if first < job["end"] <= last]
        self.jobs = [job for job in self.jobs if job["end"] > last]
        return done


def decode_cycles(rng, limit, step, clean):
    if limit == 0:
        return int(rng.integers(100, max_cost(0) + 1))
    if step == 8 and rng.random() < 0.5:
        return int(rng.integers(4 * 304, max_cost(limit) + 1))
    if step == 8 or rng.random() < 0.05:
        return max_cost(limit) - int(rng.integers(0, 64))
    iterations = 1 if clean else int(rng.choice([1, 1, 1, 2, 2, 3, 4]))
    return min(iterations * 304 + int(rng.integers(20, 60)), max_cost(limit))


def hard_step(rng):
    roll = rng.random()
    if roll < 0.85:
        return 0
    if roll < 0.95:
        return int(rng.integers(1, 8))
    return 9


class MixedTraffic:
    """Bursty partitions, with partition 0 in soft decode through the middle half."""

    settings = MIXED_SETTINGS
    per_partition = 4
    needed = ("grants", "multiple", "replenish", "credit_lost", "credit_kept", "credited_in_flight")

    def __init__(self, slots):
        self.slots = slots
        self.active = [True] * NUM_PARTITIONS

    def phase(self, k):
        return (4 * k >= self.slots) + (4 * k >= 3 * self.slots)

    def clean(self, k):
        return self.phase(k) == 0

    def arrivals(self, rng, k, in_use):
        stress = self.phase(k) == 1
        for p in range(NUM_PARTITIONS):
            if rng.random() < 0.01:
                self.active[p] = not self.active[p]
        if stress:
            self.active[SOFT_PARTITION] = True
            self.active[1] = True

        # Drain everything now and then so that several engines free up together
        if k % 400 < 40:
            return []
        wanted = []
        for p in rng.permutation(NUM_PARTITIONS).tolist():
            rate = 0.3 if p == SOFT_PARTITION and stress else 0.15
            if self.active[p] and in_use[p] < self.per_partition and rng.random() < rate:
                soft = p == SOFT_PARTITION and stress
                step = (9 if rng.random() < 0.05 else 8) if soft else hard_step(rng)
                wanted.append((p, step))
        return wanted

    def in_flight(self, k, in_use):
        # Let every active partition go idle through the drain stretches
        mask = 0
        for p in range(NUM_PARTITIONS):
            if in_use[p] or (self.active[p] and k % 400 >= 40):
                mask |= 1 << p
        return mask


class AsymmetricTraffic:
    """Partition 0 on engine 0 only against partition 1 on all engines, both backlogged."""

    settings = ASYMMETRIC_SETTINGS
    per_partition = 8
    needed = ("grants", "multiple", "replenish", "uncredited", "charged_shared", "capped")

    def __init__(self, slots):
        self.slots = slots

    def clean(self, k):
        return False

    def arrivals(self, rng, k, in_use):
        return [(p, 0) for p in (0, 1) if in_use[p] < self.per_partition]

    def in_flight(self, k, in_use):
        return 0x3


class RulesTraffic:
    """Credit capped and free grants charged first, then a weight change and idle spells,
    and partition 0 alone at the end."""

    settings = RULES_SETTINGS
    per_partition = 4
    needed = ("grants", "replenish", "credit_lost", "capped", "weight_changes", "long_held",
              "held_back", "uncredited", "charged_shared", "second_long", "lone_long",
              "credited_over_cap")

    def __init__(self, slots):
        self.slots = slots
        self.switch = slots * 3 // 4
        self.lone = slots * 7 // 8
        self.active = [True] * NUM_PARTITIONS
        self.lowered = None

    def clean(self, k):
        return False

    def changes(self, k, model):
        base = RULES_SETTINGS
        changed = []

        # Restore partition 2 one slot after lowering it
        if self.lowered == k - 1:
            changed.append((2, base[2]))

        # Lower the cap of partition 2 below its deficit in a slot that ends a round
        # The round still counts the partition, because it was below its old cap, and leaves
        # the deficit where it is. Before the switch only partitions 2 and 3 can be
        # backlogged, and a slot that ends the round of both also ends a shorter one.
        low = PartitionSettings(base[2].engine_mask, 1, base[2].hard_limit, base[2].soft_limit)
        low_cap = model.rules.credit_cap * QUANTUM * low.weight
        top = sum(QUANTUM * weight + model.rules.round_bonus
                  for weight in (low.weight, base[3].weight))
        round_due = min(model.clock, top) + ROUND_STEP >= top
        if (self.lowered is None and k < self.switch and not model.capped[2]
                and model.deficit[2] >= low_cap and round_due):
            self.lowered = k
            changed.append((2, low))

        # Switch the weights of partitions 2 and 3
        if k == self.switch:
            changed += [(2, PartitionSettings(base[2].engine_mask, 2, base[2].hard_limit,
                                              base[2].soft_limit)),
                        (3, PartitionSettings(base[3].engine_mask, 8, base[3].hard_limit,
                                              base[3].soft_limit))]
        return changed

    def arrivals(self, rng, k, in_use):
        # Cap partition 2 in flight while partition 3 takes every engine without credit
        if k < self.switch:
            return [(3, 0)] if in_use[3] < self.per_partition else []

        # Leave partition 0 alone with its soft decodes
        if k >= self.lone:
            if in_use[SOFT_PARTITION] < self.per_partition and rng.random() < 0.2:
                return [(SOFT_PARTITION, 8 if rng.random() < 0.8 else hard_step(rng))]
            return []

        # Then toggle partitions 4 to 7 between idle and backlogged
        for p in range(4, NUM_PARTITIONS):
            if rng.random() < 0.01:
                self.active[p] = not self.active[p]
        wanted = []
        for p in rng.permutation(NUM_PARTITIONS).tolist():
            if p < 4 or self.active[p]:
                if in_use[p] < self.per_partition and rng.random() < 0.2:
                    step = 8 if p in (0, 5) and rng.random() < 0.5 else hard_step(rng)
                    wanted.append((p, step))
        return wanted

    def in_flight(self, k, in_use):
        if k < self.switch:
            return 0x4 | (0x8 if in_use[3] else 0)
        if k >= self.lone:
            return sum(1 << p for p in range(NUM_PARTITIONS) if in_use[p] or p == SOFT_PARTITION)
        mask = 0
        for p in range(NUM_PARTITIONS):
            if in_use[p] or p < 4 or (self.active[p] and k % 300 >= 30):
                mask |= 1 << p
        return mask


def write_slots(path, slots, seed, traffic, partitions=NUM_PARTITIONS):
    rng = np.random.default_rng(seed)
    settings = traffic.settings[:partitions]
    model = SlotMatcher(settings)
    engines = [Engine() for _ in range(NUM_ENGINES)]
    free_buffers = list(range(BUFFERS))
    free_contexts = list(range(CONTEXTS))
    buffer_release = []
    in_use = [0] * NUM_PARTITIONS
    granted_last = 0
    stats = {"grants": 0, "multiple": 0, "replenish": 0, "credit_lost": 0, "credit_kept": 0,
             "credited_in_flight": 0, "floored": 0, "capped": 0, "weight_changes": 0,
             "long_held": 0, "held_back": 0, "uncredited": 0, "charged_shared": 0,
             "second_long": 0, "lone_long": 0, "credited_over_cap": 0}

    with open(path, "w") as out:
        for p, s in enumerate(settings):
            out.write(f"config {p} {s.engine_mask:x} {s.weight} {s.hard_limit} {s.soft_limit}\n")

        for k in range(slots):
            cycle = k * DECISION_PERIOD

            # Apply new settings ahead of the slot
            for p, new in getattr(traffic, "changes", lambda k, model: [])(k, model):
                model.settings[p] = new
                stats["weight_changes"] += 1
                out.write(f"config {p} {new.engine_mask:x} {new.weight} {new.hard_limit} "
                          f"{new.soft_limit}\n")

            # Return buffers whose load has ended
            for entry in [e for e in buffer_release if e[0] <= cycle]:
                free_buffers.append(entry[1])
                free_contexts.append(entry[2])
                in_use[entry[3]] -= 1
            buffer_release = [e for e in buffer_release if e[0] > cycle]

            # Deliver verdicts
            ready_lines = []
            for p, step in traffic.arrivals(rng, k, in_use):
                if p >= partitions:
                    continue
                if len(ready_lines) >= MAX_READY_PER_SLOT or not free_buffers:
                    break
                buffer = free_buffers.pop(int(rng.integers(len(free_buffers))))
                context = free_contexts.pop(int(rng.integers(len(free_contexts))))
                channel = int(rng.integers(NUM_CHANNELS))
                in_use[p] += 1
                model.add_ready(buffer, channel, p, context, step)
                ready_lines.append(f"ready {buffer} {channel} {p} {context} {step}\n")

            # Report finished decodes
            usage_lines = []
            for e, engine in enumerate(engines):
                for job in engine.finished(cycle - DECISION_PERIOD, cycle):
                    if model.usage(e, job["partition"], job["limit"], job["cycles"]):
                        stats["floored"] += 1
                    usage_lines.append(
                        f"usage {e} {job['partition']} {job['limit']} {job['cycles']}\n")

            # Sample engines and decide
            engine_free = 0
            for e, engine in enumerate(engines):
                if engine.free(cycle):
                    engine_free |= 1 << e
            assert engine_free & granted_last == 0
            in_flight = traffic.in_flight(k, in_use) & ((1 << partitions) - 1)
            waiting = {b.partition for b in model.ready}
            if engine_free & ~granted_last & model.long_busy():
                stats["long_held"] += 1
            commands, events = model.slot(engine_free, in_flight)
            stats["capped"] += any(model.capped)
            stats["charged_shared"] += len(events.charged_shared)
            stats["second_long"] += len(events.second_long)
            stats["lone_long"] += len(events.lone_long)
            stats["credited_over_cap"] += len(events.credited_over_cap)
            stats["held_back"] += len(events.held_back)
            stats["uncredited"] += len(events.uncredited)
            if events.replenished:
                stats["credited_in_flight"] += sum(
                    1 for p in range(NUM_PARTITIONS) if (in_flight >> p) & 1 and p not in waiting)
            stats["replenish"] += events.replenished
            stats["credit_lost"] += len(events.credit_lost)
            stats["credit_kept"] += len(events.credit_kept)
            stats["multiple"] += len(commands) > 1
            stats["grants"] += len(commands)

            # Start loads of the granted buffers
            granted_last = 0
            for c in commands:
                granted_last |= 1 << c.engine
                cycles = decode_cycles(rng, c.limit, c.step, traffic.clean(k))
                engines[c.engine].start_job(cycle, c.partition, c.limit, cycles)
                buffer_release.append((cycle + LOAD_CYCLES, c.buffer, c.context, c.partition))

            out.write(f"slot {k} {engine_free:x} {in_flight:x}\n")
            out.writelines(ready_lines)
            out.writelines(usage_lines)
            for c in commands:
                out.write(f"expect {c.channel} {c.engine} {c.buffer} {c.partition} "
                          f"{c.context} {c.step} {c.limit}\n")
            out.write("rank " + " ".join(str(r) for r in model.ranks()) + "\nend\n")

    print(f"wrote {slots} slots to {path}: {stats['grants']} grants, "
          f"{stats['multiple']} slots with several grants, {stats['replenish']} replenishes, "
          f"{stats['credit_lost']} credit drops, {stats['credit_kept']} credits kept and "
          f"{stats['credited_in_flight']} granted without a ready buffer, "
          f"{stats['floored']} debts floored, {stats['capped']} slots with a capped "
          f"deficit, {stats['long_held']} slots with a spare half held, {stats['held_back']} "
          f"long decodes held back, {stats['second_long']} of them behind an older one, "
          f"{stats['uncredited']} grants without credit, {stats['charged_shared']} of them "
          f"charged in full, {stats['lone_long']} long decodes granted alone without credit, "
          f"{stats['credited_over_cap']} rounds over a lowered cap")
    missing = [name for name in traffic.needed if not stats[name]]
    assert not missing, f"slot run never saw: {', '.join(missing)}"


def main():
    parser = argparse.ArgumentParser(description="Write matcher core and slot vectors")
    parser.add_argument("--count", type=int, default=10000, help="random core cases")
    parser.add_argument("--small-count", type=int, default=5000,
                        help="random core cases at three channels and two engines")
    parser.add_argument("--slots", type=int, default=8000, help="slots of the mixed run")
    parser.add_argument("--asymmetric-slots", type=int, default=20000)
    parser.add_argument("--rules-slots", type=int, default=16000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--partitions", type=int, default=NUM_PARTITIONS,
                        choices=range(1, NUM_PARTITIONS + 1),
                        help="partitions of the slot runs; a smaller count writes only the "
                        "mixed and asymmetric runs")
    parser.add_argument("--out", default="build/match")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    whole = args.partitions == NUM_PARTITIONS
    if whole:
        write_core(os.path.join(args.out, "match_core_cases.txt"), args.count, args.seed)
        write_small_core(os.path.join(args.out, "match_core_small_cases.txt"), args.small_count,
                         args.seed, SMALL_CHANNELS, SMALL_ENGINES)
    write_slots(os.path.join(args.out, "match_slot_cases.txt"), args.slots, args.seed,
                MixedTraffic(args.slots), args.partitions)
    write_slots(os.path.join(args.out, "match_slot_asymmetric_cases.txt"), args.asymmetric_slots,
                args.seed, AsymmetricTraffic(args.asymmetric_slots), args.partitions)

    # The rules run changes partitions 2 and 3 and toggles partitions 4 to 7
    if whole:
        write_slots(os.path.join(args.out, "match_slot_rules_cases.txt"), args.rules_slots,
                    args.seed, RulesTraffic(args.rules_slots))


if __name__ == "__main__":
    main()
