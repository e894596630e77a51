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
    """Scheduling rules of the system model, by default those built in pgh_match and pgh_llr.

    The others were tried in the system model only. return_start picks the level at which a
    partition that becomes backlogged again starts: 1 the lowest value among the partitions
    already backlogged, 2 the highest, 3 halfway between them, 4 their mean, 5 their summed
    credit per unit of weight.
    """
    short_hold: bool = True
    charge_shared: bool = True
    credit_cap: int = 6
    round_bonus: int = 32
    round_uncapped: bool = True
    one_long: bool = True
    lone_long: bool = True
    confine: bool = False
    debt_rounds: int = 0
    charge_booked: bool = False
    supply_by_value: bool = False
    return_start: int = 0
    return_debt: bool = False
    return_trim: int = 0
    charge_owed: bool = False
    round_early: bool = False
    shared_floor: int = 0
    charge_ready: bool = False

    @classmethod
    def parse(cls, text):
        """Read a comma-separated list such as 'none,short_hold,round_bonus=16'.

        Rules not named keep their defaults, and 'none' first turns every rule off.
        """
        values = {}
        for item in filter(None, text.split(",")):
            name, _, number = item.partition("=")
            if name == "none":
                values = {key: type(field.default)(0)
                          for key, field in cls.__dataclass_fields__.items()}
                continue
            assert name in cls.__dataclass_fields__, f"unknown rule {name}"
            kind = type(cls.__dataclass_fields__[name].default)
            values[name] = kind(int(number)) if number else True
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
    charged_shared: list = field(default_factory=list)
    second_long: list = field(default_factory=list)
    lone_long: list = field(default_factory=list)
    credited_over_cap: list = field(default_factory=list)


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
        self.last_backlog = [False] * self.partitions
        self.capped = [False] * self.partitions
        self.last_value = [0] * self.partitions
        self.last_rank = [0] * self.partitions

    def rank(self, p):
        return self.deficit[p] - self.booking[p]

    def value(self, p):
        return (self.deficit[p] - (self.booking[p] >> 1)) >> weight_shift(self.settings[p].weight)

    def _allowed(self, buffer):
        if not buffer.long:
            return True
        if self.rules.one_long and buffer.buffer not in self._first_long:
            return False
        return self.rank(buffer.partition) > 0 or self._alone(buffer.partition)

    def _alone(self, p):
        """No other partition backlogged at the sample may use an engine of partition p."""
        mask = self.settings[p].engine_mask
        return self.rules.lone_long and not any(
            q != p and self._backlog[q] and self.settings[q].engine_mask & mask
            for q in range(self.partitions))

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
        _, charged, credited = self.jobs[engine].pop(0)
        self.booking[partition] -= cost
        if not charged:
            self.free_charge[partition] += cycles
            return False
        if self.rules.charge_booked and cost > LONG_COST:
            cycles = cost
        floor = DEFICIT_MIN
        if self.rules.shared_floor and not credited:
            floor = min(-self.rules.shared_floor * QUANTUM * self.settings[partition].weight,
                        self.deficit[partition])
        floored = self.deficit[partition] - cycles < floor
        self.deficit[partition] = max(self.deficit[partition] - cycles, floor)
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

        # Charge free decodes, at most down to zero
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

        # Start a returning partition level with those already backlogged
        self._return(backlog)

        # Credit every backlogged partition once per round of engine cycles
        bonus = self.rules.round_bonus
        counted = [backlog[p] and not (self.rules.round_uncapped and self.capped[p])
                   for p in range(self.partitions)]
        round_cycles = sum(QUANTUM * self.settings[p].weight + bonus
                           for p in range(self.partitions) if counted[p])
        self.clock = min(self.clock, round_cycles) + ROUND_STEP
        owed = any(counted[p] and self.rank(p) > 0 and not self.capped[p]
                   for p in range(self.partitions))
        early = self.rules.round_early and round_cycles and not owed
        if round_cycles and (self.clock >= round_cycles or early):
            self.clock = max(self.clock - round_cycles, 0)
            events.replenished = True
            for p in range(self.partitions):
                if counted[p]:
                    limit = DEFICIT_MAX
                    if self.rules.credit_cap:
                        cap = self.rules.credit_cap * QUANTUM * self.settings[p].weight
                        limit = max(min(self.deficit[p], DEFICIT_MAX), cap)
                        if self.deficit[p] >= cap:
                            events.credited_over_cap.append(p)
                    self.deficit[p] = min(self.deficit[p] + self.settings[p].weight * QUANTUM
                                          + bonus, limit)

        if self.rules.credit_cap:
            self.capped = [self.deficit[p] >= self.rules.credit_cap * QUANTUM
                           * self.settings[p].weight for p in range(self.partitions)]
        self.last_backlog = backlog
        self.last_rank = self.ranks()
        self.last_value = [self.value(p) for p in range(self.partitions)]
        self.last_estimate = [self.deficit[p] - (self.booking[p] >> 1)
                              for p in range(self.partitions)]

        # Offer each partition's oldest long decode only
        first = {}
        for b in self.ready:
            if b.long and (b.partition not in first or b.order < first[b.partition].order):
                first[b.partition] = b
        self._first_long = {b.buffer for b in first.values()}

        # Build requests and values
        engine_free &= ~self.pending & ~self.long_busy()
        request = [[0] * self.engines for _ in range(self.channels)]
        value = [[0] * self.engines for _ in range(self.channels)]
        offered = set()
        for b in self.ready:
            if not self._allowed(b):
                events.held_back.append(b.buffer)
                if self.rank(b.partition) > 0 or self._alone(b.partition):
                    events.second_long.append(b.buffer)
                continue
            for j in range(self.engines):
                if self._confined(b, j):
                    continue
                if (engine_free >> j) & 1 and self._eligible(b, j):
                    offered.add((b.partition, j))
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
                              and (not self.rules.charge_owed
                                   or (credited[q] and not self.capped[q]))
                              and (not self.rules.charge_ready or (q, c.engine) in offered)
                              for q in range(self.partitions))
            if charged and not credited[c.partition]:
                events.charged_shared.append(c.partition)
            if max_cost(c.limit) > LONG_COST and not credited[c.partition]:
                events.lone_long.append(c.partition)
            self.jobs[c.engine].append((max_cost(c.limit) > LONG_COST, charged,
                                        credited[c.partition]))
            self.ready = [b for b in self.ready if b.buffer != c.buffer]

        self.pending = 0
        for c in commands:
            self.pending |= 1 << c.engine
        self.start = (self.start + 1) % self.channels
        return commands, events

    def _return(self, backlog):
        returning = [p for p in range(self.partitions) if backlog[p] and not self.last_backlog[p]]
        others = [q for q in range(self.partitions) if self.last_backlog[q]]
        if not returning or not others:
            return
        if self.rules.return_trim:
            for q in others:
                if backlog[q]:
                    top = self.rules.return_trim * (QUANTUM * self.settings[q].weight
                                                    + self.rules.round_bonus)
                    self.deficit[q] = min(self.deficit[q], top)
        if self.rules.return_start:
            values = [self.last_value[q] for q in others]
            kind = self.rules.return_start
            level = [0, min(values), max(values), (min(values) + max(values)) >> 1,
                     sum(values) // len(values), 0][kind]
            for p in returning:
                start = level << weight_shift(self.settings[p].weight)
                if kind == 5:
                    start = (sum(self.last_estimate[q] for q in others)
                             // sum(self.settings[q].weight for q in others)
                             * self.settings[p].weight)
                if self.rules.return_debt:
                    start = min(start, self.deficit[p])
                self.deficit[p] = max(min(start, DEFICIT_MAX), DEFICIT_MIN // 2)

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
