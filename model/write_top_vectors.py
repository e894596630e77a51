#!/usr/bin/env python3
# Top-level test vectors

import argparse
import math
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pgh_model import bch, die, ladder, scrub  # noqa: E402
from pgh_model.code import CIRCULANT, CODE_BITS, INFO_BITS, NUM_COLUMNS, NUM_LAYERS, Code  # noqa: E402
from pgh_model.ladder import LadderSettings, Status  # noqa: E402
from pgh_model.ldpc import DecodeStatus, decode, engine_cycles  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TABLE_PATH = ROOT / "dv/tests/cases/pgh_code_table.hex"
INTERFACE_PATH = ROOT / "doc/interface.rst"
OPERATING_POINT_PATH = ROOT / "dv/tests/cases/operating_point.txt"

HARD_LUT = [4, -4, 7, -7]
SOFT_LUT = [2, -2, 7, -7]
SECTOR_BITS = bch.DATA_BITS
SECTOR_BEATS = 129
NUM_PARTITIONS = 8
NUM_DIES = 8
FAULT_NONE, FAULT_FLAG, FAULT_SHORT, FAULT_LONG = 0, 1, 2, 3
FAULT_NO_LAST, FAULT_EXTRA_LAST, FAULT_STOP, FAULT_STOP_RESUME = 4, 5, 6, 7
FAULT_SILENT, FAULT_WRONG_TAG, FAULT_STALE_TAG = 8, 9, 10
# A transfer that stops and sends its next beat in the cycle of its timeout
FAULT_STOP_AT_TIMEOUT = 11
# A stale tag repeats a finished transfer, which the port drops, so its read completes normally
FAILING_FAULTS = {FAULT_FLAG, FAULT_SHORT, FAULT_LONG, FAULT_NO_LAST, FAULT_EXTRA_LAST,
                  FAULT_STOP, FAULT_STOP_RESUME, FAULT_SILENT, FAULT_WRONG_TAG,
                  FAULT_STOP_AT_TIMEOUT}
PROGRESS_DESCRIPTORS = 500

# Retry offsets that walk the threshold down towards a worn die
WORN_RETRIES = [20, 24, 28, 31, 2, 4, 6]
DAMAGED_SOFT_OFFSET = 26

# Partition 0 of the isolation runs reads die 7 of every channel, marked dead
ISOLATION_DIE = 7
ISOLATION_WEIGHTS = [4, 1, 2, 4, 8, 1, 2, 4]
ISOLATION_WARMUP = 50_000
ISOLATION_STEP = 10_000
ISOLATION_SPAN = 10
ISOLATION_WINDOWS = {"isolation": 10, "isolation_equal": 10, "isolation_mask": 10,
                     "isolation_fixed": 10, "isolation_idle": 30, "isolation_weight": 40,
                     "isolation_long": 40}
ISOLATION_IDLE_PARTITION = 4
ISOLATION_SWAP = (4, 5)

# Buffer supply rule of the scheduling chapter
NUM_BUFFERS = 16
NUM_ENGINES = 4
SUPPLY_HOLD_CYCLES = 3_600
SUPPLY_DECODE_CYCLES = 1_200
AGGRESSOR_DECODE_CYCLES = 21_000


def buffer_supply(weights, masks, hold=SUPPLY_HOLD_CYCLES, decode_cycles=SUPPLY_DECODE_CYCLES):
    """Quotas and reserves that let every partition feed its weighted engine share."""
    total = sum(weights)
    reserves = []
    for weight, mask in zip(weights, masks):
        engines = min(bin(mask).count("1"), NUM_ENGINES * weight / total)
        reserves.append(max(1, math.ceil(engines * hold / decode_cycles)))
    if sum(reserves) > NUM_BUFFERS:
        raise ValueError(f"reserves {reserves} need more than {NUM_BUFFERS} buffers")
    quotas = [min(NUM_BUFFERS, reserve + 1) for reserve in reserves]
    return quotas, reserves

# BCH error patterns found by the model search, and the dies they are read from
BCH_CASES_PATH = ROOT / "dv/tests/cases/bch_nine.txt"
NINE_DIES = [(0, 0), (2, 1), (5, 1), (6, 3)]

# Bus error of a read that finishes at the soft step and asks for a refresh
BUS_ERROR_SOFT_DIE = (5, 1)

# Soft senses with a failed centre transfer (no last on beat 1,184) and a failed low
# transfer (last on beat 600), on the damaged dies of the default population
SOFT_FAULT_DIES = [(5, 1), (6, 3)]
SOFT_FAULTS = [(FAULT_LONG, 0), (FAULT_SHORT, 1)]

# Retry offsets that reach a worn die's threshold (offset -10) only at a chosen step
SHALLOW_RETRIES = [6, 4, 2, 0, 31, 30, 29]
WORN_OFFSET = 22

# Patrol of die 7 in every channel. Partition 7 walks die 7 of channels 5 to 7, where
# channel 7's die is damaged, and leaves the codewords past the first few of each page erased
SCRUB_DIE = 7
SCRUB_PAGES = 1
SCRUB_DAMAGED_PARTITION = 7
SCRUB_DAMAGED_CHANNELS = (5, 6, 7)
SCRUB_DAMAGED_WRITTEN = (3, 3, 4)
SCRUB_DAMAGED_HARD_LIMIT = 2
SCRUB_DAMAGED_SOFT_LIMIT = 10
SCRUB_DAMAGED_CORRECTED = 10
SCRUB_PLANTED_ERRORS = 12
SCRUB_REFRESH_BLOCKS = 3

# Buffer pool cases. Every partition reads every channel, two of them soft-sense a damaged
# die, and more reads can be open than there are buffers
# Channel faults, one kind per channel and partition, read by position on the channel.
# Channel 5 senses its damaged die 1 softly and cuts the low transfer of one soft sense
# short. Channel 4 gets its stray beats once its first three records are written.
CHANFAULT_READS = 7
CHANFAULT_PLAN = {
    0: (0, {1: FAULT_NO_LAST}),
    1: (2, {1: FAULT_STOP_RESUME}),
    2: (0, {1: FAULT_SILENT, 4: FAULT_STOP}),
    3: (0, {1: FAULT_EXTRA_LAST}),
    4: (0, {5: FAULT_STALE_TAG}),
    5: (0, {1: (FAULT_SHORT, 1)}),
    6: (0, {1: FAULT_WRONG_TAG}),
    7: (0, {}),
}
CHANFAULT_SOFT_CHANNEL = 5
CHANFAULT_SOFT_DIE = 1
CHANFAULT_SOFT_POSITIONS = (1, 3)
CHANFAULT_STRAY = (4, 4, 3, 40)
CHANFAULT_SLACK_CYCLES = 150_000

# Channel limit cases. Each silent read is named by its partition and its position in the
# partition, and the merge-plane cases read the damaged die 1 of channel 5 softly.
CHANZERO_READS = 5
CHANZERO_SILENT = (0, 1)
CHANZERO_FRAMING = (1, 1)
CHANREWRITE_READS = 6
CHANREWRITE_SILENT = (1, 3)
CHANSATURATE_CHANNEL = 3
CHANSATURATE_READS = 6
CHANSATURATE_STOP = 3
CHANMEMERR_CHANNEL = 5
CHANMEMERR_DIE = 1
CHANMEMERR_PLAN = ("clean", "merge", "clean", "merge_short", "clean")
CHANLIMIT_SLACK_CYCLES = 300_000

POOL_PARTITIONS = 8
POOL_PER_PARTITION = 12
POOL_CONTEXTS = 8
POOL_SOFT_PARTITIONS = (6, 7)
POOL_SOFT_DIE = 1
SOFT_QUOTA_PARTITION = 1
SOFT_QUOTA_READS = 8
SOFT_QUOTA_OTHER_READS = 24

# Upset traffic, which keeps the engines behind the channels so that every codeword buffer
# is bound. Pages of the slow class fail a hard step of eight iterations and converge in
# about five soft iterations.
UPSET_HARD_LIMIT = 8
UPSET_SLOW = die.DieClass("slow", drift=40, spread=780)
UPSET_GOOD_DIE = 0
UPSET_GOOD_EVERY = 8
UPSET_GOOD_ROUNDS = 2
UPSET_RING_LOG2 = 3
UPSET_QUOTA = 4
UPSET_RESERVE = 1
UPSET_CHANNEL_ROUNDS = 4


@dataclass
class Partition:
    index: int
    region_base: int
    region_size: int
    ring_log2: int = 6
    cpl_log2: int = 4
    mask: int = 0xF
    weight: int = 1
    quota: int = 4
    reserve: int = 1
    settings: LadderSettings = field(default_factory=LadderSettings)
    lut: list = field(default_factory=lambda: [HARD_LUT] * 8 + [SOFT_LUT, HARD_LUT])

    @property
    def ring_base(self):
        return 0x0010_0000 + 0x1_0000 * self.index

    @property
    def cpl_base(self):
        return 0x0020_0000 + 0x1_0000 * self.index

    def registers(self):
        s = self.settings
        words = [
            self.ring_base,
            self.ring_log2,
            self.cpl_base,
            self.cpl_log2,
            self.region_base | (self.region_size << 8),
            self.mask | (self.weight << 8) | (self.quota << 16) | (self.reserve << 24),
            s.hard_limit | (s.soft_limit << 8) | (s.erased_threshold << 16),
            s.base_offset | (s.soft_offset << 8) | (int(s.soft_enable) << 16)
            | (s.retry_count << 24),
            sum(s.retry_offset[k] << (8 * k) for k in range(4)),
            sum(s.retry_offset[4 + k] << (8 * k) for k in range(3)),
            s.refresh_step | (s.refresh_corrected << 16),
        ]
        steps = [sum((entry & 0xF) << (4 * n) for n, entry in enumerate(lut)) for lut in self.lut]
        words += [steps[2 * k] | (steps[2 * k + 1] << 16) for k in range(5)]
        return words


@dataclass
class Descriptor:
    partition: int
    channel: int
    die: int
    block: int
    page: int
    codeword: int
    destination: int = 0
    tag: int = 0
    erased: bool = False
    fault: int = FAULT_NONE
    fault_transfer: int = -1
    bus_error: bool = False
    flips: list = field(default_factory=list)
    settings_from: int = -1
    data: object = None
    merge_error: bool = False


@dataclass
class Change:
    partition: int
    after: int
    refused: bool
    settings: Partition


@dataclass
class Scenario:
    name: str
    seed: int
    partitions: list
    descriptors: list
    die_map: dict = field(default_factory=lambda: dict(die.DEFAULT_MAP))
    slack_cycles: int = 200_000
    changes: list = field(default_factory=list)
    every_step: int = 0
    patrols: list = field(default_factory=list)
    fault_records: bool = False
    strays: list = field(default_factory=list)
    read_lines: bool = False


@dataclass
class Patrol:
    partition: int
    region: scrub.Region
    budget: int
    erased: set = field(default_factory=set)
    planted: dict = field(default_factory=dict)


def die_classes(die_map):
    return {
        (c, d): die_map.get((c, d), die.GOOD) for c in range(8) for d in range(NUM_DIES)
    }


def hex_words(bits, width):
    """Hex tokens of consecutive groups of bits, bit 0 of a group at its LSB."""
    packed = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()
    size = width // 8
    return [
        f"{int.from_bytes(packed[k:k + size], 'little'):0{width // 4}x}"
        for k in range(0, len(packed), size)
    ]


def sector_words(sector):
    data = bytes(sector)
    return [f"{int.from_bytes(data[16 * m:16 * m + 16], 'little'):032x}" for m in range(SECTOR_BEATS)]


def malformed(descriptor):
    return not ladder.descriptor_valid(descriptor.channel, descriptor.codeword, descriptor.destination)


def decode_words(code, layers):
    """Table words that a decode of the given number of layers reads, one per engine cycle."""
    counts = code.layer_word_counts
    full, rest = divmod(int(layers), len(counts))
    return full * sum(counts) + sum(counts[:rest])


def run_ladder(code, stored, descriptor, partition, die_map, trace=None, steps=None):
    """Completion of one descriptor on exactly what the die model returns.

    With steps given, every channel read is appended as (step, kind, offset, words, cost,
    cycles): the table words its decode reads, the booked cost of a decode that stops
    where this one stops and the engine cycles of the decode, all zero for a read that
    ends before any decode."""
    s = partition.settings
    address = (descriptor.channel, descriptor.die, descriptor.block, descriptor.page,
               descriptor.codeword)
    if malformed(descriptor):
        return dict(status=Status.DESCRIPTOR_ERROR, step=0), None
    failing = descriptor.fault in FAILING_FAULTS
    if failing and descriptor.fault_transfer < 0:
        return dict(status=Status.CHANNEL_ERROR, step=0), None

    step = ladder.STEP_HARD
    while True:
        offset = ladder.read_offset(step, s)
        lut = np.array(partition.lut[step], dtype=np.int16)
        if ladder.read_kind(step) == ladder.ReadKind.SOFT:
            # A failed transfer of the soft sense ends the read at this step, and a
            # merge-plane memory error of the same read gives way to it
            if failing:
                return dict(status=Status.CHANNEL_ERROR, step=step), None
            if descriptor.merge_error:
                return dict(status=Status.MEMORY_ERROR, step=step), None
            center, low, high = die.soft_sense(stored, offset, *address, die_map=die_map)
            llr = lut[2 * (low == high).astype(np.int64) + center]
        else:
            read = die.hard_read(stored, offset, *address, die_map=die_map)
            zeros = int((read == 0).sum())
            if ladder.is_erased(step, zeros, s):
                if steps is not None:
                    steps.append((step, int(ladder.read_kind(step)), offset, 0, 0, 0))
                return dict(status=Status.ERASED, step=0), np.full(2064, 0xFF, np.uint8)
            llr = lut[read.astype(np.int64)]

        # Raw step writes the hard decisions of the channel values
        if step == ladder.STEP_RAW:
            if steps is not None:
                steps.append((step, int(ladder.read_kind(step)), offset, 0, scrub.max_cost(0),
                              engine_cycles(code, 0, raw=True)))
            raw = (llr[:SECTOR_BITS] < 0).astype(np.uint8)
            return dict(status=Status.UNCORRECTABLE, step=step), bch.sector_bytes(raw)

        result = decode(code, llr, ladder.iteration_limit(step, s))
        if steps is not None:
            steps.append((step, int(ladder.read_kind(step)), offset,
                          decode_words(code, result.layers[0]),
                          scrub.max_cost(int(result.iterations[0])),
                          engine_cycles(code, int(result.layers[0]))))
        if result.status[0] == DecodeStatus.CONVERGED:
            outer = bch.decode(result.hard[0][: bch.BITS])
            if trace is not None:
                trace.append((step, outer.status.name, result.hard[0][: bch.BITS].copy()))
            if outer.status == bch.BchStatus.CORRECTED:
                record = dict(status=Status.OK, step=step, iterations=int(result.iterations[0]),
                              ldpc=int(result.corrected[0]), bch=outer.count)
                return record, bch.sector_bytes(outer.bits)
        elif trace is not None:
            trace.append((step, "LDPC_FAILED", None))
        step = ladder.next_step(step, s)


def patrol_section(scenario, code, rng, used, partitions, lines):
    """Pages of every patrol region, the patrol settings, the walk and the refresh queue."""
    tail = []
    queue = scrub.RefreshQueue()
    requests = {}
    mixed = set()
    posting = set()
    for patrol in scenario.patrols:
        p = partitions[patrol.partition]
        r = patrol.region
        tail.append(f"patrol {patrol.partition} {r.first_block | r.last_block << 16:08x} "
                    f"{r.channels | r.dies << 8 | 1 << 31:08x} {patrol.budget:08x} "
                    f"{r.first_page | r.last_page << 16:08x} {scrub.pass_length(r)}")
        outcomes = {}
        for index, address in enumerate(scrub.walk(r)):
            if address in used:
                raise ValueError(f"patrol address {address} also read by the host")
            used.add(address)

            # Leave the page erased, or write it with any planted BCH errors
            stored = np.ones(CODE_BITS, dtype=np.uint8)
            if index not in patrol.erased:
                data = rng.integers(0, 2, SECTOR_BITS, dtype=np.uint8)
                info = np.zeros(INFO_BITS, dtype=np.uint8)
                info[: bch.BITS] = bch.encode(data)
                info[patrol.planted.get(index, [])] ^= 1
                stored = code.encode(info)[0]
                lines.append("page " + " ".join(str(v) for v in address))
                lines.append(" ".join(hex_words(stored, CIRCULANT)))

            # Walk line: outcome, reasons and every channel read with its engine cycles
            steps = []
            record, _ = run_ladder(code, stored, Descriptor(patrol.partition, *address), p,
                                   scenario.die_map, steps=steps)
            outcome = (Status(record["status"]).name, record["step"])
            outcomes[outcome] = outcomes.get(outcome, 0) + 1
            reasons = scrub.refresh_reasons(record["status"], record["step"],
                                            record.get("ldpc", 0), p.settings.refresh_step,
                                            p.settings.refresh_corrected)
            reads = " ".join(f"{kind} {offset} {words} {cost}"
                             for _, kind, offset, words, cost, _ in steps)
            tail.append(f"walk {patrol.partition} {index} "
                        + " ".join(str(v) for v in address)
                        + f" {int(record['status'])} {record['step']} {record.get('ldpc', 0)} "
                        f"{reasons} {len(steps)} {reads}")

            # Queue the request as the block would, in walk order
            if reasons:
                key = (patrol.partition, address[0], address[1], address[2])
                if key in requests and (queue_reasons(queue, key) | reasons) != reasons:
                    mixed.add(key)
                queue.push(key, reasons)
                requests[key] = requests.get(key, 0) + 1
                posting.add(patrol.partition)
        text = ", ".join(f"{name} step {step}: {n}" for (name, step), n in sorted(outcomes.items()))
        print(f"{scenario.name}: partition {patrol.partition} patrols "
              f"{scrub.pass_length(r)} codewords ({text})", flush=True)

    # Only one partition's walk fixes the order of the queue
    if not scenario.patrols:
        return tail
    tail += [f"scrubbed {r}" for r in scrubbed_instances()]
    if scenario.refresh or len(posting) > 1:
        raise ValueError("refresh requests of several sources leave the queue order to timing")
    if len(queue.entries) < SCRUB_REFRESH_BLOCKS or not mixed or queue.dropped:
        raise ValueError(f"{len(queue.entries)} refresh blocks, {len(mixed)} merged with "
                         f"other reasons, {queue.dropped} dropped")
    for (partition, channel, die_number, block), reasons in queue.entries:
        tail.append(f"refresh {partition} {channel} {die_number} {block} {reasons} "
                    f"{requests[(partition, channel, die_number, block)]}")
        print(f"{scenario.name}: refresh partition {partition} channel {channel} die "
              f"{die_number} block {block}, reasons {reasons} from "
              f"{requests[(partition, channel, die_number, block)]} requests", flush=True)
    return tail


def scrubbed_instances(path=INTERFACE_PATH):
    """Instances r of the "Scrubbed RAMs" table of the interface chapter."""
    lines = path.read_text().splitlines()
    start = lines.index(".. list-table:: Scrubbed RAMs")
    rows = []
    for line in lines[start + 1:]:
        text = line.strip()
        if line and not line.startswith(" "):
            break
        if text.startswith("* - "):
            rows.append([text[4:]])
        elif text.startswith("- ") and rows:
            rows[-1].append(text[2:])
    instances = []
    for row in rows[1:]:
        if len(row) != 3:
            raise ValueError(f"scrubbed RAM row {row} has no instance column")
        instances += expand_instances(row[2])
    if not instances or len(set(instances)) != len(instances):
        raise ValueError(f"scrubbed RAM instances {instances}")
    return sorted(instances)


def expand_instances(text):
    """Instance numbers of one table cell, such as 0, 101 and 102, or 47 + 14e."""
    values = []
    for part in text.replace(" and ", ",").split(","):
        part = part.replace("``", "").replace(" ", "")
        if part.isdigit():
            values.append(int(part))
        elif part.endswith("e") and part.count("+") == 1:
            base, stride = part[:-1].split("+")
            values += [int(base) + int(stride) * engine for engine in range(NUM_ENGINES)]
        else:
            raise ValueError(f"scrubbed RAM instance {text!r} not understood")
    return values


def queue_reasons(queue, key):
    return next((reasons for entry, reasons in queue.entries if entry == key), 0)


def build(scenario, code, out):
    rng = np.random.default_rng(scenario.seed)
    scenario.refresh = {}
    partitions = {p.index: p for p in scenario.partitions}
    classes = die_classes(scenario.die_map)
    counts = {p: 0 for p in partitions}
    used = set()
    lines = [f"scenario {scenario.name} {scenario.slack_cycles}"]
    for (c, d), kind in sorted(classes.items()):
        lines.append(f"die {c} {d} {kind.drift} {kind.spread}")
    for p in scenario.partitions:
        lines.append(f"partition {p.index} " + " ".join(f"{w:08x}" for w in p.registers()))

    # Settings applied under traffic, the accepted ones from their first descriptor on
    views = {}
    for change in scenario.changes:
        lines.append(f"change {change.partition} {change.after} {int(change.refused)} "
                     + " ".join(f"{w:08x}" for w in change.settings.registers()))
        if not change.refused:
            views.setdefault(change.partition, []).append(change)

    summary = {}
    iterations = []
    spent = {p.index: 0 for p in scenario.partitions}
    reads = []
    for number, d in enumerate(scenario.descriptors):
        p = partitions[d.partition]
        index = counts[d.partition]
        counts[d.partition] += 1
        for change in views.get(d.partition, []):
            if index >= change.after:
                p = change.settings
        if d.destination == 0:
            d.destination = 0x0100_0000 + 0x1000 * number
        if d.tag == 0:
            d.tag = (d.partition << 12) | (index & 0xFFF)
        address = (d.channel, d.die, d.block, d.page, d.codeword)

        # Encode random data and metadata into the page image
        stored = np.ones(CODE_BITS, dtype=np.uint8)
        if not malformed(d):
            if address in used:
                raise ValueError(f"NAND address {address} used twice")
            used.add(address)
            data = rng.integers(0, 2, SECTOR_BITS, dtype=np.uint8) if d.data is None else d.data
            info = np.zeros(INFO_BITS, dtype=np.uint8)
            info[: bch.BITS] = bch.encode(data)
            clean = info[: bch.BITS].copy() if not d.erased else np.ones(bch.BITS, np.uint8)
            info[d.flips] ^= 1
            codeword = code.encode(info)[0]
            if not d.erased:
                stored = codeword
                lines.append("page " + " ".join(str(v) for v in address))
                lines.append(" ".join(hex_words(stored, CIRCULANT)))
            if d.fault != FAULT_NONE and d.fault_transfer < 0:
                lines.append("fault " + " ".join(str(v) for v in address) + f" {d.fault}")
            elif d.fault != FAULT_NONE:
                lines.append("softfault " + " ".join(str(v) for v in address)
                             + f" {d.fault} {d.fault_transfer}")

        trace = [] if d.flips or (d.erased and scenario.name == "erasedretry") else None
        steps = []
        record, sector = run_ladder(code, stored, d, p, scenario.die_map, trace, steps)
        if d.fault_transfer >= 0 and record["step"] != ladder.STEP_SOFT:
            raise ValueError(f"descriptor {number} never reaches the soft sense of its fault")
        if d.merge_error and record["step"] != ladder.STEP_SOFT:
            raise ValueError(f"descriptor {number} never reaches the soft sense of its merge error")
        spent[d.partition] += sum(cycles for *_, cycles in steps)
        if trace is not None:
            report_residuals(scenario.name, number, d, trace, clean, record)
        record.setdefault("iterations", 0)
        record.setdefault("ldpc", 0)
        record.setdefault("bch", 0)
        status = record["status"]
        # A success must return the encoded data itself
        if status == Status.OK:
            original = bch.sector_bytes(data)
            if not np.array_equal(sector, original):
                print(f"warning: descriptor {number} decodes to other data in the model",
                      flush=True)
            sector = original
        if d.bus_error and status in (Status.OK, Status.ERASED, Status.UNCORRECTABLE):
            status = Status.BUS_ERROR
        refresh = int(ladder.needs_refresh(record["status"], record["step"], record["ldpc"],
                                           p.settings))
        dword1 = d.tag | (d.channel << 16) | (d.codeword << 20) | (d.die << 24)
        dword2 = d.block | (d.page << 16)
        lines.append(f"descriptor {d.partition} {index} {d.destination:08x} {dword1:08x} "
                     f"{dword2:08x} {int(d.bus_error)}")
        # Iterations and corrected counts are reported for status OK only
        reported = (record["iterations"], record["ldpc"], record["bch"])
        if status == Status.BUS_ERROR:
            reported = (0, 0, 0)
        lines.append(f"expect {int(status)} {record['step']} {reported[0]} {reported[1]} "
                     f"{reported[2]} {refresh}")
        writes = status in (Status.OK, Status.ERASED, Status.UNCORRECTABLE)
        lines.append("sector " + (" ".join(sector_words(sector)) if writes else "none"))
        if status == Status.OK:
            iterations.append(record["iterations"])
        key = (Status(status).name, record["step"])
        summary[key] = summary.get(key, 0) + 1
        reasons = scrub.refresh_reasons(record["status"], record["step"], record["ldpc"],
                                        p.settings.refresh_step, p.settings.refresh_corrected)
        if reasons:
            key = (d.partition, d.channel, d.die, d.block)
            scenario.refresh[key] = scenario.refresh.get(key, 0) | reasons
        if scenario.fault_records:
            lines += fault_records(code, stored, d, p, scenario.die_map, steps)
        if scenario.read_lines:
            reads.append(f"reads {number} {len(steps)} "
                         + " ".join(f"{kind} {offset}" for _, kind, offset, *_ in steps))
        if (number + 1) % PROGRESS_DESCRIPTORS == 0:
            print(f"{scenario.name}: {number + 1} of {len(scenario.descriptors)} descriptors",
                  flush=True)
    # Engine cycles of every partition's decodes, 0 for a partition without descriptors
    for partition, cycles in sorted(spent.items()):
        lines.append(f"engine {partition} {cycles}")

    # Blocks that host reads ask to refresh, in no particular order
    if not scenario.patrols:
        for (partition, channel, die_number, block), reasons in sorted(scenario.refresh.items()):
            lines.append(f"hostrefresh {partition} {channel} {die_number} {block} {reasons}")
        if scenario.refresh:
            print(f"{scenario.name}: {len(scenario.refresh)} blocks to refresh", flush=True)
    for channel, partition, after, beats in scenario.strays:
        lines.append(f"stray {channel} {partition} {after} {beats}")
    patrol_lines = patrol_section(scenario, code, rng, used, partitions, lines)
    lines.append("end")
    lines += patrol_lines
    lines += reads
    out.write_text("\n".join(lines) + "\n")
    text = ", ".join(f"{name} step {step}: {n}" for (name, step), n in sorted(summary.items()))
    missing = set(range(scenario.every_step)) - {step for _, step in summary}
    if missing:
        sys.exit(f"{scenario.name}: no descriptor finishes at step {sorted(missing)}")
    print(f"{scenario.name}: {len(scenario.descriptors)} descriptors ({text})", flush=True)
    if iterations:
        print(f"{scenario.name}: mean iterations of OK reads {np.mean(iterations):.2f}", flush=True)


def fault_records(code, stored, d, partition, die_map, steps):
    """Record of the descriptor for a channel fault at each of its channel reads.

    The reads are those of the run without the descriptor's own fault, because a fault on
    a neighbouring read can end this descriptor at any read it would have sent."""
    if malformed(d):
        return []
    if d.fault in FAILING_FAULTS or d.merge_error:
        steps = []
        clean = replace(d, fault=FAULT_NONE, fault_transfer=-1, merge_error=False)
        run_ladder(code, stored, clean, partition, die_map, None, steps)
    lines = []
    for read, (step, *_) in enumerate(steps):
        refresh = int(ladder.needs_refresh(Status.CHANNEL_ERROR, step, 0, partition.settings))
        lines.append(f"chanfail {read} {int(Status.CHANNEL_ERROR)} {step} 0 0 0 {refresh}")
    return lines


def report_residuals(name, number, d, trace, clean, record):
    """Print the errors that reach BCH at every step of a page with planted BCH errors."""
    steps = []
    for step, outcome, hard in trace:
        residual = "" if hard is None else f" with {int((hard != clean).sum())} errors"
        steps.append(f"step {step} {outcome}{residual}")
    final = Status(record["status"]).name
    planted = "erased page" if d.erased else f"{len(d.flips)} BCH errors planted"
    print(f"{name}: descriptor {number}, {planted}: "
          + ", ".join(steps) + f", completes {final} at step {record['step']}", flush=True)


# Scenarios


def standard_settings(**changes):
    settings = LadderSettings(
        base_offset=0,
        retry_offset=list(WORN_RETRIES),
        retry_count=3,
        soft_offset=DAMAGED_SOFT_OFFSET,
        soft_enable=True,
        hard_limit=8,
        soft_limit=20,
        erased_threshold=64,
    )
    for key, value in changes.items():
        setattr(settings, key, value)
    return settings


def even_partitions(count, **changes):
    size = 120 // count
    return [
        Partition(index=p, region_base=p * size, region_size=size,
                  settings=standard_settings(), **changes)
        for p in range(count)
    ]


def random_address(rng, used, channel=None, die_number=None):
    while True:
        address = (
            int(rng.integers(8)) if channel is None else channel,
            int(rng.integers(8)) if die_number is None else die_number,
            int(rng.integers(4096)),
            int(rng.integers(1024)),
            int(rng.integers(8)),
        )
        if address not in used:
            used.add(address)
            return address


def smoke(seed):
    rng = np.random.default_rng(seed)
    partitions = even_partitions(1)
    used = set()
    descriptors = [Descriptor(0, *random_address(rng, used, 0, 0)) for _ in range(6)]
    return Scenario("smoke", seed, partitions, descriptors)


def random_traffic(seed, count=64):
    rng = np.random.default_rng(seed)
    partitions = even_partitions(8)
    for p in partitions:
        p.weight = int(rng.integers(1, 16))
        p.mask = int(rng.integers(1, 16))
        p.quota = 4
        p.reserve = 2
    partitions[3].settings.refresh_step = 1
    partitions[5].settings.refresh_corrected = 20
    used = set()
    descriptors = []
    for number in range(count):
        if number % 31 == 20:
            # Soft sense of a damaged die with the step threshold of partition 3
            d = Descriptor(3, *random_address(rng, used, *BUS_ERROR_SOFT_DIE))
            d.bus_error = True
        else:
            d = Descriptor(int(rng.integers(8)), *random_address(rng, used))
        if number % 23 == 7:
            d.channel = 9
        if number % 29 == 11:
            d.destination = 0x0100_0000 + 0x1000 * number + 8
        if number % 19 == 14:
            d.codeword = 8 + number % 8
        if number % 31 == 5:
            d.bus_error = True
        descriptors.append(d)
    return Scenario(f"random{seed}", seed, partitions, descriptors)


def shared_quota(seed):
    rng = np.random.default_rng(seed)
    held = Partition(index=1, region_base=0, region_size=16, quota=1, reserve=0, mask=0x1,
                     settings=standard_settings(retry_count=0, soft_limit=30))
    other = Partition(index=2, region_base=16, region_size=16, quota=4, reserve=2,
                      settings=standard_settings())
    used = set()
    descriptors = []
    for _ in range(6):
        descriptors.append(Descriptor(1, *random_address(rng, used, 5, 1)))
        descriptors.append(Descriptor(2, *random_address(rng, used, 5, 0)))
    return Scenario("quota", seed, [held, other], descriptors)


def dead_die(seed):
    rng = np.random.default_rng(seed)
    partitions = [Partition(index=0, region_base=0, region_size=8,
                            settings=standard_settings(retry_count=2, soft_limit=10))]
    used = set()
    descriptors = [Descriptor(0, *random_address(rng, used, 7, 7)) for _ in range(2)]
    return Scenario("dead", seed, partitions, descriptors)


def erased_and_errors(seed):
    rng = np.random.default_rng(seed)
    partitions = [Partition(index=4, region_base=40, region_size=8, quota=2, reserve=1,
                            settings=standard_settings())]
    used = set()
    descriptors = []
    kinds = [FAULT_FLAG, FAULT_SHORT, FAULT_LONG]
    for number in range(20):
        d = Descriptor(4, *random_address(rng, used, number % 2, 0))
        if number % 2 == 0:
            d.erased = True
        else:
            d.fault = kinds[(number // 2) % 3]
        descriptors.append(d)
    descriptors += [Descriptor(4, *random_address(rng, used, 2, 0)) for _ in range(4)]

    # Fail the centre and then the low transfer of a soft sense on each damaged die, each
    # followed by a good soft sense on the same channel
    for (channel, die_number), (kind, transfer) in zip(SOFT_FAULT_DIES, SOFT_FAULTS):
        d = Descriptor(4, *random_address(rng, used, channel, die_number))
        d.fault = kind
        d.fault_transfer = transfer
        descriptors.append(d)
        descriptors.append(Descriptor(4, *random_address(rng, used, channel, die_number)))

    # Short and long transfers are framing faults, which also end the next read of the channel
    scenario = Scenario("erased", seed, partitions, descriptors)
    scenario.fault_records = True
    return scenario


def reset_traffic(seed):
    rng = np.random.default_rng(seed)
    partitions = even_partitions(2)
    used = set()
    descriptors = [Descriptor(n % 2, *random_address(rng, used, n % 4, 0)) for n in range(8)]
    return Scenario("reset", seed, partitions, descriptors)


def write_stall(seed):
    rng = np.random.default_rng(seed)
    holder = Partition(index=0, region_base=0, region_size=4, settings=standard_settings())
    soft = Partition(index=6, region_base=60, region_size=8, mask=0xE,
                     settings=standard_settings(retry_count=0))
    used = set()
    descriptors = [Descriptor(0, *random_address(rng, used, 0, 1)) for _ in range(10)]
    descriptors += [Descriptor(6, *random_address(rng, used, 6, 3)) for _ in range(4)]
    return Scenario("stall", seed, [holder, soft], descriptors)


def full_ring(seed):
    rng = np.random.default_rng(seed)
    held = Partition(index=1, region_base=0, region_size=16, cpl_log2=2,
                     settings=standard_settings())
    other = Partition(index=2, region_base=16, region_size=16, settings=standard_settings())
    used = set()
    descriptors = []
    for number in range(10):
        descriptors.append(Descriptor(1, *random_address(rng, used, 2 * (number % 3), 4)))
        descriptors.append(Descriptor(2, *random_address(rng, used, 2 * (number % 3) + 2, 5)))
    return Scenario("ringfull", seed, [held, other], descriptors)


def channel_faults(seed):
    rng = np.random.default_rng(seed)
    partitions = even_partitions(8)
    used = set()
    descriptors = []
    for position in range(CHANFAULT_READS):
        for channel, (die_number, faults) in sorted(CHANFAULT_PLAN.items()):
            if channel == CHANFAULT_SOFT_CHANNEL and position in CHANFAULT_SOFT_POSITIONS:
                die_number = CHANFAULT_SOFT_DIE
            d = Descriptor(channel, *random_address(rng, used, channel, die_number))
            fault = faults.get(position, FAULT_NONE)
            if isinstance(fault, tuple):
                d.fault, d.fault_transfer = fault
            else:
                d.fault = fault
            descriptors.append(d)
    scenario = Scenario("chanfault", seed, partitions, descriptors,
                        slack_cycles=CHANFAULT_SLACK_CYCLES)
    scenario.fault_records = True
    scenario.strays = [CHANFAULT_STRAY]
    return scenario


def one_channel_each(rng, partitions, reads, faults):
    """Descriptors of partitions that each read their own channel, with faults by position."""
    used = set()
    descriptors = []
    for position in range(reads):
        for p in partitions:
            d = Descriptor(p.index, *random_address(rng, used, p.index, 0))
            d.fault = faults.get((p.index, position), FAULT_NONE)
            descriptors.append(d)
    return descriptors


def channel_zero_timeout(seed):
    """A silent read under a disabled timer beside a framing fault and a clean channel."""
    rng = np.random.default_rng(seed)
    partitions = even_partitions(3)
    faults = {CHANZERO_SILENT: FAULT_SILENT, CHANZERO_FRAMING: FAULT_EXTRA_LAST}
    descriptors = one_channel_each(rng, partitions, CHANZERO_READS, faults)
    scenario = Scenario("chanzero", seed, partitions, descriptors,
                        slack_cycles=CHANLIMIT_SLACK_CYCLES)
    scenario.fault_records = True
    return scenario


def channel_rewrite(seed):
    """Two silent reads of one partition on channel 0."""
    rng = np.random.default_rng(seed)
    partitions = even_partitions(1)
    faults = {(0, position): FAULT_SILENT for position in CHANREWRITE_SILENT}
    descriptors = one_channel_each(rng, partitions, CHANREWRITE_READS, faults)
    scenario = Scenario("chanrewrite", seed, partitions, descriptors,
                        slack_cycles=CHANLIMIT_SLACK_CYCLES)
    scenario.fault_records = True
    return scenario


def channel_saturate(seed):
    """Reads of one partition on the channel that takes the stray beats, one of them stopped
    until its timeout."""
    rng = np.random.default_rng(seed)
    partitions = even_partitions(1)
    used = set()
    descriptors = [Descriptor(0, *random_address(rng, used, CHANSATURATE_CHANNEL, 0))
                   for _ in range(CHANSATURATE_READS)]
    descriptors[CHANSATURATE_STOP].fault = FAULT_STOP_AT_TIMEOUT
    scenario = Scenario("chansaturate", seed, partitions, descriptors,
                        slack_cycles=CHANLIMIT_SLACK_CYCLES)
    scenario.fault_records = True
    return scenario


def channel_memory_error(seed):
    """Soft senses of a damaged die, two of them with a merge-plane memory error and the
    second of these with a high transfer cut short."""
    rng = np.random.default_rng(seed)
    partitions = [Partition(index=0, region_base=0, region_size=8, quota=2, reserve=1,
                            settings=standard_settings(retry_count=0))]
    used = set()
    descriptors = []
    for kind in CHANMEMERR_PLAN:
        d = Descriptor(0, *random_address(rng, used, CHANMEMERR_CHANNEL, CHANMEMERR_DIE))
        d.merge_error = kind != "clean"
        if kind == "merge_short":
            d.fault, d.fault_transfer = FAULT_SHORT, 2
        descriptors.append(d)
    scenario = Scenario("chanmemerr", seed, partitions, descriptors,
                        slack_cycles=CHANLIMIT_SLACK_CYCLES)
    scenario.fault_records = True
    return scenario


def operating_class():
    """Die class whose index-0 error rate is the largest at or below the operating point."""
    values = dict(line.split() for line in OPERATING_POINT_PATH.read_text().splitlines() if line)
    target = float(values["bit_error_rate"])
    best = die.GOOD
    for spread in range(600, 800):
        kind = die.DieClass("operating", drift=40, spread=spread)
        if die.error_rate(kind, 0) <= target:
            best = kind
    return best, target


def throughput(seed, partition_count, per_channel):
    rng = np.random.default_rng(seed)
    kind, target = operating_class()
    print(f"operating point: bit error rate {target}, die spread {kind.spread} gives "
          f"{die.error_rate(kind, 0):.5f}", flush=True)
    partitions = even_partitions(partition_count)
    for p in partitions:
        p.quota = 16 if partition_count == 1 else 4
        p.reserve = 0 if partition_count == 1 else 2
        p.ring_log2 = 8
        p.cpl_log2 = 8
        p.settings.hard_limit = 20
    used = set()
    descriptors = []
    for number in range(8 * per_channel):
        channel = number % 8
        descriptors.append(Descriptor(int(number // 8) % partition_count if partition_count > 1
                                      else 0, *random_address(rng, used, channel)))
    die_map = {(c, d): kind for c in range(8) for d in range(NUM_DIES)}
    return Scenario(f"throughput{partition_count}", seed, partitions, descriptors, die_map,
                    slack_cycles=400_000)


def full_pool(seed):
    """Eight partitions whose quotas add up to twice the buffers, on every channel."""
    rng = np.random.default_rng(seed)
    partitions = []
    for p in range(POOL_PARTITIONS):
        retries = 0 if p in POOL_SOFT_PARTITIONS else 3
        partitions.append(Partition(index=p, region_base=p * POOL_CONTEXTS,
                                    region_size=POOL_CONTEXTS, ring_log2=4, cpl_log2=4, quota=4,
                                    reserve=1, settings=standard_settings(retry_count=retries)))
    die_map = {(c, POOL_SOFT_DIE): die.DAMAGED for c in range(8)}
    used = set()
    descriptors = []
    for number in range(POOL_PER_PARTITION):
        for p in range(POOL_PARTITIONS):
            die_number = POOL_SOFT_DIE if p in POOL_SOFT_PARTITIONS else 0
            descriptors.append(Descriptor(p, *random_address(rng, used, (p + number) % 8,
                                                             die_number)))
    return Scenario("fullpool", seed, partitions, descriptors, die_map, slack_cycles=400_000)


def soft_quota(seed):
    """Soft senses of a partition that shares engine 0 and is held at a quota of two."""
    rng = np.random.default_rng(seed)
    soft = Partition(index=SOFT_QUOTA_PARTITION, region_base=0, region_size=8, quota=2,
                     reserve=1, mask=0x1, settings=standard_settings(retry_count=0))
    other = Partition(index=3, region_base=8, region_size=16, quota=4, reserve=2,
                      settings=standard_settings())
    die_map = {(c, POOL_SOFT_DIE): die.DAMAGED for c in range(8)}
    used = set()
    descriptors = []
    for number in range(SOFT_QUOTA_OTHER_READS):
        if number < SOFT_QUOTA_READS:
            descriptors.append(Descriptor(SOFT_QUOTA_PARTITION,
                                          *random_address(rng, used, number % 8, POOL_SOFT_DIE)))
        descriptors.append(Descriptor(3, *random_address(rng, used, number % 8, 0)))
    return Scenario("softquota", seed, [soft, other], descriptors, die_map, slack_cycles=400_000)


def upset_traffic(seed, count):
    """Eight partitions that read every channel in turn, mostly soft senses behind long decodes.

    Descriptor n goes to partition n mod 8 and reads channel (n + n // 32) mod 8, so that
    every round of eight descriptors reads each channel once and each partition moves to
    the next channel after four rounds. Every partition has no retry. After the first two
    rounds, seven descriptors in eight read a die of the slow class, whose page fails the
    hard step after eight iterations and converges at the soft step (offset 0), so that soft
    reads come from every partition. The others read a good die, which passes the hard step.

    The first two rounds read good dies only. A BCH decoder takes the second slot of its
    sector buffer only while the first is busy, and decoder 1 gets a sector only while
    decoder 0 is busy or not ready, so the scattered good reads of later rounds seldom fill
    both slots of both decoders. The sixteen hard decodes at the start reach the decoders
    together and do, while the upset trials on the sector buffers wait for a read.

    A buffer is bound only at the first beat of a read's data and the lowest free buffer is
    taken, so buffer b is written only while b others are held. A hard step of eight
    iterations and a soft step of about five take the engines longer than the channels take
    to bring the pages in, so the reads wait for an engine with their buffers bound and the
    pool stays close to full. Quotas of four with reserves of one (eight in all) let each
    partition hold up to three buffers while it senses the next page, and rings of eight
    entries keep enough reads in flight. The ladder queue of a channel still holds reads of
    one partition behind each other, so the links between them are read.
    """
    rng = np.random.default_rng(seed)
    partitions = even_partitions(8)
    for p in partitions:
        p.weight = int(rng.integers(1, 16))
        p.quota = UPSET_QUOTA
        p.reserve = UPSET_RESERVE
        p.ring_log2 = UPSET_RING_LOG2
        p.settings.retry_count = 0
        p.settings.hard_limit = UPSET_HARD_LIMIT
        p.settings.soft_offset = 0
    die_map = {(c, d): UPSET_SLOW for c in range(8) for d in range(NUM_DIES)}
    for c in range(8):
        die_map[(c, UPSET_GOOD_DIE)] = die.GOOD
    used = set()
    descriptors = []
    for number in range(count):
        round_number, partition = divmod(number, 8)
        channel = (partition + round_number // UPSET_CHANNEL_ROUNDS) % 8
        if (round_number < UPSET_GOOD_ROUNDS
                or (partition + round_number) % UPSET_GOOD_EVERY == UPSET_GOOD_EVERY - 1):
            die_number = UPSET_GOOD_DIE
        else:
            die_number = int(rng.integers(UPSET_GOOD_DIE + 1, NUM_DIES))
        descriptors.append(Descriptor(partition, *random_address(rng, used, channel, die_number)))
    return Scenario(f"upset{seed}", seed, partitions, descriptors, die_map,
                    slack_cycles=2_000_000)


def isolation(name, seed):
    """Partition 0 on dead dies in soft decode, partitions 1 to 7 backlogged with ordinary pages."""
    rng = np.random.default_rng(seed)
    kind, _ = operating_class()
    weights = [4] * 8 if name == "isolation_equal" else list(ISOLATION_WEIGHTS)
    masks = [0xF] * 8
    if name == "isolation_mask":
        masks[0] = 0x3
    quotas, reserves = buffer_supply(weights, masks)
    if name == "isolation_fixed":
        quotas, reserves = [4] * 8, [2] * 8
    print(f"{name}: weights {weights}, quotas {quotas}, reserves {reserves}", flush=True)
    partitions = []
    for p, weight in enumerate(weights):
        partition = Partition(index=p, region_base=0 if p == 0 else 8 + 16 * (p - 1),
                              region_size=4 if p == 0 else 16, weight=weight, mask=masks[p],
                              quota=quotas[p], reserve=reserves[p], ring_log2=4, cpl_log2=8,
                              settings=standard_settings(hard_limit=20))
        partitions.append(partition)

    # Fail the first hard step and the soft step, at the largest booked cost
    aggressor = partitions[0]
    aggressor.ring_log2 = 4
    aggressor.settings = standard_settings(retry_count=0, hard_limit=8, soft_limit=60)
    die_map = {(c, d): kind for c in range(8) for d in range(NUM_DIES)}
    for c in range(8):
        die_map[(c, ISOLATION_DIE)] = die.DEAD

    # Size every ring for the run with margin over the share it would get without partition 0
    cycles = ISOLATION_WARMUP + ISOLATION_STEP * (ISOLATION_WINDOWS[name] + ISOLATION_SPAN - 1)
    heavy = [w for p, w in enumerate(weights) if p > 0]
    if name == "isolation_weight":
        heavy[ISOLATION_SWAP[1] - 1] = weights[ISOLATION_SWAP[0]]
    counts = {}
    for p in range(1, 8):
        share = min(bin(masks[p]).count("1"), NUM_ENGINES * heavy[p - 1] / sum(heavy))
        counts[p] = math.ceil(1.2 * cycles * share / SUPPLY_DECODE_CYCLES) + (1 << 4)
    share = NUM_ENGINES * weights[0] / sum(weights)
    aggressor_pages = 4 + math.ceil(2 * cycles * share / AGGRESSOR_DECODE_CYCLES)

    # Spread every partition over all channels
    used = set()
    descriptors = []
    for number in range(aggressor_pages):
        descriptors.append(Descriptor(0, *random_address(rng, used, number % 8, ISOLATION_DIE)))
    number = 0
    while any(counts.values()):
        for p in range(1, 8):
            if counts[p]:
                counts[p] -= 1
                address = random_address(rng, used, number % 8, int(rng.integers(ISOLATION_DIE)))
                descriptors.append(Descriptor(p, *address))
                number += 1
    return Scenario(name, seed, partitions, descriptors, die_map, slack_cycles=2 * cycles)


def search_bch_cases(out, seed):
    """Error patterns of nine bits that the BCH model reports as failures, and one of eight."""
    rng = np.random.default_rng(seed)
    regions = [(0, bch.SECTOR_BYTES * 8 - 128), (bch.DATA_BITS - 128, bch.DATA_BITS),
               (bch.DATA_BITS, bch.BITS), (0, bch.BITS)]
    lines = ["# BCH error patterns (bit positions of the 16,632-bit BCH word)",
             "# Written by model/write_top_vectors.py bch-search, do not edit"]
    tried = 0
    for low, high in regions:
        while True:
            tried += 1
            # Keep at least two errors inside the region and spread the rest over the word
            inside = rng.choice(np.arange(low, high), 2, replace=False).tolist()
            rest = rng.choice(bch.BITS, 7, replace=False).tolist()
            positions = sorted(set(inside + rest))
            if len(positions) != 9:
                continue
            error = np.zeros(bch.BITS, dtype=np.uint8)
            error[positions] = 1
            if bch.decode(error).status == bch.BchStatus.FAILED:
                break
        lines.append("nine " + " ".join(str(v) for v in positions))
    positions = sorted(rng.choice(bch.BITS, 8, replace=False).tolist())
    error = np.zeros(bch.BITS, dtype=np.uint8)
    error[positions] = 1
    result = bch.decode(error)
    assert result.status == bch.BchStatus.CORRECTED and result.errors == positions
    lines.append("eight " + " ".join(str(v) for v in positions))
    out.write_text("\n".join(lines) + "\n")
    print(f"bch-search: {tried} nine-bit patterns tried, 4 kept, written to {out}", flush=True)


def bch_cases():
    cases = {"nine": [], "eight": []}
    for line in BCH_CASES_PATH.read_text().splitlines():
        if line and not line.startswith("#"):
            kind, *positions = line.split()
            cases[kind].append([int(v) for v in positions])
    return cases


def nine_errors(seed):
    """Pages whose LDPC codeword carries nine BCH errors, on good and damaged dies."""
    rng = np.random.default_rng(seed)
    cases = bch_cases()
    partition = Partition(index=2, region_base=16, region_size=16,
                          settings=standard_settings(retry_count=2))
    used = set()
    descriptors = []
    for flips, (channel, die_number) in zip(cases["nine"], NINE_DIES):
        d = Descriptor(2, *random_address(rng, used, channel, die_number))
        d.flips = flips
        descriptors.append(d)
    for flips in cases["eight"]:
        d = Descriptor(2, *random_address(rng, used, 0, 0))
        d.flips = flips
        descriptors.append(d)
    return Scenario("nine", seed, [partition], descriptors)


def erased_on_retry(seed):
    """Erased pages on dies noisy enough to pass the step-0 erased check, beside ordinary ones."""
    rng = np.random.default_rng(seed)
    partition = Partition(index=5, region_base=50, region_size=10, quota=3, reserve=1,
                          settings=standard_settings(retry_count=2, erased_threshold=24))
    used = set()
    descriptors = []
    for channel, die_number in [(5, 1), (6, 3), (7, 7), (0, 0)]:
        d = Descriptor(5, *random_address(rng, used, channel, die_number))
        d.erased = True
        descriptors.append(d)
    descriptors.append(Descriptor(5, *random_address(rng, used, 6, 3)))
    return Scenario("erasedretry", seed, [partition], descriptors)


def soft_reset(seed):
    """Soft senses on damaged dies, to be interrupted by a reset."""
    rng = np.random.default_rng(seed)
    partition = Partition(index=6, region_base=60, region_size=8, quota=2, reserve=1,
                          settings=standard_settings(retry_count=0))
    used = set()
    descriptors = [Descriptor(6, *random_address(rng, used, channel, die_number))
                   for channel, die_number in [(5, 1), (6, 3), (0, 0)]]
    return Scenario("softreset", seed, [partition], descriptors)


# Limits of the BCH correction, the iteration limit and the ladder

# BCH bits at the ends of the data, metadata and parity fields and at the 64-bit beats of
# the syndrome, and the last, partial beat of the BCH word
BCH_EDGES = [0, 63, 64, bch.DATA_BITS - 129, bch.DATA_BITS - 128, bch.DATA_BITS - 1,
             bch.DATA_BITS, bch.BITS - 1]
BCH_LAST_BEAT_START = 64 * (bch.BITS // 64)
BCH_LAST_BEAT = [BCH_LAST_BEAT_START + k for k in (-1, 0, 1, 30, 31, 32)] + [bch.BITS - 2,
                                                                              bch.BITS - 1]
NEAR_RETRIES = [1, 31, 2, 30, 3, 29, 0]
CLEAN = die.DieClass("clean", drift=40, spread=300)
MIDDLE = die.DieClass("middle", drift=40, spread=720)
LATE = die.DieClass("late", drift=40, spread=765)
LATE_DIE = (2, 5)
LATE_PAGE_PATH = ROOT / "dv/tests/cases/late_page.txt"
LIMIT_SEARCH = 4096
LIMIT_BATCH = 128
LIMIT_TOP = 63
ERASED_DIE = (5, 1)
REFRESH_FULL_READS = 20


def limit_data(rng):
    return rng.integers(0, 2, SECTOR_BITS, dtype=np.uint8)


def limit_page(code, data, flips=()):
    info = np.zeros(INFO_BITS, dtype=np.uint8)
    info[: bch.BITS] = bch.encode(data)
    info[list(flips)] ^= 1
    return code.encode(info)[0]


def step_layers(code, steps):
    """Layers processed by the decode of every channel read, 0 for the raw step."""
    per_iteration = sum(code.layer_word_counts)
    counts = []
    for _, _, _, words, _, _ in steps:
        full, rest = divmod(words, per_iteration)
        layers = full * len(code.layer_word_counts)
        partial = 0
        while rest > 0:
            rest -= code.layer_word_counts[partial]
            partial += 1
        counts.append(layers + partial)
    return counts


def find_page(code, rng, used, partition, die_map, address, wanted, flips=()):
    """A descriptor whose ladder outcome passes wanted(record, steps, layers)."""
    for _ in range(LIMIT_SEARCH):
        d = Descriptor(partition.index, *random_address(rng, used, *address))
        d.data = limit_data(rng)
        d.flips = list(flips)
        stored = limit_page(code, d.data, flips)
        steps = []
        record, _ = run_ladder(code, stored, d, partition, die_map, steps=steps)
        if wanted(record, steps, step_layers(code, steps)):
            return d
        used.discard((d.channel, d.die, d.block, d.page, d.codeword))
    raise ValueError(f"no page of partition {partition.index} on {address} in {LIMIT_SEARCH}")


def search_late_page(code, out, seed):
    """A page of the late class that converges in the extension layers at limit 63."""
    rng = np.random.default_rng(seed)
    data = limit_data(np.random.default_rng(seed))
    stored = limit_page(code, data)
    die_map = {LATE_DIE: LATE}
    tried = 0
    for _ in range(LIMIT_SEARCH // LIMIT_BATCH):
        addresses = [random_address(rng, set(), *LATE_DIE) for _ in range(LIMIT_BATCH)]
        llr = np.array([np.where(die.hard_read(stored, 0, *a, die_map=die_map) == 1,
                                 HARD_LUT[1], HARD_LUT[0]) for a in addresses])
        result = decode(code, llr, LIMIT_TOP)
        tried += LIMIT_BATCH
        hits = np.flatnonzero((result.status == DecodeStatus.CONVERGED) & result.extended)
        if hits.size:
            address = addresses[hits[0]]
            out.write_text("# Page that converges in the extension layers at limit 63\n"
                           "# Written by model/write_top_vectors.py late-search, do not edit\n"
                           f"late {seed} " + " ".join(str(v) for v in address) + "\n")
            print(f"late-search: {tried} pages tried, {address} written to {out}", flush=True)
            return
    sys.exit(f"late-search: none of {tried} pages converges in the extension")


def late_page(code, partition, die_map):
    """The stored page of the late search, checked again against the model."""
    for line in LATE_PAGE_PATH.read_text().splitlines():
        if line.startswith("late "):
            seed, *address = (int(v) for v in line.split()[1:])
    d = Descriptor(partition.index, *address)
    d.data = limit_data(np.random.default_rng(seed))
    llr = np.where(die.hard_read(limit_page(code, d.data), 0, *address, die_map=die_map) == 1,
                   HARD_LUT[1], HARD_LUT[0])
    result = decode(code, llr, partition.settings.hard_limit)
    if result.status[0] != DecodeStatus.CONVERGED or not result.extended[0]:
        raise ValueError(f"page {address} of {LATE_PAGE_PATH.name} no longer converges in the "
                         "extension, run late-search again")
    return d


def nine_at_edges(rng):
    """The edge bits and one more, a pattern of nine that the BCH model reports as failed."""
    while True:
        extra = int(rng.integers(bch.BITS))
        positions = sorted(set(BCH_EDGES + [extra]))
        error = np.zeros(bch.BITS, dtype=np.uint8)
        error[positions] = 1
        if len(positions) == 9 and bch.decode(error).status == bch.BchStatus.FAILED:
            return positions


def ends(status, step):
    return lambda record, steps, layers: record["status"] == status and record["step"] == step


def expect_outcome(code, d, partition, die_map, status, step):
    """Stop the writer when a chosen page does not end as the case needs."""
    stored = limit_page(code, d.data, d.flips)
    record, _ = run_ladder(code, stored, d, partition, die_map)
    if not ends(status, step)(record, [], []):
        raise ValueError(f"page {d.channel, d.die, d.block, d.page, d.codeword} ends "
                         f"{Status(record['status']).name} at step {record['step']}, "
                         f"not {status.name} at step {step}")


def bch_limit(code, seed):
    """Eight and nine BCH errors at the ends of the BCH word, after LDPC converges."""
    rng = np.random.default_rng(seed)
    edge = Partition(index=0, region_base=0, region_size=8,
                     settings=standard_settings(retry_count=0))
    soft = Partition(index=1, region_base=8, region_size=8,
                     settings=standard_settings(retry_count=0, refresh_step=ladder.STEP_SOFT))
    climb = Partition(index=2, region_base=16, region_size=8,
                      settings=standard_settings(retry_count=7, retry_offset=list(NEAR_RETRIES),
                                                 soft_offset=0))
    hard_only = Partition(index=3, region_base=24, region_size=8,
                          settings=standard_settings(retry_count=7, soft_enable=False,
                                                     retry_offset=list(NEAR_RETRIES)))
    nine = nine_at_edges(rng)
    print(f"bchlimit: nine errors at {nine}", flush=True)
    plan = [
        (edge, (0, 0), BCH_EDGES, Status.OK, 0),
        (edge, (1, 2), BCH_LAST_BEAT, Status.OK, 0),
        (soft, (5, 1), BCH_EDGES, Status.OK, ladder.STEP_SOFT),
        (soft, (6, 3), BCH_LAST_BEAT, Status.OK, ladder.STEP_SOFT),
        (climb, (2, 0), nine, Status.UNCORRECTABLE, ladder.STEP_RAW),
        (hard_only, (3, 0), nine, Status.UNCORRECTABLE, ladder.STEP_RAW),
        (edge, (4, 0), [], Status.OK, 0),
    ]
    used = set()
    descriptors = [find_page(code, rng, used, partition, die.DEFAULT_MAP, address,
                             ends(status, step), flips)
                   for partition, address, flips, status, step in plan]
    scenario = Scenario("bchlimit", seed, [edge, soft, climb, hard_only], descriptors)
    scenario.read_lines = True
    return scenario


def ldpc_limit(code, seed):
    """Decodes that stop in the last allowed iteration, in the extension and at limit 63."""
    rng = np.random.default_rng(seed)
    die_map = dict(die.DEFAULT_MAP)
    die_map.update({(0, 2): CLEAN, (1, 4): MIDDLE, LATE_DIE: LATE})
    shortest = Partition(index=0, region_base=0, region_size=8,
                         settings=standard_settings(retry_count=0, hard_limit=1, soft_limit=1,
                                                    soft_offset=0))
    middle = Partition(index=1, region_base=8, region_size=8,
                       settings=standard_settings(retry_count=0, hard_limit=6,
                                                  soft_enable=False))
    longest = Partition(index=2, region_base=16, region_size=8,
                        settings=standard_settings(retry_count=0, hard_limit=LIMIT_TOP,
                                                   soft_limit=LIMIT_TOP))
    used = set()
    descriptors = []

    def first_step(limit, converged, extended):
        def wanted(record, steps, layers):
            return ((record["step"] == 0) == converged and layers[0] > 0
                    and (layers[0] > NUM_LAYERS * limit) == extended
                    and (layers[0] > NUM_LAYERS * (limit - 1)))
        return wanted

    # Converge at once at limit 1, in the extension, or fail in it and pass the soft step
    descriptors.append(find_page(code, rng, used, shortest, die_map, (0, 2),
                                 lambda record, steps, layers: layers == [NUM_LAYERS]
                                 and record["status"] == Status.OK))
    descriptors.append(find_page(code, rng, used, shortest, die_map, (0, 3),
                                 first_step(1, True, True)))
    descriptors.append(find_page(code, rng, used, shortest, die_map, (0, 3),
                                 first_step(1, False, True)))
    descriptors.append(find_page(code, rng, used, shortest, die_map, (0, 3),
                                 lambda record, steps, layers: record["step"] == ladder.STEP_SOFT
                                 and layers[-1] > NUM_LAYERS))

    # Converge in the last iteration at limit 6, in the extension, or fail in it
    middle_pages = [find_page(code, rng, used, middle, die_map, (1, 4), wanted)
                    for wanted in (first_step(6, True, False), first_step(6, True, True),
                                   first_step(6, False, True))]

    # Refresh from exactly the corrected count of the extension page, and not one below it
    extended = middle_pages[1]
    record, _ = run_ladder(code, limit_page(code, extended.data), extended, middle, die_map)
    threshold = record["ldpc"]
    middle.settings.refresh_corrected = threshold
    middle_pages.append(find_page(code, rng, used, middle, die_map, (1, 4),
                                  lambda record, steps, layers: record["step"] == 0
                                  and record["ldpc"] == threshold - 1))
    print(f"ldpclimit: corrected count threshold {threshold}", flush=True)
    descriptors += middle_pages

    # Fail both decodes of a dead page at limit 63, and converge in the extension
    descriptors.append(Descriptor(2, *random_address(rng, used, 7, 7)))
    late = late_page(code, longest, die_map)
    used.add((late.channel, late.die, late.block, late.page, late.codeword))
    descriptors.append(late)
    scenario = Scenario("ldpclimit", seed, [shortest, middle, longest], descriptors, die_map,
                        slack_cycles=400_000)
    scenario.read_lines = True
    return scenario


def erased_pair(rng, used, die_map, address):
    """Two erased pages whose step-0 reads differ by one zero bit, fewest zero bits first."""
    counts = {}
    for _ in range(LIMIT_SEARCH):
        page = random_address(rng, used, *address)
        read = die.hard_read(np.ones(CODE_BITS, dtype=np.uint8), 0, *page, die_map=die_map)
        zeros = int((read == 0).sum())
        for other in (zeros - 1, zeros + 1):
            if other in counts:
                return sorted([(zeros, page), (other, counts[other])])
        counts.setdefault(zeros, page)
    raise ValueError(f"no two erased pages on {address} one zero bit apart")


def ladder_limit(code, seed):
    """Every retry and the soft step, the raw step from each place, and address limits."""
    rng = np.random.default_rng(seed)
    die_map = dict(die.DEFAULT_MAP)
    die_map.update({(7, 6): die.DAMAGED, (0, 5): die.DEAD})
    deep = Partition(index=0, region_base=0, region_size=8,
                     settings=standard_settings(retry_count=7, retry_offset=late_retries(7),
                                                refresh_step=ladder.STEP_SOFT))
    hard_only = Partition(index=1, region_base=8, region_size=8, ring_log2=0, cpl_log2=0,
                          settings=standard_settings(retry_count=7, soft_enable=False))
    soft_only = Partition(index=2, region_base=16, region_size=8,
                          settings=standard_settings(retry_count=0))
    raw_only = Partition(index=3, region_base=24, region_size=8,
                         settings=standard_settings(retry_count=0, soft_enable=False))
    used = set()
    descriptors = []

    # Every retry fails and the soft step passes, or the last retry passes
    descriptors.append(find_page(code, rng, used, deep, die_map, (7, 6),
                                 ends(Status.OK, ladder.STEP_SOFT)))
    descriptors.append(find_page(code, rng, used, deep, die_map, (1, 0),
                                 ends(Status.OK, ladder.NUM_RETRIES)))

    # Retries to the raw step, on the largest address of every field and across 4 KiB
    top = Descriptor(1, 7, 7, 4095, 1023, 7)
    used.add((7, 7, 4095, 1023, 7))
    top.tag = 0xFFFF
    top.data = limit_data(rng)
    expect_outcome(code, top, hard_only, die_map, Status.UNCORRECTABLE, ladder.STEP_RAW)
    descriptors.append(top)
    crossing = find_page(code, rng, used, hard_only, die_map, (4, 0), ends(Status.OK, 0))
    crossing.destination = 0x0200_0FF0
    descriptors.append(crossing)
    high = find_page(code, rng, used, hard_only, die_map, (6, 0), ends(Status.OK, 0))
    high.destination = 0xFFFF_E7F0
    descriptors.append(high)

    # Step 0 to the soft step and on to the raw step, and step 0 straight to the raw step
    descriptors.append(find_page(code, rng, used, soft_only, die_map, (0, 5),
                                 ends(Status.UNCORRECTABLE, ladder.STEP_RAW)))
    descriptors.append(find_page(code, rng, used, raw_only, die_map, (0, 5),
                                 ends(Status.UNCORRECTABLE, ladder.STEP_RAW)))

    # Erased pages with exactly the erased threshold of zero bits and with one more
    erased = Partition(index=4, region_base=32, region_size=8,
                       settings=standard_settings(retry_count=0, soft_enable=False))
    low, high = erased_pair(rng, used, die_map, ERASED_DIE)
    erased.settings.erased_threshold = low[0]
    for _, address in (low, high):
        d = Descriptor(4, *address)
        d.erased = True
        descriptors.append(d)
    print(f"ladderlimit: erased threshold {low[0]}", flush=True)
    scenario = Scenario("ladderlimit", seed, [deep, hard_only, soft_only, raw_only, erased],
                        descriptors, die_map, slack_cycles=400_000)
    scenario.read_lines = True
    return scenario


def refresh_full(seed):
    """More blocks asking for a refresh than the queue holds, none of them popped."""
    rng = np.random.default_rng(seed)
    partition = Partition(index=5, region_base=40, region_size=16,
                          settings=standard_settings(refresh_corrected=1))
    used = set()
    blocks = set()
    descriptors = []
    while len(descriptors) < REFRESH_FULL_READS:
        address = random_address(rng, used, len(descriptors) % 8, 0)
        if address[2] not in blocks:
            blocks.add(address[2])
            descriptors.append(Descriptor(5, *address))
    scenario = Scenario("refreshfull", seed, [partition], descriptors)
    scenario.read_lines = True
    return scenario


def mixed_lut(rng, soft):
    strong = int(rng.integers(5, 8))
    weak = int(rng.integers(1, 4)) if soft else int(rng.integers(2, strong + 1))
    return [weak, -weak, strong, -strong]


def late_retries(step):
    offsets = list(SHALLOW_RETRIES)
    offsets[step - 1] = WORN_OFFSET
    return offsets


def mixed_traffic(seed, count=32):
    """Six partitions over worn, damaged and dead dies with settings changed under traffic."""
    rng = np.random.default_rng(100 + seed)
    die_map = dict(die.DEFAULT_MAP)
    die_map.update({(0, 1): die.DAMAGED, (2, 2): die.WORN, (4, 3): die.DAMAGED,
                    (6, 0): die.WORN, (3, 5): die.DEAD})
    noisy = sorted(die_map)
    partitions = []
    for p in range(6):
        partition = Partition(index=p, region_base=20 * p, region_size=20, ring_log2=2,
                              cpl_log2=2, mask=int(rng.integers(1, 16)),
                              weight=int(rng.integers(1, 16)), quota=int(rng.integers(2, 5)),
                              reserve=int(rng.integers(0, 3)),
                              settings=standard_settings(retry_count=int(rng.integers(0, 8)),
                                                         hard_limit=int(rng.integers(4, 12)),
                                                         soft_limit=int(rng.integers(10, 30))))
        partition.reserve = min(partition.reserve, partition.quota)
        partition.lut = [mixed_lut(rng, step == ladder.STEP_SOFT) for step in range(10)]
        partitions.append(partition)

    # Reach a worn die's threshold at retry step p + 1 in partition p
    for p, partition in enumerate(partitions):
        partition.settings.retry_offset = late_retries(p + 1)
        partition.settings.retry_count = max(partition.settings.retry_count, p + 1)
    partitions[3].settings.soft_enable = False
    partitions[4].settings.refresh_step = 2

    # Partition 1 applies new limits and LUTs after its first third, partition 2 is refused
    descriptors = []
    used = set()
    worn = [key for key in noisy if die_map[key] == die.WORN]
    for number in range(count):
        p = number % 6
        draw = rng.random()
        if draw < 0.45:
            channel, die_number = worn[int(rng.integers(len(worn)))]
        elif draw < 0.7:
            channel, die_number = noisy[int(rng.integers(len(noisy)))]
        else:
            channel, die_number = int(rng.integers(8)), int(rng.integers(8))
        d = Descriptor(p, *random_address(rng, used, channel, die_number))
        if number % 37 == 19:
            d.erased = True
        descriptors.append(d)
    per_partition = [sum(d.partition == p for d in descriptors) for p in range(6)]
    accepted = replace(partitions[1])
    accepted.settings = standard_settings(retry_count=7, hard_limit=6, soft_limit=24,
                                          retry_offset=late_retries(7))
    accepted.lut = [mixed_lut(rng, step == ladder.STEP_SOFT) for step in range(10)]
    accepted.weight = 15 - partitions[1].weight + 1
    accepted.mask = 0xF ^ partitions[1].mask or 0x1
    refused = replace(partitions[2])
    refused.settings = standard_settings(hard_limit=3)
    refused.reserve = refused.quota + 1
    changes = [Change(1, per_partition[1] // 3, False, accepted),
               Change(2, per_partition[2] // 2, True, refused)]
    return Scenario(f"mix{seed}", seed, partitions, descriptors, die_map, slack_cycles=600_000,
                    changes=changes, every_step=ladder.STEP_RAW + 1)


def scrub_playback(seed, per_channel):
    """Throughput traffic of partitions 0 to 6 on dies 0 to 6, patrol of die 7 everywhere."""
    rng = np.random.default_rng(seed)
    kind, _ = operating_class()
    partitions = even_partitions(8)
    for p in partitions:
        p.quota = 4
        p.reserve = 2
        p.ring_log2 = 8
        p.cpl_log2 = 8
        p.settings.hard_limit = 20
    # The damaged die's partition only patrols. It fails the hard step early and goes
    # straight to a short soft step, so that several of its codewords fit one budget.
    damaged = partitions[SCRUB_DAMAGED_PARTITION]
    damaged.settings.retry_count = 0
    damaged.settings.hard_limit = SCRUB_DAMAGED_HARD_LIMIT
    damaged.settings.soft_limit = SCRUB_DAMAGED_SOFT_LIMIT
    damaged.settings.refresh_step = ladder.STEP_SOFT
    damaged.settings.refresh_corrected = SCRUB_DAMAGED_CORRECTED
    used = set()
    descriptors = []
    for number in range(8 * per_channel):
        channel = number % 8
        address = random_address(rng, used, channel, int(rng.integers(SCRUB_DIE)))
        descriptors.append(Descriptor(int(number // 8) % SCRUB_DAMAGED_PARTITION, *address))
    die_map = {(c, d): kind for c in range(8) for d in range(NUM_DIES)}
    for channel in SCRUB_DAMAGED_CHANNELS:
        die_map[(channel, SCRUB_DIE)] = die.GOOD
    die_map[(SCRUB_DAMAGED_PARTITION, SCRUB_DIE)] = die.DAMAGED
    patrols = [
        Patrol(p, scrub.Region(channels=1 << p, dies=1 << SCRUB_DIE, first_block=100 + p,
                               last_block=100 + p, first_page=0, last_page=SCRUB_PAGES - 1),
               scrub.MAX_BUDGET)
        for p in range(SCRUB_DAMAGED_PARTITION)
    ]

    # Erase the tail of each page and plant BCH errors in the first codeword
    walked = Patrol(SCRUB_DAMAGED_PARTITION,
                    scrub.Region(channels=sum(1 << c for c in SCRUB_DAMAGED_CHANNELS),
                                 dies=1 << SCRUB_DIE, first_block=100 + SCRUB_DAMAGED_PARTITION,
                                 last_block=100 + SCRUB_DAMAGED_PARTITION, first_page=0,
                                 last_page=SCRUB_PAGES - 1),
                    scrub.MAX_BUDGET)
    for position, written in enumerate(SCRUB_DAMAGED_WRITTEN):
        walked.erased |= set(range(8 * position + written, 8 * position + 8))
    walked.planted[0] = sorted(rng.choice(bch.BITS, SCRUB_PLANTED_ERRORS, replace=False))
    patrols.append(walked)
    return Scenario("scrub", seed, partitions, descriptors, die_map, slack_cycles=800_000,
                    patrols=patrols)


def bfm_reads(code, out, seed):
    """Page images and the reads the channel model must return for them."""
    rng = np.random.default_rng(seed)
    kinds = [die.GOOD, die.WORN, die.DAMAGED, die.DEAD]
    die_map = {(c, 0): kinds[c % 4] for c in range(8)}
    lines = ["scenario bfm 0"]
    for (c, d), kind in sorted(die_classes(die_map).items()):
        lines.append(f"die {c} {d} {kind.drift} {kind.spread}")
    cases = [(0, 0, 1), (1, 0, 20), (2, 0, 26), (3, 0, 16), (4, 3, 31), (5, 1, 7)]
    for number, (channel, die_number, offset) in enumerate(cases):
        address = (channel, die_number, int(rng.integers(4096)), int(rng.integers(1024)),
                   int(rng.integers(8)))
        info = np.zeros(INFO_BITS, dtype=np.uint8)
        info[: bch.DATA_BITS] = rng.integers(0, 2, bch.DATA_BITS, dtype=np.uint8)
        stored = code.encode(info)[0]
        erased = number == 5
        if not erased:
            lines.append("page " + " ".join(str(v) for v in address))
            lines.append(" ".join(hex_words(stored, CIRCULANT)))
        else:
            stored = np.ones(CODE_BITS, dtype=np.uint8)
        for kind_bit in (0, 1):
            if kind_bit:
                reads = die.soft_sense(stored, offset, *address, die_map=die_map)
            else:
                reads = (die.hard_read(stored, offset, *address, die_map=die_map),)
            lines.append("read " + " ".join(str(v) for v in address) + f" {kind_bit} {offset}")
            lines.append(" ".join(" ".join(hex_words(r, CIRCULANT)) for r in reads))
    lines.append("end")
    out.write_text("\n".join(lines) + "\n")
    print(f"bfm: {len(cases)} pages, {2 * len(cases)} reads", flush=True)


def main():
    parser = argparse.ArgumentParser(description="Write top-level test vectors.")
    parser.add_argument("scenario", help="smoke, random, quota, dead, erased, reset, stall, ringfull, "
                        "nine, erasedretry, softreset, mix, fullpool, softquota, chanfault, chanzero, "
                        "chanrewrite, chansaturate, chanmemerr, "
                        "bchlimit, ldpclimit, ladderlimit, refreshfull, "
                        "throughput8, throughput1, isolation, "
                        "isolation_<variant>, upset, scrub, bfm, bch-search or late-search")
    parser.add_argument("output", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=64)
    parser.add_argument("--per-channel", type=int, default=24)
    arguments = parser.parse_args()
    code = Code.from_file(TABLE_PATH)
    assert NUM_COLUMNS * CIRCULANT == CODE_BITS

    builders = {
        "smoke": lambda: smoke(arguments.seed),
        "random": lambda: random_traffic(arguments.seed, arguments.count),
        "quota": lambda: shared_quota(arguments.seed),
        "dead": lambda: dead_die(arguments.seed),
        "erased": lambda: erased_and_errors(arguments.seed),
        "reset": lambda: reset_traffic(arguments.seed),
        "stall": lambda: write_stall(arguments.seed),
        "ringfull": lambda: full_ring(arguments.seed),
        "nine": lambda: nine_errors(arguments.seed),
        "erasedretry": lambda: erased_on_retry(arguments.seed),
        "softreset": lambda: soft_reset(arguments.seed),
        "mix": lambda: mixed_traffic(arguments.seed, arguments.count),
        "throughput8": lambda: throughput(arguments.seed, 8, arguments.per_channel),
        "throughput1": lambda: throughput(arguments.seed, 1, arguments.per_channel),
        "upset": lambda: upset_traffic(arguments.seed, arguments.count),
        "fullpool": lambda: full_pool(arguments.seed),
        "softquota": lambda: soft_quota(arguments.seed),
        "scrub": lambda: scrub_playback(arguments.seed, arguments.per_channel),
        "chanfault": lambda: channel_faults(arguments.seed),
        "chanzero": lambda: channel_zero_timeout(arguments.seed),
        "chanrewrite": lambda: channel_rewrite(arguments.seed),
        "chansaturate": lambda: channel_saturate(arguments.seed),
        "chanmemerr": lambda: channel_memory_error(arguments.seed),
        "bchlimit": lambda: bch_limit(code, arguments.seed),
        "ldpclimit": lambda: ldpc_limit(code, arguments.seed),
        "ladderlimit": lambda: ladder_limit(code, arguments.seed),
        "refreshfull": lambda: refresh_full(arguments.seed),
    }
    for name in ISOLATION_WINDOWS:
        builders[name] = lambda name=name: isolation(name, arguments.seed)
    if arguments.scenario == "bfm":
        bfm_reads(code, arguments.output, arguments.seed)
    elif arguments.scenario == "bch-search":
        search_bch_cases(arguments.output, arguments.seed)
    elif arguments.scenario == "late-search":
        search_late_page(code, arguments.output, arguments.seed)
    elif arguments.scenario in builders:
        build(builders[arguments.scenario](), code, arguments.output)
    else:
        sys.exit(f"unknown scenario {arguments.scenario}")


if __name__ == "__main__":
    main()
