# Die model checks

import numpy as np

from pgh_model import die


def fmix32_scalar(h):
    h ^= h >> 16
    h = (h * 0x85EBCA6B) & 0xFFFFFFFF
    h ^= h >> 13
    h = (h * 0xC2B2AE35) & 0xFFFFFFFF
    return h ^ (h >> 16)


def test_hash_matches_scalar_arithmetic():
    key = die.page_key(3, 5, 0x123, 0x2A, 6)
    assert key == fmix32_scalar(0x3A246156 ^ die.DEFAULT_SEED) == 0x2E0E93CC
    hashes = die.cell_hash(key)
    for bit in (0, 1, 2, 977, 18943):
        assert int(hashes[bit]) == fmix32_scalar((key + bit * 0x9E3779B9) & 0xFFFFFFFF)


def test_worked_example():
    stored = np.zeros(die.CODE_BITS, dtype=np.uint8)
    stored[2] = 1
    v = die.voltages(stored, 3, 5, 0x123, 0x2A, 6)
    assert (int(v[0]), int(v[1]), int(v[2])) == (2725, 2709, 1229)
    assert int(die.cell_hash(0x2E0E93CC, [1])[0]) == 0x0E52DA59


def test_threshold_table():
    assert [die.threshold(i) for i in (0, 1, 15, 16, 31)] == [2000, 2040, 2600, 1360, 1960]


def test_error_rates_follow_the_table():
    rng = np.random.default_rng(9)
    for (channel, unit), offset in (((0, 0), 0), ((1, 0), 0), ((1, 0), 20), ((5, 1), 26)):
        kind = die.die_class(channel, unit)
        errors = bits = 0
        for page in range(40):
            stored = rng.integers(0, 2, die.CODE_BITS)
            errors += int((die.hard_read(stored, offset, channel, unit, 7, page, 0) != stored).sum())
            bits += die.CODE_BITS
        expected = die.error_rate(kind, offset)
        measured = errors / bits
        print(f"{kind.name} at offset {offset}: {measured:.2e}, table {expected:.2e}")
        assert abs(measured - expected) < 4 * np.sqrt(expected / bits) + 1e-5


def test_soft_sense_orders_reads():
    stored = np.random.default_rng(3).integers(0, 2, die.CODE_BITS)
    center, low, high = die.soft_sense(stored, 26, 5, 1, 9, 9, 1)
    assert np.array_equal(center, die.hard_read(stored, 26, 5, 1, 9, 9, 1))
    assert np.all(low <= center) and np.all(center <= high)
    weak = low != high
    assert 0 < weak.mean() < 0.5
    assert (center[weak] != stored[weak]).mean() > (center[~weak] != stored[~weak]).mean()
