# NAND die model

from dataclasses import dataclass

import numpy as np

MASK32 = 0xFFFFFFFF
GOLDEN = 0x9E3779B9
CODE_BITS = 18944

ERASED_LEVEL = 1000
PROGRAMMED_LEVEL = 3000
NOMINAL_THRESHOLD = 2000
THRESHOLD_STEP = 40
SOFT_DELTA = 120
NOISE_CENTER = 510
DEFAULT_SEED = 0x5EED0001


@dataclass(frozen=True)
class DieClass:
    name: str
    drift: int
    spread: int


GOOD = DieClass("good", drift=40, spread=600)
WORN = DieClass("worn", drift=480, spread=600)
DAMAGED = DieClass("damaged", drift=240, spread=800)
DEAD = DieClass("dead", drift=600, spread=1400)

# Dies marked as damaged or dead in the default testbench population, keyed by (channel, die)
DEFAULT_MAP = {
    (1, 0): WORN,
    (3, 2): WORN,
    (5, 1): DAMAGED,
    (6, 3): DAMAGED,
    (7, 7): DEAD,
}


def die_class(channel, die, die_map=None):
    return (DEFAULT_MAP if die_map is None else die_map).get((channel, die), GOOD)


def threshold(offset_index):
    """Vendor read threshold of a 5-bit offset index (two's complement offset)."""
    assert 0 <= offset_index < 32
    signed = offset_index - 32 if offset_index >= 16 else offset_index
    return NOMINAL_THRESHOLD + THRESHOLD_STEP * signed


def fmix32(h):
    h = np.asarray(h, dtype=np.uint64) & MASK32
    h ^= h >> 16
    h = (h * 0x85EBCA6B) & MASK32
    h ^= h >> 13
    h = (h * 0xC2B2AE35) & MASK32
    h ^= h >> 16
    return h


def address_word(channel, die, block, page, codeword):
    return (channel << 28) | (die << 25) | (block << 13) | (page << 3) | codeword


def page_key(channel, die, block, page, codeword, seed=DEFAULT_SEED):
    return int(fmix32(address_word(channel, die, block, page, codeword) ^ seed))


def cell_hash(key, bits=None):
    index = np.arange(CODE_BITS, dtype=np.uint64) if bits is None else np.asarray(bits, np.uint64)
    return fmix32((key + index * GOLDEN) & MASK32)


def noise(hashes, spread):
    total = sum((np.asarray(hashes, dtype=np.int64) >> shift) & 0xFF for shift in (0, 8, 16, 24))
    # Shift rather than divide so that negative values round down in both languages
    return ((total - NOISE_CENTER) * spread) >> 8


def voltages(stored, channel, die, block, page, codeword, seed=DEFAULT_SEED, die_map=None):
    """Threshold voltage of every cell of a codeword (stored bit 1 is the erased state)."""
    kind = die_class(channel, die, die_map)
    stored = np.asarray(stored, dtype=np.int64)
    level = np.where(stored == 1, ERASED_LEVEL, PROGRAMMED_LEVEL) - kind.drift
    key = page_key(channel, die, block, page, codeword, seed)
    return level + noise(cell_hash(key), kind.spread)


def hard_read(stored, offset_index, *address, **options):
    return (voltages(stored, *address, **options) < threshold(offset_index)).astype(np.uint8)


def soft_sense(stored, offset_index, *address, **options):
    """Center, low and high reads of a soft sense, in transfer order."""
    v = voltages(stored, *address, **options)
    center = threshold(offset_index)
    return tuple((v < t).astype(np.uint8) for t in (center, center - SOFT_DELTA, center + SOFT_DELTA))


def noise_distribution(spread):
    """Exact probability of every noise value of a die class."""
    byte = np.ones(256) / 256
    total = byte
    for _ in range(3):
        total = np.convolve(total, byte)
    values = ((np.arange(len(total)) - NOISE_CENTER) * spread) >> 8
    return values, total


def error_rate(kind, offset_index):
    """Raw bit error rate of a hard read on a die class, half the cells programmed."""
    values, weights = noise_distribution(kind.spread)
    t = threshold(offset_index)
    erased_wrong = weights[ERASED_LEVEL - kind.drift + values >= t].sum()
    programmed_wrong = weights[PROGRAMMED_LEVEL - kind.drift + values < t].sum()
    return (erased_wrong + programmed_wrong) / 2
