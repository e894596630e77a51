# System scheduling model

import heapq
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from .matcher import DECISION_PERIOD, NUM_ENGINES, STEP_RAW, STEP_SOFT, PartitionSettings, \
    Rules, SlotMatcher
from .quota import BufferPool, Release

NUM_CHANNELS = 8
NUM_PARTITIONS = 8

SENSE_CYCLES = 1600
TRANSFER_CYCLES = 1184
SOFT_SENSES = 3
OUTSTANDING_READS = 2
VERDICT_CYCLES = 24
LOAD_CYCLES = 148
ITERATION_CYCLES = 304
DECODE_FILL = 40

# The scenarios keep the retirement time assumed before the top level was traced, so that
# their figures still compare with the rules tried on them. The vector-driven model uses the
# traced time instead (TRACED_RETIRE_CYCLES in isolation_vectors.py).
SCENARIO_RETIRE_CYCLES = 1200

WARMUP = 50_000
WINDOW = 100_000
WINDOW_STEP = 10_000
BIN = WINDOW_STEP


@dataclass
class PartitionSetup:
    weight: int = 1
    mask: int = 0xF
    quota: int = 2
    reserve: int = 1
    contexts: int = 16
    hard_limit: int = 20
    soft_limit: int = 60
    dead: bool = False
    retries: int = 7
    enabled: bool = True


@dataclass
class Change:
    """A mid-run event: idle from start to stop, or new settings applied at start."""
    partition: int
    start: int
    stop: int = 0
    weight: int = 0
    quota: int = 0
    reserve: int = 0


@dataclass
class Scenario:
    name: str
    partitions: list
    changes: list = field(default_factory=list)
    windows: int = 20
    seed: int = 1
    rules: Rules = Rules()


@dataclass
class Context:
    partition: int
    channel: int
    step: int = 0


class Engine:
    def __init__(self):
        self.decoding = None
        self.loading = False
        self.waiting = deque()

    def free(self):
        held = (self.decoding is not None) + len(self.waiting)
        return not self.loading and held < 2


class System:
    """Channels, buffers, engines and the ladder around one SlotMatcher, slot by slot."""

    def __init__(self, scenario):
        self.scenario = scenario
        self.setups = scenario.partitions
        self.rng = np.random.default_rng(scenario.seed)
        self.settings = [PartitionSettings(s.mask, s.weight, s.hard_limit, s.soft_limit)
                         for s in self.setups]
        self.rules = scenario.rules
        self.matcher = SlotMatcher(self.settings, rules=self.rules)
        self.pool = BufferPool([s.quota for s in self.setups], [s.reserve for s in self.setups],
                               [s.enabled for s in self.setups])
        self.engines = [Engine() for _ in range(NUM_ENGINES)]
        self.queues = [[deque() for _ in range(NUM_PARTITIONS)] for _ in range(NUM_CHANNELS)]
        self.outstanding = [0] * NUM_CHANNELS
        self.bus_free = [0] * NUM_CHANNELS
        self.pointer = [0] * NUM_CHANNELS
        self.events = []
        self.sequence = 0
        self.contexts = [0] * NUM_PARTITIONS
        self.next_channel = [p for p in range(NUM_PARTITIONS)]
        self.buffers = {}
        self.active = [s.enabled for s in self.setups]
        self.busy_bins = {}
        self.idle_bins = {}
        self.weight_bins = {}
        self.cycle = 0
        self.pending = []
        self.free_bins = {}
        self.idle_engine_bins = {}
        self.starved_bins = {}
        self.sensed = [deque() for _ in range(NUM_CHANNELS)]
        self.waiting = [None] * NUM_CHANNELS
        self.before_final = [0] * NUM_CHANNELS
        self.bind_pointer = 0
        self.lowest_deficit = [0] * NUM_PARTITIONS

    # Event queue
    def post(self, time, kind, *data):
        heapq.heappush(self.events, (time, self.sequence, kind, data))
        self.sequence += 1

    def admit(self, p):
        while self.active[p] and self.contexts[p] < self.setups[p].contexts:
            channel = self.next_channel[p] % NUM_CHANNELS
            self.next_channel[p] += 1
            self.contexts[p] += 1
            self.queues[channel][p].append(Context(p, channel))

    # Issue reads round-robin among partitions that can reserve or claim
    def issue_reads(self):
        for c in range(NUM_CHANNELS):
            while self.may_take(c):
                chosen = None
                for n in range(NUM_PARTITIONS):
                    p = (self.pointer[c] + n) % NUM_PARTITIONS
                    if self.queues[c][p] and self.may_issue(p):
                        if not self.rules.supply_by_value:
                            chosen = p
                            break
                        if chosen is None or self.matcher.value(p) > self.matcher.value(chosen):
                            chosen = p
                if chosen is None:
                    break
                self.pointer[c] = (chosen + 1) % NUM_PARTITIONS
                context = self.queues[c][chosen].popleft()
                senses = SOFT_SENSES if context.step == STEP_SOFT else 1
                self.outstanding[c] += 1
                if self.rules.short_hold:
                    self.pool.claim(chosen)
                    self.before_final[c] += 1
                    self.post(self.cycle + senses * SENSE_CYCLES, "sensed", c, context)
                    continue
                self.transfer(c, context, self.pool.reserve_buffer(chosen),
                              self.cycle + senses * SENSE_CYCLES)

    def may_take(self, c):
        """A channel port takes a command once every earlier read has begun its final transfer."""
        if not self.rules.short_hold:
            return self.outstanding[c] < OUTSTANDING_READS
        return self.before_final[c] == 0

    def may_issue(self, p):
        if not self.rules.short_hold:
            return self.pool.can_reserve(p)
        return self.pool.can_claim(p)

    # Bind a buffer at the first beat of a read's first transfer, one channel after another
    def bind_waiting(self):
        for n in range(NUM_CHANNELS):
            c = (self.bind_pointer + n) % NUM_CHANNELS
            if self.waiting[c] is None and self.sensed[c] and self.bus_free[c] <= self.cycle:
                self.waiting[c] = self.sensed[c].popleft()
            context = self.waiting[c]
            if context is None or not self.pool.can_bind(context.partition):
                continue
            self.waiting[c] = None
            self.bind_pointer = (c + 1) % NUM_CHANNELS
            buffer = self.pool.bind_buffer(context.partition)
            senses = SOFT_SENSES if context.step == STEP_SOFT else 1
            self.bus_free[c] = self.cycle + senses * TRANSFER_CYCLES
            self.post(self.bus_free[c] + VERDICT_CYCLES, "verdict", buffer, context)
            final = self.cycle + (senses - 1) * TRANSFER_CYCLES
            self.post(final, "final", c)

    # Queue the transfer behind the channel's previous one
    def transfer(self, c, context, buffer, sensed):
        senses = SOFT_SENSES if context.step == STEP_SOFT else 1
        start = max(sensed, self.bus_free[c])
        self.bus_free[c] = start + senses * TRANSFER_CYCLES
        self.post(self.bus_free[c] + VERDICT_CYCLES, "verdict", buffer, context)

    def decode_cycles(self, context, limit):
        if context.step == STEP_RAW:
            return 0
        if self.setups[context.partition].dead:
            return limit * ITERATION_CYCLES + DECODE_FILL
        iterations = int(self.rng.choice([3, 4, 5], p=[0.2, 0.76, 0.04]))
        return min(iterations, limit) * ITERATION_CYCLES + DECODE_FILL

    def count_busy(self, p, start, end, bins=None):
        bins = self.busy_bins if bins is None else bins
        bin_index = start // BIN
        while start < end:
            stop = min(end, (bin_index + 1) * BIN)
            bins.setdefault(bin_index, [0] * NUM_PARTITIONS)[p] += stop - start
            start = stop
            bin_index += 1

    def start_decode(self, e):
        engine = self.engines[e]
        if engine.decoding is not None or not engine.waiting:
            return
        context, limit, credited = engine.waiting.popleft()
        cycles = self.decode_cycles(context, limit)
        engine.decoding = (context, limit, cycles)
        self.count_busy(context.partition, self.cycle, self.cycle + cycles)
        if not credited:
            self.count_busy(context.partition, self.cycle, self.cycle + cycles, self.free_bins)
        self.post(self.cycle + cycles, "decoded", e)

    # Handle one event
    def handle(self, kind, data):
        if kind == "verdict":
            buffer, context = data
            self.outstanding[context.channel] -= 1
            self.buffers[buffer] = context
            self.matcher.add_ready(buffer, context.channel, context.partition, 0, context.step)
        elif kind == "loaded":
            e, buffer, context, limit, credited = data
            self.pool.release(buffer, Release.LOAD_END)
            self.engines[e].loading = False
            self.engines[e].waiting.append((context, limit, credited))
            self.start_decode(e)
        elif kind == "decoded":
            e, = data
            engine = self.engines[e]
            context, limit, cycles = engine.decoding
            engine.decoding = None
            self.matcher.usage(e, context.partition, limit, cycles)
            self.next_step(context)
            self.start_decode(e)
        elif kind == "sensed":
            c, context = data
            self.sensed[c].append(context)
        elif kind == "final":
            c, = data
            self.before_final[c] -= 1
        elif kind == "retired":
            p, = data
            self.contexts[p] -= 1
            self.admit(p)

    # Move a context up the ladder or retire it
    def next_step(self, context):
        p = context.partition
        if self.setups[p].dead and context.step < STEP_RAW:
            context.step = STEP_SOFT if context.step == self.setups[p].retries else context.step + 1
            self.queues[context.channel][p].append(context)
        else:
            self.post(self.cycle + SCENARIO_RETIRE_CYCLES, "retired", p)

    # Start and end idle spells and weight changes
    def apply_changes(self):
        for change in self.scenario.changes:
            p = change.partition
            if self.cycle <= change.start < self.cycle + DECISION_PERIOD:
                self.active[p] = False
                if change.weight:
                    self.pending.append(change)
            if not change.weight and self.cycle <= change.stop < self.cycle + DECISION_PERIOD:
                self.active[p] = True
                self.admit(p)

        # Apply new settings once the partition has nothing in flight
        for change in [c for c in self.pending if self.contexts[c.partition] == 0]:
            p = change.partition
            self.settings[p].weight = change.weight
            self.setups[p].weight = change.weight
            self.pool.quota[p] = change.quota
            self.pool.reserve[p] = change.reserve
            self.active[p] = True
            self.admit(p)
            self.pending.remove(change)

    # Count slots in which a partition with credit had no buffer ready, and idle engines then
    def count_starved(self, ranks, in_flight, commands):
        has_ready = set(b.partition for b in self.matcher.ready)
        granted = set(c.engine for c in commands)
        idle = sum(1 for e, engine in enumerate(self.engines)
                   if engine.decoding is None and not engine.waiting and not engine.loading
                   and e not in granted)
        bin_index = self.cycle // BIN
        starved = self.starved_bins.setdefault(bin_index, [0] * NUM_PARTITIONS)
        idle_engines = self.idle_engine_bins.setdefault(bin_index, [0] * NUM_PARTITIONS)
        for p in range(NUM_PARTITIONS):
            if ranks[p] > 0 and (in_flight >> p) & 1 and p not in has_ready:
                starved[p] += DECISION_PERIOD
                idle_engines[p] += idle * DECISION_PERIOD

    def in_flight(self):
        return sum(1 << p for p in range(NUM_PARTITIONS) if self.contexts[p] > 0)

    def run(self, cycles):
        for p in range(NUM_PARTITIONS):
            self.admit(p)
        end = self.cycle + cycles
        while self.cycle < end:
            self.apply_changes()
            while self.events and self.events[0][0] <= self.cycle:
                _, _, kind, data = heapq.heappop(self.events)
                self.handle(kind, data)
            if self.rules.short_hold:
                self.bind_waiting()
            self.issue_reads()

            # Record who is backlogged and with which weight
            in_flight = self.in_flight()
            bin_index = self.cycle // BIN
            has_ready = set(b.partition for b in self.matcher.ready)
            idle = self.idle_bins.setdefault(bin_index, [False] * NUM_PARTITIONS)
            weights = self.weight_bins.setdefault(bin_index, [set() for _ in range(NUM_PARTITIONS)])
            for p in range(NUM_PARTITIONS):
                if (in_flight >> p) & 1 or p in has_ready:
                    weights[p].add(self.settings[p].weight)
                else:
                    idle[p] = True

            # Run one decision slot
            free = sum(1 << e for e, engine in enumerate(self.engines) if engine.free())
            ranks = self.matcher.ranks()
            commands, events = self.matcher.slot(free, in_flight)
            self.count_starved(ranks, in_flight, commands)
            self.lowest_deficit = [min(low, deficit) for low, deficit
                                   in zip(self.lowest_deficit, self.matcher.deficit)]
            for command in commands:
                context = self.buffers.pop(command.buffer)
                self.engines[command.engine].loading = True
                self.post(self.cycle + DECISION_PERIOD + LOAD_CYCLES, "loaded", command.engine,
                          command.buffer, context, command.limit,
                          command.partition not in events.uncredited)
            self.cycle += DECISION_PERIOD

    # Weighted shares per window
    def windows(self):
        results = []
        k = 0
        while True:
            first = WARMUP + k * WINDOW_STEP
            if first + WINDOW > self.cycle:
                break
            bins = range(first // BIN, (first + WINDOW) // BIN)
            busy = [sum(self.busy_bins.get(b, [0] * NUM_PARTITIONS)[p] for b in bins)
                    for p in range(NUM_PARTITIONS)]
            judged = []
            weights = []
            for p in range(NUM_PARTITIONS):
                seen = set().union(*(self.weight_bins.get(b, [set()] * NUM_PARTITIONS)[p]
                                     for b in bins))
                idle = any(self.idle_bins.get(b, [True] * NUM_PARTITIONS)[p] for b in bins)
                if seen and (idle or len(seen) > 1):
                    judged = None
                    break
                if seen:
                    judged.append(p)
                    weights.append(seen.pop())
            if judged is not None:
                total = sum(busy)
                weight_sum = sum(weights)
                shares = {p: busy[p] / (w / weight_sum * total) if total else 0.0
                          for p, w in zip(judged, weights)}
                results.append((k, first, busy, shares))
            else:
                results.append((k, first, busy, None))
            k += 1
        return results


def simulate(scenario):
    system = System(scenario)
    cycles = WARMUP + WINDOW + (scenario.windows - 1) * WINDOW_STEP
    for change in scenario.changes:
        cycles = max(cycles, change.start + WARMUP + WINDOW + (scenario.windows - 1) * WINDOW_STEP)
    system.run(cycles)
    return system, system.windows()


def lowest_shares(results, partitions=range(1, NUM_PARTITIONS)):
    """Lowest share of every partition and the window where it fell."""
    lowest = {}
    for k, first, _, shares in results:
        if shares is None:
            continue
        for p, share in shares.items():
            if p in partitions and (p not in lowest or share < lowest[p][0]):
                lowest[p] = (share, k)
    return lowest


LOSS_CAUSES = ("partition 0", "free", "credited", "starved", "idle")


def window_losses(system, results):
    """Shortfall of every judged partition in every judged window, split by cause.

    The partitions above their share together hold what the others lack. A partition's
    shortfall is split among them in proportion to their excess: partition 0's part, and
    for the others the part covered by their decodes granted without credit (free) and the
    rest (credited). Starved counts the cycles in which the partition had credit and no
    buffer ready, and idle the engine cycles left unused in them.
    """
    table = []
    for k, first, busy, shares in results:
        if shares is None:
            continue
        bins = range(first // BIN, (first + WINDOW) // BIN)
        free = [sum(system.free_bins.get(b, [0] * NUM_PARTITIONS)[p] for b in bins)
                for p in range(NUM_PARTITIONS)]
        fair = {p: busy[p] / shares[p] if shares[p] else 0.0 for p in shares}
        excess = {q: busy[q] - fair[q] for q in shares if busy[q] > fair[q]}
        total_excess = sum(excess.values())
        for p in sorted(shares):
            if p == 0:
                continue
            shortfall = fair[p] - busy[p]
            causes = dict.fromkeys(LOSS_CAUSES, 0.0)
            if shortfall > 0 and total_excess:
                for q, cycles in excess.items():
                    part = shortfall * cycles / total_excess
                    if q == 0:
                        causes["partition 0"] += part
                    else:
                        uncredited = min(1.0, free[q] / cycles)
                        causes["free"] += part * uncredited
                        causes["credited"] += part * (1 - uncredited)
            causes["starved"] = sum(system.starved_bins.get(b, [0] * NUM_PARTITIONS)[p]
                                    for b in bins)
            causes["idle"] = sum(system.idle_engine_bins.get(b, [0] * NUM_PARTITIONS)[p]
                                 for b in bins)
            table.append((k, p, shares[p], shortfall, causes))
    return table
