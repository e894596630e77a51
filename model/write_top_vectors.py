#!/usr/bin/env python3
# Top-level test vectors

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pgh_model import bch, die, ladder, scrub  # noqa: E402
from pgh_model.code import CIRCULANT, CODE_BITS, INFO_BITS, NUM_COLUMNS, Code  # noqa: E402
from pgh_model.ladder import LadderSettings, Status  # noqa: E402
from pgh_model.ldpc import DecodeStatus, decode  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TABLE_PATH = ROOT / "dv/tests/cases/pgh_code_table.hex"
OPERATING_POINT_PATH = ROOT / "dv/tests/cases/operating_point.txt"

HARD_LUT = [4, -4, 7, -7]
SOFT_LUT = [2, -2, 7, -7]
SECTOR_BITS = bch.DATA_BITS
SECTOR_BEATS = 129
NUM_PARTITIONS = 8
NUM_DIES = 8
FAULT_NONE, FAULT_FLAG, FAULT_SHORT, FAULT_LONG = 0, 1, 2, 3
PROGRESS_DESCRIPTORS = 500

# Retry offsets that walk the threshold down towards a worn die
WORN_RETRIES = [20, 24, 28, 31, 2, 4, 6]
DAMAGED_SOFT_OFFSET = 26

# Buffer quotas and reserves of the isolation run by weight (weights 4, 1, 2, 4, 8, 1, 2, 4)
ISOLATION_QUOTAS = [2, 2, 3, 4, 6, 2, 3, 4]
ISOLATION_RESERVES = [1, 1, 1, 2, 4, 1, 1, 2]

# Partition 0 of the isolation run reads die 7 of every channel, marked dead
ISOLATION_DIE = 7
ISOLATION_AGGRESSOR_PAGES = 64
ISOLATION_EVEN_PAGES = 240

# Patrol of die 7 in every channel, with the die of partition 7's channel damaged
SCRUB_DIE = 7
SCRUB_PAGES = 1
SCRUB_DAMAGED_PARTITION = 7
SCRUB_DAMAGED_HARD_LIMIT = 2
SCRUB_DAMAGED_SOFT_LIMIT = 10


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
    bus_error: bool = False


@dataclass
class Scenario:
    name: str
    seed: int
    partitions: list
    descriptors: list
    die_map: dict = field(default_factory=lambda: dict(die.DEFAULT_MAP))
    slack_cycles: int = 200_000
    patrols: list = field(default_factory=list)


@dataclass
class Patrol:
    partition: int
    region: scrub.Region
    budget: int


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


def run_ladder(code, stored, descriptor, partition, die_map):
    """Completion of one descriptor on exactly what the die model returns."""
    s = partition.settings
    address = (descriptor.channel, descriptor.die, descriptor.block, descriptor.page,
               descriptor.codeword)
    if malformed(descriptor):
        return dict(status=Status.DESCRIPTOR_ERROR, step=0), None
    if descriptor.fault != FAULT_NONE:
        return dict(status=Status.CHANNEL_ERROR, step=0), None

    step = ladder.STEP_HARD
    while True:
        offset = ladder.read_offset(step, s)
        lut = np.array(partition.lut[step], dtype=np.int16)
        if ladder.read_kind(step) == ladder.ReadKind.SOFT:
            center, low, high = die.soft_sense(stored, offset, *address, die_map=die_map)
            llr = lut[2 * (low == high).astype(np.int64) + center]
        else:
            read = die.hard_read(stored, offset, *address, die_map=die_map)
            zeros = int((read == 0).sum())
            if ladder.is_erased(step, zeros, s):
                return dict(status=Status.ERASED, step=0), np.full(2064, 0xFF, np.uint8)
            llr = lut[read.astype(np.int64)]

        # Raw step writes the hard decisions of the channel values
        if step == ladder.STEP_RAW:
            raw = (llr[:SECTOR_BITS] < 0).astype(np.uint8)
            return dict(status=Status.UNCORRECTABLE, step=step), bch.sector_bytes(raw)

        result = decode(code, llr, ladder.iteration_limit(step, s))
        if result.status[0] == DecodeStatus.CONVERGED:
            outer = bch.decode(result.hard[0][: bch.BITS])
            if outer.status == bch.BchStatus.CORRECTED:
                record = dict(status=Status.OK, step=step, iterations=int(result.iterations[0]),
                              ldpc=int(result.corrected[0]), bch=outer.count)
                return record, bch.sector_bytes(outer.bits)
        step = ladder.next_step(step, s)


def patrol_section(scenario, code, rng, used, partitions, lines):
    """Pages of every patrol region, the patrol settings and the refresh requests expected."""
    tail = []
    patrol_keys = set()
    for patrol in scenario.patrols:
        p = partitions[patrol.partition]
        r = patrol.region
        tail.append(f"patrol {patrol.partition} {r.first_block | r.last_block << 16:08x} "
                    f"{r.channels | r.dies << 8 | 1 << 31:08x} {patrol.budget:08x} "
                    f"{r.first_page | r.last_page << 16:08x} {scrub.pass_length(r)}")
        steps = {}
        for index, address in enumerate(scrub.walk(r)):
            if address in used:
                raise ValueError(f"patrol address {address} also read by the host")
            used.add(address)
            data = rng.integers(0, 2, SECTOR_BITS, dtype=np.uint8)
            info = np.zeros(INFO_BITS, dtype=np.uint8)
            info[: bch.BITS] = bch.encode(data)
            stored = code.encode(info)[0]
            lines.append("page " + " ".join(str(v) for v in address))
            lines.append(" ".join(hex_words(stored, CIRCULANT)))
            record, _ = run_ladder(code, stored, Descriptor(patrol.partition, *address), p,
                                   scenario.die_map)
            steps[record["step"]] = steps.get(record["step"], 0) + 1
            reasons = scrub.refresh_reasons(record["status"], record["step"],
                                            record.get("ldpc", 0), p.settings.refresh_step,
                                            p.settings.refresh_corrected)
            tail.append(f"walk {patrol.partition} {index} {address[0]} {address[1]} {address[2]} "
                        f"{reasons}")
            if reasons:
                key = (patrol.partition, address[0], address[1], address[2])
                patrol_keys.add(key)
        text = ", ".join(f"step {step}: {n}" for step, n in sorted(steps.items()))
        print(f"{scenario.name}: partition {patrol.partition} patrols "
              f"{scrub.pass_length(r)} codewords ({text})", flush=True)
    # Host requests are listed here, patrol ones follow from the walk lines
    blocks = len(set(scenario.refresh) | patrol_keys)
    if scenario.patrols and blocks > scrub.REFRESH_DEPTH:
        raise ValueError(f"{blocks} refresh blocks overflow the queue")
    for (partition, channel, die_number, block), reasons in sorted(scenario.refresh.items()):
        tail.append(f"refresh {partition} {channel} {die_number} {block} {reasons}")
    if scenario.patrols:
        print(f"{scenario.name}: {len(scenario.refresh)} host and {len(patrol_keys)} patrol "
              f"refresh blocks", flush=True)
    return tail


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

    summary = {}
    iterations = []
    for number, d in enumerate(scenario.descriptors):
        p = partitions[d.partition]
        index = counts[d.partition]
        counts[d.partition] += 1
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
            data = rng.integers(0, 2, SECTOR_BITS, dtype=np.uint8)
            info = np.zeros(INFO_BITS, dtype=np.uint8)
            info[: bch.BITS] = bch.encode(data)
            codeword = code.encode(info)[0]
            if not d.erased:
                stored = codeword
                lines.append("page " + " ".join(str(v) for v in address))
                lines.append(" ".join(hex_words(stored, CIRCULANT)))
            if d.fault != FAULT_NONE:
                lines.append("fault " + " ".join(str(v) for v in address) + f" {d.fault}")

        record, sector = run_ladder(code, stored, d, p, scenario.die_map)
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
        lines.append(f"expect {int(status)} {record['step']} {record['iterations']} "
                     f"{record['ldpc']} {record['bch']} {refresh}")
        writes = status in (Status.OK, Status.ERASED, Status.UNCORRECTABLE)
        lines.append("sector " + (" ".join(sector_words(sector)) if writes else "none"))
        if status == Status.OK:
            iterations.append(record["iterations"])
        key = (Status(status).name, record["step"])
        summary[key] = summary.get(key, 0) + 1
        reasons = scrub.refresh_reasons(record["status"], record["step"], record["ldpc"],
                                        p.settings.refresh_step, p.settings.refresh_corrected)
        if reasons and status != Status.BUS_ERROR:
            key = (d.partition, d.channel, d.die, d.block)
            scenario.refresh[key] = scenario.refresh.get(key, 0) | reasons
        if (number + 1) % PROGRESS_DESCRIPTORS == 0:
            print(f"{scenario.name}: {number + 1} of {len(scenario.descriptors)} descriptors",
                  flush=True)
    patrol_lines = patrol_section(scenario, code, rng, used, partitions, lines)
    lines.append("end")
    lines += patrol_lines
    out.write_text("\n".join(lines) + "\n")
    text = ", ".join(f"{name} step {step}: {n}" for (name, step), n in sorted(summary.items()))
    print(f"{scenario.name}: {len(scenario.descriptors)} descriptors ({text})", flush=True)
    if iterations:
        print(f"{scenario.name}: mean iterations of OK reads {np.mean(iterations):.2f}", flush=True)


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
        d = Descriptor(int(rng.integers(8)), *random_address(rng, used))
        if number % 23 == 7:
            d.channel = 9
        if number % 29 == 11:
            d.destination = 0x0100_0000 + 0x1000 * number + 8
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
    return Scenario("erased", seed, partitions, descriptors)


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


def isolation(seed, per_weight, weighted_quotas=False):
    """Partition 0 on dead dies in soft decode, partitions 1 to 7 backlogged with ordinary pages."""
    rng = np.random.default_rng(seed)
    kind, _ = operating_class()
    weights = [4, 1, 2, 4, 8, 1, 2, 4]
    partitions = []
    for p, weight in enumerate(weights):
        partition = Partition(index=p, region_base=0 if p == 0 else 8 + 16 * (p - 1),
                              region_size=8 if p == 0 else 16, weight=weight, quota=4,
                              reserve=2, ring_log2=5, cpl_log2=8,
                              settings=standard_settings(hard_limit=20))
        partitions.append(partition)

    # Size buffer quotas and reserves by weight so that every partition can supply its share
    if weighted_quotas:
        for partition, quota, reserve in zip(partitions, ISOLATION_QUOTAS, ISOLATION_RESERVES):
            partition.quota = quota
            partition.reserve = reserve

    # Fail every hard step and the soft step, at the largest booked cost
    aggressor = partitions[0]
    aggressor.ring_log2 = 4
    aggressor.settings = standard_settings(retry_count=7, hard_limit=8, soft_limit=60)
    die_map = {(c, d): kind for c in range(8) for d in range(NUM_DIES)}
    for c in range(8):
        die_map[(c, ISOLATION_DIE)] = die.DEAD

    # Spread every partition over all channels
    used = set()
    descriptors = []
    for number in range(ISOLATION_AGGRESSOR_PAGES):
        descriptors.append(Descriptor(0, *random_address(rng, used, number % 8, ISOLATION_DIE)))
    # Cover an even split of the engines as well as the weighted one
    counts = {p: ISOLATION_EVEN_PAGES + per_weight * weights[p] for p in range(1, 8)}
    number = 0
    while any(counts.values()):
        for p in range(1, 8):
            if counts[p]:
                counts[p] -= 1
                address = random_address(rng, used, number % 8, int(rng.integers(ISOLATION_DIE)))
                descriptors.append(Descriptor(p, *address))
                number += 1
    return Scenario("isolation", seed, partitions, descriptors, die_map,
                    slack_cycles=1_500_000)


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
    used = set()
    descriptors = []
    for number in range(8 * per_channel):
        channel = number % 8
        address = random_address(rng, used, channel, int(rng.integers(SCRUB_DIE)))
        descriptors.append(Descriptor(int(number // 8) % SCRUB_DAMAGED_PARTITION, *address))
    die_map = {(c, d): kind for c in range(8) for d in range(NUM_DIES)}
    die_map[(SCRUB_DAMAGED_PARTITION, SCRUB_DIE)] = die.DAMAGED
    patrols = [
        Patrol(p, scrub.Region(channels=1 << p, dies=1 << SCRUB_DIE, first_block=100 + p,
                               last_block=100 + p, first_page=0, last_page=SCRUB_PAGES - 1),
               scrub.MAX_BUDGET)
        for p in range(8)
    ]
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
                        "throughput8, throughput1, isolation, scrub or bfm")
    parser.add_argument("output", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=64)
    parser.add_argument("--per-channel", type=int, default=24)
    parser.add_argument("--per-weight", type=int, default=40)
    parser.add_argument("--weighted-quotas", action="store_true",
                        help="isolation: buffer quotas and reserves by weight")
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
        "throughput8": lambda: throughput(arguments.seed, 8, arguments.per_channel),
        "throughput1": lambda: throughput(arguments.seed, 1, arguments.per_channel),
        "isolation": lambda: isolation(arguments.seed, arguments.per_weight,
                                       arguments.weighted_quotas),
        "scrub": lambda: scrub_playback(arguments.seed, arguments.per_channel),
    }
    if arguments.scenario == "bfm":
        bfm_reads(code, arguments.output, arguments.seed)
    elif arguments.scenario in builders:
        build(builders[arguments.scenario](), code, arguments.output)
    else:
        sys.exit(f"unknown scenario {arguments.scenario}")


if __name__ == "__main__":
    main()
