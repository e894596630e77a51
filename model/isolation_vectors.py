# System model driven by top-level vectors

import heapq
import json
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from pgh_model.matcher import DECISION_PERIOD, NUM_ENGINES, PartitionSettings, Rules, \
    SlotMatcher
from pgh_model.quota import BufferPool, Release
from pgh_model.schedule import Engine

NUM_CHANNELS = 8
NUM_PARTITIONS = 8

# Sequencer and port timing of the testbench
REQUEST_DELAY = 1
SENSE_CYCLES = 1600
TRANSFER_BEATS = 1184
FIRST_BEAT_DELAY = 2
OUTSTANDING_READS = 2
SOFT_TRANSFERS = 3

# Ready verdict, counted from the cycle after the last beat. No document gives it, so it is
# the time that make isolation-trace shows for every read.
VERDICT_DELAY = 5

# Engine load. The command leaves at the sample of the next slot, one per cycle in channel
# order, and the engine takes one column per cycle. The buffer unit's read of the first column
# takes 4 cycles, as traced, and a loaded codeword starts the cycle after the last column or
# after the report of the decode before it.
COMMAND_DELAY = DECISION_PERIOD
FIRST_COLUMN_DELAY = 4
LOAD_COLUMNS = 148
START_DELAY = 1

# Ring refill by the testbench's collect loop, then the descriptor fetch, as traced
POST_CYCLES = 4
FETCH_CYCLES = 17

# Retirement after the last decode, which covers the BCH decode, the sector and record writes
# and the testbench's poll. No document gives it, so it is the median that the testbench
# traced over cycles 50,000 to 250,000 of make isolation-trace, where 80% of the descriptors
# took 549 to 674 cycles.
TRACED_RETIRE_CYCLES = 593

WARMUP = 50_000
WINDOW = 100_000
WINDOW_STEP = 10_000
SPAN = WINDOW // WINDOW_STEP

# Weight swap of the isolation_weight test
WEIGHT_CHANGE_AT = 150_000
WEIGHT_DOWN = 4
WEIGHT_UP = 5
APPLY_POLL_CYCLES = 40

STATE_COLUMNS = ("admit", "quota", "other", "own", "behind", "sense", "xfer", "bind",
                 "verdict")


RANK_BITS = 21


def pack_ranks(ranks):
    """Ranks of partitions 0 to 7 as one hex number, partition 0 in the low bits."""
    mask = (1 << RANK_BITS) - 1
    return f"{sum((r & mask) << (RANK_BITS * p) for p, r in enumerate(ranks)):x}"


def unpack_ranks(text):
    word = int(text, 16)
    ranks = []
    for p in range(NUM_PARTITIONS):
        value = (word >> (RANK_BITS * p)) & ((1 << RANK_BITS) - 1)
        ranks.append(value - (1 << RANK_BITS) if value >> (RANK_BITS - 1) else value)
    return ranks


@dataclass
class VectorPartition:
    index: int
    words: list

    @property
    def mask(self):
        return self.words[5] & 0xF

    @property
    def weight(self):
        return (self.words[5] >> 8) & 0xF

    @property
    def quota(self):
        return (self.words[5] >> 16) & 0x1F

    @property
    def reserve(self):
        return (self.words[5] >> 24) & 0x1F

    @property
    def contexts(self):
        return (self.words[4] >> 8) & 0x7F

    @property
    def ring_entries(self):
        return 1 << (self.words[1] & 0xF)

    @property
    def hard_limit(self):
        return self.words[6] & 0x3F

    @property
    def soft_limit(self):
        return (self.words[6] >> 8) & 0x3F


@dataclass
class VectorDescriptor:
    partition: int
    index: int
    channel: int
    die: int
    block: int
    page: int
    codeword: int
    status: int
    step: int
    stored: list = None
    reads: list = field(default_factory=list)


@dataclass
class Vectors:
    name: str
    partitions: dict
    descriptors: dict
    dies: dict
    engine_cycles: dict
    path: Path = None


def read_vectors(path, keep_pages=True):
    """Partitions, descriptors in ring order, die classes and pages of a top-level vector file."""
    lines = Path(path).read_text().splitlines()
    name = lines[0].split()[1]
    partitions, descriptors, dies, engine_cycles = {}, {}, {}, {}
    page = None
    k = 0
    while k < len(lines):
        fields = lines[k].split()
        k += 1
        if not fields:
            continue
        kind = fields[0]
        if kind == "end":
            break
        if kind == "die":
            c, d, drift, spread = map(int, fields[1:5])
            dies[(c, d)] = (drift, spread)
        elif kind == "partition":
            p = int(fields[1])
            partitions[p] = VectorPartition(p, [int(w, 16) for w in fields[2:]])
        elif kind == "page":
            address = tuple(map(int, fields[1:6]))
            page = (address, lines[k] if keep_pages else None)
            k += 1
        elif kind == "descriptor":
            p, index = int(fields[1]), int(fields[2])
            dword1, dword2 = int(fields[4], 16), int(fields[5], 16)
            expect = lines[k].split()
            k += 1
            address = ((dword1 >> 16) & 0xF, (dword1 >> 24) & 0x7, dword2 & 0xFFF,
                       (dword2 >> 16) & 0x3FF, (dword1 >> 20) & 0xF)
            stored = page[1] if page is not None and page[0] == address else None
            descriptors.setdefault(p, []).append(VectorDescriptor(
                p, index, address[0], address[1], address[2], address[3], address[4],
                int(expect[1]), int(expect[2]), stored))
            page = None
        elif kind == "engine":
            engine_cycles[int(fields[1])] = int(fields[2])
    for p in descriptors:
        descriptors[p].sort(key=lambda d: d.index)
    return Vectors(name, partitions, descriptors, dies, engine_cycles, Path(path))


def decode_reads(vectors, cache=None, progress=None):
    """Channel reads of every descriptor, as (step, soft, table words, engine cycles), from the
    model's ladder.

    The decode of a whole run takes minutes, so the reads are kept in a JSON file beside the
    vectors and read back while the file is newer than the vectors.
    """
    fresh = (cache is not None and Path(cache).exists()
             and (vectors.path is None
                  or Path(cache).stat().st_mtime >= Path(vectors.path).stat().st_mtime))
    if fresh:
        saved = json.loads(Path(cache).read_text())

        # Decode again when the kept reads lack their engine cycles
        fresh = all(len(r) == 4 for items in saved.values() for reads in items for r in reads)
    if fresh:
        for p, items in vectors.descriptors.items():
            for d, reads in zip(items, saved[str(p)]):
                d.reads = [tuple(r) for r in reads]
        check_cycles(vectors)
        return

    # Import the ladder of the vector writer only when decoding
    import write_top_vectors as writer
    from pgh_model import die
    from pgh_model.code import CIRCULANT, CODE_BITS, Code
    from pgh_model.ladder import LadderSettings

    code = Code.from_file(writer.TABLE_PATH)
    die_map = {key: die.DieClass("vector", drift, spread)
               for key, (drift, spread) in vectors.dies.items()}
    done = 0
    for p, items in vectors.descriptors.items():
        partition = ladder_partition(writer, LadderSettings, vectors.partitions[p])
        for d in items:
            stored = np.ones(CODE_BITS, dtype=np.uint8)
            if d.stored is not None:
                words = [int(w, 16) for w in d.stored.split()]
                stored = np.array([(w >> b) & 1 for w in words for b in range(CIRCULANT)],
                                  dtype=np.uint8)
            steps = []
            record, _ = writer.run_ladder(
                code, stored, writer.Descriptor(p, d.channel, d.die, d.block, d.page, d.codeword),
                partition, die_map, steps=steps)
            if (int(record["status"]), record["step"]) != (d.status, d.step):
                raise ValueError(f"partition {p} descriptor {d.index} decodes to "
                                 f"{record['status']} step {record['step']}, the vectors expect "
                                 f"{d.status} step {d.step}")
            d.reads = [(step, int(kind == 1), words, cycles)
                       for step, kind, _, words, _, cycles in steps]
            done += 1
            if progress and done % 200 == 0:
                progress(f"decoded {done} descriptors")
    check_cycles(vectors)
    if cache is not None:
        Path(cache).write_text(json.dumps(
            {str(p): [d.reads for d in items] for p, items in vectors.descriptors.items()}))


def check_cycles(vectors):
    """The engine cycles of every partition's reads must add up to its engine line."""
    for p, expected in vectors.engine_cycles.items():
        cycles = sum(r[3] for d in vectors.descriptors.get(p, []) for r in d.reads)
        if cycles != expected:
            raise ValueError(f"partition {p} decodes take {cycles} engine cycles, the vectors "
                             f"give {expected}")


def ladder_partition(writer, settings_class, partition):
    """Ladder settings and LUTs of a partition from its register words."""
    w = partition.words
    settings = settings_class(
        base_offset=w[7] & 0x1F, soft_offset=(w[7] >> 8) & 0x1F,
        soft_enable=bool((w[7] >> 16) & 1), retry_count=(w[7] >> 24) & 0x7,
        retry_offset=[(w[8] >> (8 * k)) & 0x1F for k in range(4)]
        + [(w[9] >> (8 * k)) & 0x1F for k in range(3)],
        hard_limit=w[6] & 0x3F, soft_limit=(w[6] >> 8) & 0x3F,
        erased_threshold=(w[6] >> 16) & 0x7FFF,
        refresh_step=w[10] & 0xF, refresh_corrected=(w[10] >> 16) & 0x7FFF)
    luts = []
    for step in range(10):
        bits = (w[11 + step // 2] >> (16 * (step % 2))) & 0xFFFF
        luts.append([((bits >> (4 * n)) & 0xF) - (16 if (bits >> (4 * n)) & 0x8 else 0)
                     for n in range(4)])
    return writer.Partition(index=partition.index, region_base=w[4] & 0x7F,
                            region_size=partition.contexts, settings=settings, lut=luts)


class ReservePool(BufferPool):
    """Buffer pool with the raised reserve that waits until the free buffers cover it."""

    def __init__(self, quota, reserve):
        super().__init__(quota, reserve)
        self.raised = None

    def set_reserve(self, partition, quota, reserve):
        self.quota[partition] = quota
        if reserve <= self.reserve[partition]:
            self.reserve[partition] = reserve
        else:
            self.raised = (partition, reserve)
        self.settle()

    def settle(self):
        if self.raised is None:
            return
        partition, reserve = self.raised
        wanted = list(self.reserve)
        wanted[partition] = reserve
        lacking = sum(max(r - h, 0) for r, h in zip(wanted, self.held))
        if self.free >= lacking:
            self.reserve[partition] = reserve
            self.raised = None

    def can_bind(self, partition):
        if not super().can_bind(partition):
            return False
        if self.raised is None:
            return True
        raised, reserve = self.raised
        new = reserve if partition == raised else self.reserve[partition]
        return self.held[partition] < min(self.reserve[partition], new)

    def release(self, buffer, reason):
        partition = super().release(buffer, reason)
        self.settle()
        return partition


@dataclass
class Read:
    context: object
    step: int
    soft: bool
    words: int
    cycles: int
    queued: int
    issued: int = -1
    due: list = field(default_factory=list)
    started: int = 0
    final_beat: int = -1
    bound: int = -1
    ready_at: int = -1
    buffer: int = -1
    state: str = "queued"


@dataclass
class ReadContext:
    partition: int
    channel: int
    descriptor: VectorDescriptor
    position: int = 0
    read: Read = None
    finished: bool = False


class WindowCounts:
    """Per-bin counts of the breakdown, summed over the ten bins of a window."""

    def __init__(self):
        self.bins = {}

    def add(self, bin_index, key, index, amount):
        row = self.bins.setdefault(bin_index, {})
        values = row.setdefault(key, [0] * NUM_PARTITIONS)
        values[index] += amount

    def peak(self, bin_index, key, index, value):
        row = self.bins.setdefault(bin_index, {})
        values = row.setdefault(key, [0] * NUM_PARTITIONS)
        values[index] = max(values[index], value)

    def low(self, bin_index, key, index, value):
        row = self.bins.setdefault(bin_index, {})
        values = row.setdefault(key, [1 << 30] * NUM_PARTITIONS)
        values[index] = min(values[index], value)

    def total(self, first, key, index):
        return sum(self.bins.get(b, {}).get(key, [0] * NUM_PARTITIONS)[index]
                   for b in range(first, first + SPAN))

    def highest(self, first, key, index):
        return max(self.bins.get(b, {}).get(key, [0] * NUM_PARTITIONS)[index]
                   for b in range(first, first + SPAN))

    def lowest(self, first, key, index):
        return min(self.bins.get(b, {}).get(key, [1 << 30] * NUM_PARTITIONS)[index]
                   for b in range(first, first + SPAN))


class VectorSystem:
    """The matcher, buffer pool, engines, ladder and channels of the top-level run, slot by slot."""

    def __init__(self, vectors, rules=Rules(), seed=1, test=None,
                 retire_cycles=TRACED_RETIRE_CYCLES, in_order=True, contexts=None, rings=None,
                 trace=None):
        self.vectors = vectors
        self.trace = trace
        self.retire_cycles = retire_cycles
        self.in_order = in_order
        self.test = test or vectors.name
        self.rules = rules
        self.rng = np.random.default_rng(seed)
        parts = [vectors.partitions[p] for p in range(NUM_PARTITIONS)]
        self.used = [p in vectors.descriptors and bool(vectors.descriptors[p]) for p in range(NUM_PARTITIONS)]
        self.settings = [PartitionSettings(s.mask, s.weight, s.hard_limit, s.soft_limit)
                         for s in parts]
        self.region = list(contexts) if contexts else [s.contexts for s in parts]
        self.ring = list(rings) if rings else [s.ring_entries for s in parts]
        self.matcher = SlotMatcher(self.settings, rules=rules)
        self.pool = ReservePool([s.quota for s in parts], [s.reserve for s in parts])
        self.engines = [Engine() for _ in range(NUM_ENGINES)]
        self.events = []
        self.sequence = 0
        self.cycle = 0

        # Ladder and ring state
        self.queue = [[deque() for _ in range(NUM_PARTITIONS)] for _ in range(NUM_CHANNELS)]
        self.live = [[] for _ in range(NUM_PARTITIONS)]
        self.admitted = [0] * NUM_PARTITIONS
        self.retired = [0] * NUM_PARTITIONS
        self.posted = [min(len(vectors.descriptors.get(p, [])), self.ring[p])
                       for p in range(NUM_PARTITIONS)]
        self.fetched = list(self.posted)
        self.admit_paused = [False] * NUM_PARTITIONS
        self.buffers = {}

        # Channel state
        self.requests = [deque() for _ in range(NUM_CHANNELS)]
        self.transfers = [deque() for _ in range(NUM_CHANNELS)]
        self.sense_free = [0] * NUM_CHANNELS
        self.bus_free = [0] * NUM_CHANNELS
        self.pointer = [0] * NUM_CHANNELS
        self.bind_pointer = 0
        self.bind_waiting = [False] * NUM_CHANNELS

        # Measurement
        self.busy = WindowCounts()
        self.counts = WindowCounts()
        self.channel_counts = WindowCounts()
        self.steady = {}
        self.touched = {}
        self.fair = {}
        self.settings_at = {}
        self.holds = [[0, 0, 0] for _ in range(NUM_PARTITIONS)]
        self.measured_end = 1 << 62
        self.weight_now = [s.weight for s in parts]
        self.applying = [False] * NUM_PARTITIONS
        self.apply_stage = 0
        self.applies_done = 0
        self.apply_seen = 0

    # Trace lines in the format of the testbench's +trace file
    def log(self, time, kind, *fields):
        if self.trace is not None:
            self.trace.write(f"{time} {kind} " + " ".join(str(f) for f in fields) + "\n")

    # Event queue
    def post(self, time, kind, *data):
        heapq.heappush(self.events, (time, self.sequence, kind, data))
        self.sequence += 1

    # Admit published descriptors into free contexts, in ring order
    def admit(self, p):
        items = self.vectors.descriptors.get(p, [])
        while (not self.admit_paused[p] and len(self.live[p]) < self.region[p]
               and self.admitted[p] < self.fetched[p]):
            d = items[self.admitted[p]]
            self.admitted[p] += 1
            context = ReadContext(p, d.channel, d)
            self.live[p].append(context)
            self.queue_read(context)

    def queue_read(self, context):
        step, soft, words, cycles = context.descriptor.reads[context.position]
        context.read = Read(context, step, bool(soft), words, cycles, self.cycle)
        self.log(self.cycle, "queued", context.channel, context.partition,
                 context.descriptor.index, step)
        self.queue[context.channel][context.partition].append(context.read)

    def in_flight(self):
        return sum(1 << p for p in range(NUM_PARTITIONS) if self.live[p])

    # Channel port: a request is taken once every earlier one has delivered its final first beat
    def may_take(self, c, time):
        open_reads = self.requests[c]
        return (len(open_reads) < OUTSTANDING_READS
                and all(0 <= r.final_beat < time for r in open_reads))

    def take_time(self, c):
        """Earliest cycle at which the channel takes a request, None while unknown."""
        open_reads = self.requests[c]
        if len(open_reads) >= OUTSTANDING_READS:
            return None
        if any(r.final_beat < 0 for r in open_reads):
            return None
        return max([self.cycle] + [r.final_beat + 1 for r in open_reads])

    def issue(self, c, time):
        queued = sum(1 << p for p in range(NUM_PARTITIONS) if self.queue[c][p])
        claimable = 0
        if self.trace is not None:
            claimable = sum(1 << p for p in range(NUM_PARTITIONS) if self.pool.can_claim(p))
        chosen = None
        for n in range(NUM_PARTITIONS):
            p = (self.pointer[c] + n) % NUM_PARTITIONS
            if self.queue[c][p] and self.pool.can_claim(p):
                chosen = p
                break
        if chosen is None:
            return False
        self.pointer[c] = (chosen + 1) % NUM_PARTITIONS
        read = self.queue[c][chosen].popleft()
        self.pool.claim(chosen)
        read.issued = time
        read.state = "sense"
        count = SOFT_TRANSFERS if read.soft else 1
        for k in range(count):
            self.sense_free[c] = max(self.sense_free[c], time + REQUEST_DELAY) + SENSE_CYCLES
            read.due.append(self.sense_free[c])
            self.transfers[c].append((read, k))
        self.requests[c].append(read)
        self.counts.add(time // WINDOW_STEP, "reads", chosen, 1)
        d = read.context.descriptor
        self.log(time, "issue", c, chosen, d.index, read.step, d.die, d.block, d.page, d.codeword,
                 queued, claimable)
        self.channel_counts.add(time // WINDOW_STEP, f"r{chosen}", c, 1)
        return True

    # Start transfers that are due and bind a buffer at the first beat of each read
    def run_channels(self, end):
        progress = True
        while progress:
            progress = False
            for n in range(NUM_CHANNELS):
                c = (self.bind_pointer + n) % NUM_CHANNELS
                progress |= self.start_transfer(c, end, n)
            for c in range(NUM_CHANNELS):
                time = self.take_time(c)
                if time is not None and time < end and self.issue(c, time):
                    progress = True

    def start_transfer(self, c, end, order):
        if not self.transfers[c]:
            self.bind_waiting[c] = False
            return False
        read, k = self.transfers[c][0]
        start = max(read.due[k], self.bus_free[c], self.cycle)
        if start >= end:
            self.bind_waiting[c] = False
            return False
        p = read.context.partition
        if k == 0:
            if not self.pool.can_bind(p):
                self.bind_waiting[c] = True
                read.state = "bind"
                return False
            self.bind_waiting[c] = False
            read.buffer = self.pool.bind_buffer(p)
            self.log(start + FIRST_BEAT_DELAY, "bind", p, read.buffer)
            read.bound = start
            self.bind_pointer = (c + 1) % NUM_CHANNELS
        self.transfers[c].popleft()
        first = start + FIRST_BEAT_DELAY
        done = first + TRANSFER_BEATS
        self.bus_free[c] = done
        read.state = "xfer"
        if k == len(read.due) - 1:
            read.final_beat = first
            self.post(done, "transferred", c, read)
        self.channel_counts.add(first // WINDOW_STEP, "xfer", c, TRANSFER_BEATS)
        return True

    def decode_cycles(self, read):
        return read.cycles

    # Start the next decode the cycle after the last column or the previous usage report
    def start_decode(self, e, time):
        engine = self.engines[e]
        if engine.decoding is not None or not engine.waiting:
            return
        read, limit, credited = engine.waiting.popleft()
        cycles = self.decode_cycles(read)
        engine.decoding = (read, limit, cycles)
        self.log(time, "start", e)
        self.count_busy(read.context.partition, time, time + cycles)
        self.post(time + cycles, "decoded", e)

    def count_busy(self, p, start, end):
        while start < end:
            bin_index = start // WINDOW_STEP
            stop = min(end, (bin_index + 1) * WINDOW_STEP)
            self.busy.add(bin_index, "engine", p, stop - start)
            start = stop

    # Handle one event
    def handle(self, kind, data):
        if kind == "transferred":
            c, read = data
            self.requests[c].remove(read)
            read.state = "verdict"
            self.post(self.event_time + VERDICT_DELAY, "verdict", read)
        elif kind == "verdict":
            read, = data
            read.state = "ready"
            read.ready_at = self.event_time
            self.buffers[read.buffer] = read
            context = read.context
            self.matcher.add_ready(read.buffer, context.channel, context.partition, 0, read.step)
            self.log(self.event_time, "verdict", read.buffer, context.channel, context.partition,
                     context.descriptor.index, read.step, 0)
        elif kind == "loaded":
            e, read, limit, credited = data
            self.log(self.event_time, "filled", e)
            self.pool.release(read.buffer, Release.LOAD_END)
            if WARMUP <= self.event_time < self.measured_end:
                hold = self.holds[read.context.partition]
                hold[0] += 1
                hold[1] += self.event_time - read.bound
                hold[2] += read.ready_at - read.bound
            self.engines[e].loading = False
            self.engines[e].waiting.append((read, limit, credited))
            self.start_decode(e, self.event_time + START_DELAY)
        elif kind == "decoded":
            e, = data
            engine = self.engines[e]
            read, limit, cycles = engine.decoding
            engine.decoding = None
            self.matcher.usage(e, read.context.partition, limit, cycles)
            self.log(self.event_time, "usage", e, read.context.partition, cycles)
            self.next_step(read.context)
            self.start_decode(e, self.event_time + START_DELAY)
        elif kind == "finished":
            context, = data
            context.finished = True
            self.retire(context.partition)
        elif kind == "posted":
            p, = data
            count = len(self.vectors.descriptors.get(p, []))
            self.posted[p] = min(count, self.retired[p] + self.ring[p])
            self.log(self.event_time, "posted", p, self.posted[p])
            self.post(self.event_time + FETCH_CYCLES, "fetched", p, self.posted[p])
        elif kind == "fetched":
            p, posted = data
            self.fetched[p] = max(self.fetched[p], posted)
            self.admit(p)

    def next_step(self, context):
        context.position += 1
        if context.position < len(context.descriptor.reads):
            self.queue_read(context)
            return
        context.read = None
        self.post(self.event_time + self.retire_cycles, "finished", context)

    # Contexts retire in descriptor order, so a finished one waits for every older one
    def retire(self, p):
        while any(c.finished for c in self.live[p]):
            if self.in_order and not self.live[p][0].finished:
                break
            self.live[p].remove(next(c for c in self.live[p] if c.finished))
            self.retired[p] += 1
            self.log(self.event_time, "retired", p, self.retired[p])
            self.post(self.event_time + POST_CYCLES, "posted", p)
        self.admit(p)

    # Swap the weights of partitions 4 and 5 as the isolation_weight test does
    def weight_change(self):
        if self.test != "isolation_weight" or self.applies_done >= 2:
            return
        if self.cycle < WEIGHT_CHANGE_AT:
            return
        p = WEIGHT_DOWN if self.applies_done == 0 else WEIGHT_UP
        q = WEIGHT_UP if self.applies_done == 0 else WEIGHT_DOWN
        source = self.vectors.partitions[q]
        if self.apply_stage == 0:
            self.applying[p] = True
            self.admit_paused[p] = True
            self.apply_stage = 1
        if self.apply_stage == 1 and not self.live[p]:
            self.settings[p].weight = source.weight
            self.pool.set_reserve(p, source.quota, source.reserve)
            self.admit_paused[p] = False
            self.admit(p)
            self.apply_stage = 2
            self.apply_seen = self.cycle + APPLY_POLL_CYCLES
        if self.apply_stage == 2 and self.cycle >= self.apply_seen:
            self.weight_now[p] = source.weight
            self.applying[p] = False
            self.apply_stage = 0
            self.applies_done += 1

    # Record the state of every partition for one slot
    def measure(self, ranks, backlog, granted):
        bin_index = self.cycle // WINDOW_STEP
        weights = sum(self.weight_now[p] for p in range(NUM_PARTITIONS)
                      if self.posted[p] > self.retired[p])
        busy_engines = sum(1 for e in self.engines if e.decoding is not None)
        self.counts.add(bin_index, "engines", 0, busy_engines * DECISION_PERIOD)
        self.counts.add(bin_index, "free", 0, self.pool.free * DECISION_PERIOD)
        self.counts.low(bin_index, "free_min", 0, self.pool.free)
        has_ready = [False] * NUM_PARTITIONS
        for b in self.matcher.ready:
            has_ready[b.partition] = True
        steady = self.steady.setdefault(bin_index, [True] * NUM_PARTITIONS)
        touched = self.touched.setdefault(bin_index, [False] * NUM_PARTITIONS)
        fair = self.fair.setdefault(bin_index, [0.0] * NUM_PARTITIONS)
        self.settings_at[bin_index] = [(self.weight_now[p], self.pool.quota[p], self.pool.reserve[p])
                                       for p in range(NUM_PARTITIONS)]
        for p in range(NUM_PARTITIONS):
            claimed, held = self.pool.claimed[p], self.pool.held[p]
            self.counts.add(bin_index, "claim", p, claimed * DECISION_PERIOD)
            self.counts.peak(bin_index, "claim_max", p, claimed)
            self.counts.add(bin_index, "held", p, held * DECISION_PERIOD)
            self.counts.peak(bin_index, "held_max", p, held)
            ring_backlog = self.posted[p] > self.retired[p]
            if not ring_backlog or self.applying[p]:
                steady[p] = False
            if ring_backlog:
                touched[p] = True
                fair[p] += DECISION_PERIOD * self.weight_now[p] / max(weights, 1)
            if not backlog[p]:
                continue
            self.counts.add(bin_index, "backlog", p, DECISION_PERIOD)
            if has_ready[p]:
                self.counts.add(bin_index, "ready", p, DECISION_PERIOD)
            if ranks[p] <= 0:
                continue
            self.counts.add(bin_index, "credit", p, DECISION_PERIOD)
            if has_ready[p]:
                if p not in granted:
                    self.counts.add(bin_index, "ready_wait", p, DECISION_PERIOD)
                continue
            self.counts.add(bin_index, self.oldest_state(p), p, DECISION_PERIOD)
        for c in range(NUM_CHANNELS):
            open_reads = self.requests[c]
            if open_reads:
                self.channel_counts.add(bin_index, "busy", c, DECISION_PERIOD)
            if self.sense_free[c] > self.cycle:
                self.channel_counts.add(bin_index, "sense", c, DECISION_PERIOD)
            if self.bind_waiting[c]:
                self.channel_counts.add(bin_index, "bindwait", c, DECISION_PERIOD)

    def oldest_state(self, p):
        """Where the partition's oldest unfinished read stands."""
        reads = [c.read for c in self.live[p]
                 if c.read is not None and c.read.state not in ("ready", "granted")]
        if not reads:
            return "admit"
        read = min(reads, key=lambda r: r.queued)
        c = read.context.channel
        if read.state == "queued":
            if not self.pool.can_claim(p):
                return "quota"
            holders = [r.context.partition for r in self.requests[c]]
            if any(q != p for q in holders):
                return "other"
            return "own"
        if read.state == "sense":
            if read.due[0] - SENSE_CYCLES <= self.cycle < read.due[0]:
                return "sense"
            return "behind"
        return read.state

    def run(self, cycles):
        for p in range(NUM_PARTITIONS):
            self.admit(p)
        end = self.cycle + cycles
        while self.cycle < end:
            self.weight_change()

            # Take the events of earlier cycles, as a slot samples registered inputs
            while self.events and self.events[0][0] < self.cycle:
                time, _, kind, data = heapq.heappop(self.events)
                self.event_time = time
                self.handle(kind, data)
            self.run_channels(self.cycle + DECISION_PERIOD)

            # Run one decision slot
            in_flight = self.in_flight()
            has_ready = set(b.partition for b in self.matcher.ready)
            backlog = [bool((in_flight >> p) & 1) or p in has_ready for p in range(NUM_PARTITIONS)]
            free = sum(1 << e for e, engine in enumerate(self.engines) if engine.free())
            self.log(self.cycle, "slot", free & ~self.matcher.pending & ~self.matcher.long_busy(),
                     free)
            ranks = self.matcher.ranks()
            commands, events = self.matcher.slot(free, in_flight)
            self.log(self.cycle, "ranks", pack_ranks(self.matcher.last_rank))
            granted = set(command.partition for command in commands)
            self.measure(ranks, backlog, granted)
            for order, command in enumerate(commands):
                read = self.buffers.pop(command.buffer)
                sent = self.cycle + COMMAND_DELAY + order
                self.log(sent, "load", command.engine, command.buffer, command.partition,
                         read.context.descriptor.index, read.step, command.limit)
                read.state = "granted"
                first = sent + FIRST_COLUMN_DELAY
                self.log(first, "fill", command.engine)
                self.engines[command.engine].loading = True
                self.post(first + LOAD_COLUMNS - 1, "loaded", command.engine, read, command.limit,
                          command.partition not in events.uncredited)
            self.cycle += DECISION_PERIOD

    # Windows judged as the testbench judges them
    def windows(self):
        rows = []
        w = 0
        while True:
            first = (WARMUP + w * WINDOW_STEP) // WINDOW_STEP
            if (first + SPAN) * WINDOW_STEP > self.cycle:
                break
            span = range(first, first + SPAN)
            whole = [all(self.steady.get(b, [False] * NUM_PARTITIONS)[p] for b in span)
                     for p in range(NUM_PARTITIONS)]
            absent = [not any(self.touched.get(b, [False] * NUM_PARTITIONS)[p] for b in span)
                      for p in range(NUM_PARTITIONS)]
            judged_window = all(whole[p] or absent[p] for p in range(NUM_PARTITIONS)
                                if self.used[p])
            shares = {}
            for p in range(NUM_PARTITIONS):
                if not self.used[p]:
                    continue
                received = self.busy.total(first, "engine", p)
                fair = sum(self.fair.get(b, [0.0] * NUM_PARTITIONS)[p] / WINDOW_STEP
                           * sum(self.busy.bins.get(b, {}).get("engine", [0] * NUM_PARTITIONS))
                           for b in span)
                judged = judged_window and whole[p] and fair > 0
                shares[p] = (judged, 100.0 * received / fair if fair > 0 else -1.0, received, fair)
            rows.append((w, first, judged_window, shares))
            w += 1
        return rows

    def hold_lines(self):
        """Mean buffer hold from the bind to the load end, and its part up to the verdict."""
        lines = []
        for p, (count, hold, read) in enumerate(self.holds):
            if count:
                lines.append(f"partition {p} buffer hold {hold // count} cycles on average "
                             f"(read {read // count}) over {count} loads")
        return lines

    # Breakdown in the format of the top-level tables
    def table(self, windows_wanted=None):
        lines = []
        for w, first, judged_window, shares in self.windows():
            if windows_wanted is not None and w >= windows_wanted:
                break
            for p in range(NUM_PARTITIONS):
                if not self.used[p]:
                    continue
                judged, share, received, fair = shares[p]
                total = self.counts.total
                states = [total(first, key, p) for key in STATE_COLUMNS]
                weight, quota, reserve = self.settings_at[first + SPAN - 1][p]
                values = [self.test, w, p, weight, int(judged), f"{share:.1f}",
                          received, round(fair), total(first, "ready", p),
                          total(first, "backlog", p), total(first, "credit", p), sum(states),
                          *states, total(first, "ready_wait", p),
                          f"{total(first, 'claim', p) / WINDOW:.2f}",
                          self.counts.highest(first, "claim_max", p),
                          f"{total(first, 'held', p) / WINDOW:.2f}",
                          self.counts.highest(first, "held_max", p),
                          quota, reserve, total(first, "reads", p)]
                lines.append("part " + " ".join(str(v) for v in values))
            for c in range(NUM_CHANNELS):
                total = self.channel_counts.total
                reads = [total(first, f"r{p}", c) for p in range(NUM_PARTITIONS)]
                percent = [100.0 * total(first, key, c) / WINDOW
                           for key in ("busy", "sense", "xfer", "bindwait")]
                lines.append(f"chan {self.test} {w} {c} " + " ".join(map(str, reads)) + " "
                             + " ".join(f"{v:.1f}" for v in percent))
            engines = self.counts.total(first, "engines", 0) / WINDOW
            free = self.counts.total(first, "free", 0) / WINDOW
            lines.append(f"pool {self.test} {w} {engines:.2f} {free:.2f} "
                         f"{self.counts.lowest(first, 'free_min', 0)}")
        return lines


def run_vectors(vectors, windows, rules=Rules(), seed=1, test=None,
                retire_cycles=TRACED_RETIRE_CYCLES, **options):
    system = VectorSystem(vectors, rules, seed, test, retire_cycles, **options)
    system.measured_end = (WARMUP // WINDOW_STEP + windows + SPAN - 1) * WINDOW_STEP
    system.run(system.measured_end)
    return system
