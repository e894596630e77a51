"""Patrol budget, patrol walk, refresh queue and SRAM scrub pacing of pgh_scrub."""

from dataclasses import dataclass, field

from .ladder import STEP_RAW, STEP_SOFT, Status

WINDOW_CYCLES = 65536
COST_PER_ITERATION = 320
COST_FILL = 64
MAX_BUDGET = 8192
REFRESH_DEPTH = 16
NUM_CHANNELS = 8
NUM_DIES = 8
CODEWORDS_PER_PAGE = 8
NUM_HOST_CONTEXTS = 120

REASON_STEP = 1
REASON_CORRECTED = 2
REASON_UNCORRECTABLE = 4


def max_cost(limit):
    return (limit + 1) * COST_PER_ITERATION + COST_FILL


def step_limit(step, hard_limit, soft_limit):
    if step == STEP_RAW:
        return 0
    if step == STEP_SOFT:
        return soft_limit
    return hard_limit


def step_cost(step, hard_limit, soft_limit):
    """Engine cycles booked before a patrol step is queued."""
    return max_cost(step_limit(step, hard_limit, soft_limit))


def budget_refused(budget, hard_limit, soft_limit, soft_enable):
    """Apply check on the patrol budget: zero, or between the dearest step and MAX_BUDGET."""
    if budget == 0:
        return False
    costly = soft_limit if soft_enable and soft_limit > hard_limit else hard_limit
    return budget < max_cost(costly) or budget > MAX_BUDGET


def usage_refund(limit, cycles):
    """Part of a decode's booking that its engine did not use."""
    return max_cost(limit) - cycles


@dataclass
class Budget:
    """Balance of one partition, advanced cycle by cycle at the cycles that matter.

    A booking takes effect in its own cycle. A refund is registered first and lands one
    cycle later. At the last cycle of every window the balance becomes the budget plus the
    unused balance, capped at one budget."""

    budget: int
    balance: int = None
    changes: dict = field(default_factory=dict)
    cycle: int = 0

    def __post_init__(self):
        if self.balance is None:
            self.balance = self.budget

    def book(self, cycle, cost):
        self.changes[cycle] = self.changes.get(cycle, 0) - cost

    def refund(self, cycle, amount):
        self.changes[cycle + 1] = self.changes.get(cycle + 1, 0) + amount

    def balance_at(self, cycle):
        """Balance seen in the given cycle (after every earlier cycle's update)."""
        while self.cycle < cycle:
            settled = self.balance + self.changes.pop(self.cycle, 0)
            assert settled >= 0, "booking beyond the balance"
            if self.cycle % WINDOW_CYCLES == WINDOW_CYCLES - 1:
                settled = self.budget + min(settled, self.budget)
            self.balance = settled
            self.cycle += 1
        return self.balance

    def grant(self, cycle, cost):
        return self.balance_at(cycle) >= cost


@dataclass
class Region:
    channels: int
    dies: int
    first_block: int
    last_block: int
    first_page: int
    last_page: int

    def active(self):
        return (self.channels != 0 and self.dies != 0 and self.first_block <= self.last_block
                and self.first_page <= self.last_page)


def set_bits(mask, count):
    return [n for n in range(count) if mask >> n & 1]


def walk(region):
    """Codewords of one pass, codeword fastest, then channel, die, page and block."""
    for block in range(region.first_block, region.last_block + 1):
        for page in range(region.first_page, region.last_page + 1):
            for die in set_bits(region.dies, NUM_DIES):
                for channel in set_bits(region.channels, NUM_CHANNELS):
                    for codeword in range(CODEWORDS_PER_PAGE):
                        yield channel, die, block, page, codeword


def pass_length(region):
    return (len(set_bits(region.channels, NUM_CHANNELS)) * len(set_bits(region.dies, NUM_DIES))
            * (region.last_block - region.first_block + 1)
            * (region.last_page - region.first_page + 1) * CODEWORDS_PER_PAGE)


def refresh_reasons(status, step, ldpc_corrected, refresh_step, refresh_corrected):
    """Reason bits of the refresh request of a finished read, zero for none."""
    if status not in (Status.OK, Status.UNCORRECTABLE):
        return 0
    reasons = 0
    if refresh_step != 0 and step >= refresh_step:
        reasons |= REASON_STEP
    if refresh_corrected != 0 and ldpc_corrected >= refresh_corrected:
        reasons |= REASON_CORRECTED
    if status == Status.UNCORRECTABLE:
        reasons |= REASON_UNCORRECTABLE
    return reasons


@dataclass
class RefreshQueue:
    """Requests keyed by (partition, channel, die, block), oldest first."""

    entries: list = field(default_factory=list)
    dropped: int = 0
    queued: int = 0

    def push(self, key, reasons, popping=False):
        """Merge into a queued request for the block, else append, else drop.

        With popping set the head is being removed in the same cycle, so it takes no merge."""
        if popping and self.entries:
            self.entries.pop(0)
        for entry in self.entries:
            if entry[0] == key:
                entry[1] |= reasons
                return "merged"
        if len(self.entries) < REFRESH_DEPTH:
            self.entries.append([key, reasons])
            self.queued += 1
            return "queued"
        self.dropped += 1
        return "dropped"

    def pop(self):
        return self.entries.pop(0) if self.entries else None


def scrub_steps(period, cycles):
    """Cycles, counted from the first cycle with scrubbing enabled, of scrub step pulses."""
    return [c for c in range(1, cycles) if c % (period + 1) == 0]
