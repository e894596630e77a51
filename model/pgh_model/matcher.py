# Engine matcher

from dataclasses import dataclass, field

NUM_CHANNELS = 8
NUM_ENGINES = 4
NUM_PARTITIONS = 8
PASS_STEPS = 8
DECISION_PERIOD = 12

COST_PER_ITERATION = 320
COST_FILL = 64
ITERATION_MAX = 63

QUANTUM = 256
ROUND_STEP = NUM_ENGINES * DECISION_PERIOD
DEFICIT_MAX = (1 << 19) - 1
DEFICIT_MIN = -NUM_ENGINES * ((ITERATION_MAX + 1) * COST_PER_ITERATION + COST_FILL)
BOOKING_MAX = (1 << 18) - 1
LONG_COST = 8192

STEP_SOFT = 8
STEP_RAW = 9



@dataclass(frozen=True)
class Rules:
    """Rules tried in the system model beyond those of pgh_match, all off by default."""
    charge_shared: bool = False
    confine: bool = False
    debt_rounds: int = 0
    charge_booked: bool = False
    round_bonus: int = 0
    supply_by_value: bool = False
    short_hold: bool = False
    credit_cap: int = 0

    @classmethod
    def parse(cls, text):
        """Read a comma-separated list such as 'short_hold,round_bonus=16'."""
        values = {}
        for item in filter(None, text.split(",")):
            name, _, number = item.partition("=")
            assert name in cls.__dataclass_fields__, f"unknown rule {name}"
            values[name] = int(number) if number else True
        return cls(**values)


def max_cost(limit):
    return (limit + 1) * COST_PER_ITERATION + COST_FILL


def weight_shift(weight):
    return max(weight.bit_length() - 1, 0)


def grant_pointer(start, engine, channels, engines):
    return (start + engine * (channels // engines)) % channels


def grant(request, value, start):
    channels = len(request)
    engines = len(request[0])
    holder = [-1] * engines
    for j in range(engines):
        pointer = grant_pointer(start, j, channels, engines)
        for n in range(channels):
            i = (pointer + n) % channels
            if request[i][j] and (holder[j] < 0 or value[i][j] > value[holder[j]][j]):
                holder[j] = i
    return holder


def accept(holder, value, start, channels):
    engines = len(holder)
    accepted = [-1] * channels
    for n in range(engines):
        j = (start + n) % engines
        i = holder[j]
        if i >= 0 and (accepted[i] < 0 or value[i][j] > value[i][accepted[i]]):
            accepted[i] = j
    return accepted


def _downstream(channel, channels):
    return [(channel + n) % channels for n in range(1, channels)]


def _choose_pass(i, held, request, granted, sender, received, channels):
    # Prefer a grant that can reach a channel with nothing yet
    for j in held:
        for k in _downstream(i, channels):
            if request[k][j] and not granted[k]:
                return j, k

    # Otherwise move the longest-held grant away from where it came from
    best = None
    for j in held:
        targets = [k for k in _downstream(i, channels) if request[k][j] and k != sender[j]]
        if targets and (best is None or received[j] < received[best[0]]):
            best = (j, targets[0])
    return best


def decide(request, value, start, passes=PASS_STEPS, trace=None):
    """Return the accepted engine of every channel, -1 for none."""
    channels = len(request)
    engines = len(request[0])
    order = [(start + n) % engines for n in range(engines)]

    # Grant
    holder = grant(request, value, start)
    sender = [-1] * engines
    received = [0] * engines

    # Pass surplus grants
    for step in range(1, passes + 1):
        held = [[] for _ in range(channels)]
        for j in order:
            if holder[j] >= 0:
                held[holder[j]].append(j)
        granted = [len(h) > 0 for h in held]
        moves = []
        for i in range(channels):
            if len(held[i]) >= 2:
                move = _choose_pass(i, held[i], request, granted, sender, received, channels)
                if move is not None:
                    moves.append((i, move[0], move[1]))
        if not moves:
            break
        for i, j, k in moves:
            holder[j] = k
            sender[j] = i
            received[j] = step
            if trace is not None:
                trace.append((step, j, i, k))

    # Accept
    return accept(holder, value, start, channels)


def decide_adjacent(request, value, start, passes=PASS_STEPS):
    """Adjacent-only passing after the paper's ring counter, for comparison only."""
    channels = len(request)
    engines = len(request[0])
    holder = grant(request, value, start)

    # Move each engine's token one channel per step
    for step in range(passes):
        count = [0] * channels
        for j in range(engines):
            if holder[j] >= 0:
                count[holder[j]] += 1
        moves = []
        for j in range(engines):
            active = (start + step - j) % channels
            following = (active + 1) % channels
            if holder[j] == active and count[active] >= 2 and request[following][j]:
                moves.append((j, following))
        for j, k in moves:
            holder[j] = k

    return accept(holder, value, start, channels)


def check_matching(request, accepted):
    """Return a list of rule violations of one matching (empty when valid)."""
    errors = []
    used = set()
    for i, j in enumerate(accepted):
        if j < 0:
            continue
        if not request[i][j]:
            errors.append(f"channel {i} got engine {j} without a request")
        if j in used:
            errors.append(f"engine {j} granted twice")
        used.add(j)
    return errors


# Slot level

@dataclass
class PartitionSettings:
    engine_mask: int
    weight: int
    hard_limit: int
    soft_limit: int

    def limit(self, step):
        if step == STEP_RAW:
            return 0
        if step == STEP_SOFT:
            return self.soft_limit
        return self.hard_limit


@dataclass
class ReadyBuffer:
    buffer: int
    channel: int
    partition: int
    context: int
    step: int
    order: int = 0
    long: bool = False


@dataclass
class LoadCommand:
    channel: int
    engine: int
    buffer: int
    partition: int
    context: int
    step: int
    limit: int


@dataclass
class SlotEvents:
    replenished: bool = False
    credit_lost: list = field(default_factory=list)
    credit_kept: list = field(default_factory=list)
    floored: list = field(default_factory=list)
    held_back: list = field(default_factory=list)
    uncredited: list = field(default_factory=list)


class SlotMatcher:
    """Deficits, bookings and one decision per slot, as pgh_match keeps them."""

    def __init__(self, settings, channels=NUM_CHANNELS, engines=NUM_ENGINES, rules=Rules()):
        self.settings = list(settings)
        self.rules = rules
        self.channels = channels
        self.engines = engines
        self.partitions = len(self.settings)
        self.deficit = [0] * self.partitions
        self.booking = [0] * self.partitions
        self.start = 0
        self.ready = []
        self.arrivals = 0
        self.pending = 0
        self.clock = 0
        self.jobs = [[] for _ in range(engines)]
        self.free_charge = [0] * self.partitions

    def rank(self, p):
        return self.deficit[p] - self.booking[p]

    def value(self, p):
        return (self.deficit[p] - (self.booking[p] >> 1)) >> weight_shift(self.settings[p].weight)

    def _allowed(self, buffer):
        return self.rank(buffer.partition) > 0 or not buffer.long

    def ranks(self):
        return [self.rank(p) for p in range(self.partitions)]

    def add_ready(self, buffer, channel, partition, context, step):
        long = max_cost(self.settings[partition].limit(step)) > LONG_COST
        self.ready.append(ReadyBuffer(buffer, channel, partition, context, step, self.arrivals,
                                      long))
        self.arrivals += 1

    def usage(self, engine, partition, limit, cycles):
        cost = max_cost(limit)
        assert self.booking[partition] >= cost, "usage report without a booking"
        assert self.jobs[engine], f"usage report from engine {engine} without a load"
        _, credited = self.jobs[engine].pop(0)
        self.booking[partition] -= cost
        if not credited:
            self.free_charge[partition] += cycles
            return False
        if self.rules.charge_booked and cost > LONG_COST:
            cycles = cost
        floored = self.deficit[partition] - cycles < DEFICIT_MIN
        self.deficit[partition] = max(self.deficit[partition] - cycles, DEFICIT_MIN)
        return floored

    def long_busy(self):
        return sum(1 << e for e in range(self.engines) if self.jobs[e] and self.jobs[e][0][0])

    def _eligible(self, buffer, engine):
        return (self.settings[buffer.partition].engine_mask >> engine) & 1

    def slot(self, engine_free, in_flight=0):
        events = SlotEvents()
        has_ready = [False] * self.partitions
        for b in self.ready:
            has_ready[b.partition] = True
        backlog = [has_ready[p] or bool((in_flight >> p) & 1) for p in range(self.partitions)]
        self._backlog = backlog

        # Charge decodes granted without credit, at most down to zero
        for p in range(self.partitions):
            floor = -self.rules.debt_rounds * QUANTUM * self.settings[p].weight
            self.deficit[p] = max(self.deficit[p] - self.free_charge[p],
                                  min(self.deficit[p], floor))
            self.free_charge[p] = 0

        # Drop credit of idle partitions
        for p in range(self.partitions):
            if self.deficit[p] > 0:
                if not backlog[p]:
                    self.deficit[p] = 0
                    events.credit_lost.append(p)
                elif not has_ready[p]:
                    events.credit_kept.append(p)

        # Credit every backlogged partition once per round of engine cycles
        bonus = self.rules.round_bonus
        round_cycles = sum(QUANTUM * self.settings[p].weight + bonus
                           for p in range(self.partitions) if backlog[p])
        self.clock = min(self.clock, round_cycles) + ROUND_STEP
        if round_cycles and self.clock >= round_cycles:
            self.clock -= round_cycles
            events.replenished = True
            for p in range(self.partitions):
                if backlog[p]:
                    limit = DEFICIT_MAX
                    if self.rules.credit_cap:
                        limit = max(min(self.deficit[p], DEFICIT_MAX),
                                    self.rules.credit_cap * QUANTUM * self.settings[p].weight)
                    self.deficit[p] = min(self.deficit[p] + self.settings[p].weight * QUANTUM
                                          + bonus, limit)

        # Build requests and values
        engine_free &= ~self.pending & ~self.long_busy()
        request = [[0] * self.engines for _ in range(self.channels)]
        value = [[0] * self.engines for _ in range(self.channels)]
        for b in self.ready:
            if not self._allowed(b):
                events.held_back.append(b.buffer)
                continue
            for j in range(self.engines):
                if self._confined(b, j):
                    continue
                if (engine_free >> j) & 1 and self._eligible(b, j):
                    r = self.value(b.partition)
                    if not request[b.channel][j] or r > value[b.channel][j]:
                        value[b.channel][j] = r
                    request[b.channel][j] = 1

        # Decide
        accepted = decide(request, value, self.start)
        assert not check_matching(request, accepted)

        # Pick buffers and commit
        commands = []
        for i in range(self.channels):
            j = accepted[i]
            if j < 0:
                continue
            buffer = self._pick(i, j)
            limit = self.settings[buffer.partition].limit(buffer.step)
            commands.append(LoadCommand(i, j, buffer.buffer, buffer.partition,
                                        buffer.context, buffer.step, limit))
        credited = [self.rank(p) > 0 for p in range(self.partitions)]
        for c in commands:
            if not credited[c.partition]:
                events.uncredited.append(c.partition)
            # Book at once, because pgh_match adds its registered sums in the next slot's
            # sample cycle and counts them in every rank before that
            self.booking[c.partition] += max_cost(c.limit)
            assert self.booking[c.partition] <= BOOKING_MAX
            assert len(self.jobs[c.engine]) < 2
            charged = credited[c.partition]
            if not charged and self.rules.charge_shared:
                charged = any(q != c.partition and backlog[q]
                              and (self.settings[q].engine_mask >> c.engine) & 1
                              for q in range(self.partitions))
            self.jobs[c.engine].append((max_cost(c.limit) > LONG_COST, charged))
            self.ready = [b for b in self.ready if b.buffer != c.buffer]

        self.pending = 0
        for c in commands:
            self.pending |= 1 << c.engine
        self.start = (self.start + 1) % self.channels
        return commands, events

    def _confined(self, b, j):
        return (self.rules.confine and self.rank(b.partition) <= 0
                and any(q != b.partition and self._backlog[q] and self.rank(q) > 0
                        and (self.settings[q].engine_mask >> j) & 1
                        for q in range(self.partitions)))

    def _pick(self, channel, engine):
        candidates = [b for b in self.ready if b.channel == channel and self._eligible(b, engine)
                      and self._allowed(b) and not self._confined(b, engine)]
        best_partition = None
        for n in range(self.partitions):
            p = (self.start + n) % self.partitions
            if any(b.partition == p for b in candidates):
                if best_partition is None or self.value(p) > self.value(best_partition):
                    best_partition = p
        return min((b for b in candidates if b.partition == best_partition),
                   key=lambda b: b.order)
