# BCH outer code

from dataclasses import dataclass
from enum import IntEnum

import numpy as np

GF_WIDTH = 15
GF_POLYNOMIAL = 0x8003
GF_ORDER = (1 << GF_WIDTH) - 1
T = 8
PARITY_BITS = 120
DATA_BITS = 16512
BITS = DATA_BITS + PARITY_BITS
INFO_BITS = 16640
SECTOR_BYTES = DATA_BITS // 8


class BchStatus(IntEnum):
    CORRECTED = 0
    FAILED = 1
    RAW = 2


def _field_tables():
    exp = np.zeros(2 * GF_ORDER, dtype=np.int64)
    log = np.zeros(GF_ORDER + 1, dtype=np.int64)
    x = 1
    for n in range(GF_ORDER):
        exp[n] = x
        log[x] = n
        x <<= 1
        if x >> GF_WIDTH:
            x ^= GF_POLYNOMIAL
    exp[GF_ORDER:] = exp[:GF_ORDER]
    return exp, log


EXP, LOG = _field_tables()


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return int(EXP[LOG[a] + LOG[b]])


def gf_inv(a):
    return int(EXP[(GF_ORDER - LOG[a]) % GF_ORDER])


def _poly_mul_gf2(a, b):
    result = 0
    while b:
        if b & 1:
            result ^= a
        a <<= 1
        b >>= 1
    return result


def _minimal_polynomial(power):
    """Minimal polynomial over GF(2) of alpha^power, as an integer bit vector."""
    coset = []
    e = power % GF_ORDER
    while e not in coset:
        coset.append(e)
        e = 2 * e % GF_ORDER

    # Multiply out (x - alpha^e) over GF(2^15); the result has binary coefficients
    poly = [1]
    for e in coset:
        root = int(EXP[e])
        shifted = [0] + poly
        for n in range(len(poly)):
            shifted[n] ^= gf_mul(poly[n], root)
        poly = shifted
    assert all(c in (0, 1) for c in poly)
    return sum(c << n for n, c in enumerate(poly)), frozenset(coset)


def _generator():
    generator = 1
    seen = set()
    for power in range(1, 2 * T + 1):
        poly, coset = _minimal_polynomial(power)
        if coset & seen:
            continue
        seen |= coset
        generator = _poly_mul_gf2(generator, poly)
    return generator


GENERATOR = _generator()
assert GENERATOR.bit_length() - 1 == PARITY_BITS


def encode(message):
    """Systematic codeword bits 0..16631 of 16,512 message bits."""
    message = np.asarray(message, dtype=np.uint8)
    assert message.shape == (DATA_BITS,)
    feedback_taps = GENERATOR ^ (1 << PARITY_BITS)
    top = PARITY_BITS - 1
    mask = (1 << PARITY_BITS) - 1

    # Divide m(x) x^120 by g(x), highest degree (bit 0) first
    remainder = 0
    for bit in message.tolist():
        feedback = bit ^ (remainder >> top)
        remainder = (remainder << 1) & mask
        if feedback:
            remainder ^= feedback_taps

    parity = [(remainder >> (top - j)) & 1 for j in range(PARITY_BITS)]
    return np.concatenate([message, np.array(parity, dtype=np.uint8)])


def degrees(bits):
    """Polynomial degree of every set bit."""
    return (BITS - 1) - np.flatnonzero(np.asarray(bits)[:BITS])


def syndromes(bits):
    positions = degrees(bits)
    result = []
    for j in range(1, 2 * T + 1):
        terms = EXP[(j * positions) % GF_ORDER]
        result.append(int(np.bitwise_xor.reduce(terms)) if len(terms) else 0)
    return result


def berlekamp_massey(syndrome):
    """Error locator coefficients (constant term first) and its length L."""
    locator = [1] + [0] * (2 * T)
    previous = [1] + [0] * (2 * T)
    length = 0
    shift = 1
    last_discrepancy = 1
    for n in range(2 * T):
        discrepancy = syndrome[n]
        for i in range(1, length + 1):
            discrepancy ^= gf_mul(locator[i], syndrome[n - i])
        if discrepancy == 0:
            shift += 1
            continue
        scale = gf_mul(discrepancy, gf_inv(last_discrepancy))
        updated = locator[:]
        for i in range(shift, 2 * T + 1):
            updated[i] ^= gf_mul(scale, previous[i - shift])
        if 2 * length <= n:
            previous = locator
            length = n + 1 - length
            last_discrepancy = discrepancy
            shift = 1
        else:
            shift += 1
        locator = updated
    return locator[:length + 1], length


def chien(locator):
    """Degrees d inside the shortened code with locator(alpha^-d) = 0."""
    d = np.arange(BITS, dtype=np.int64)
    total = np.zeros(BITS, dtype=np.int64)
    for k, coefficient in enumerate(locator):
        if coefficient:
            total ^= EXP[(LOG[coefficient] - d * k) % GF_ORDER]
    return np.flatnonzero(total == 0)


@dataclass
class BchResult:
    status: BchStatus
    count: int
    bits: np.ndarray
    errors: list


def decode(bits, raw=False):
    """Decode BCH bits 0..16631; bits beyond them are ignored."""
    bits = np.array(np.asarray(bits)[:BITS], dtype=np.uint8)
    if raw:
        return BchResult(BchStatus.RAW, 0, bits, [])

    syndrome = syndromes(bits)
    if not any(syndrome):
        return BchResult(BchStatus.CORRECTED, 0, bits, [])

    locator, length = berlekamp_massey(syndrome)
    if length > T:
        return BchResult(BchStatus.FAILED, 0, bits, [])
    roots = chien(locator)
    if len(roots) != length:
        return BchResult(BchStatus.FAILED, 0, bits, [])

    positions = sorted(int(BITS - 1 - d) for d in roots)
    corrected = bits.copy()
    corrected[positions] ^= 1
    return BchResult(BchStatus.CORRECTED, length, corrected, positions)


def sector_bytes(bits):
    """The 2,064 sector bytes (data then metadata) of BCH bits 0..16511."""
    return np.packbits(np.asarray(bits[:DATA_BITS], dtype=np.uint8), bitorder="little")
