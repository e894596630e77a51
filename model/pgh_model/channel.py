# Channel models for LDPC test vectors

import numpy as np

from .code import INFO_BITS

HARD_LUT = np.array([4, -4], dtype=np.int16)
SOFT_LUT = np.array([2, -2, 7, -7], dtype=np.int16)
PAD_BITS = 8
SOFT_MARGIN = 0.6


def random_codewords(code, rng, count):
    info = rng.integers(0, 2, (count, INFO_BITS), dtype=np.uint8)
    info[:, INFO_BITS - PAD_BITS :] = 0
    return code.encode(info)


def hard_read(bits, error_rate, rng):
    """Binary symmetric channel read through the hard LUT."""
    flips = rng.random(bits.shape) < error_rate
    return HARD_LUT[bits ^ flips]


def soft_read(bits, sigma, rng, margin=SOFT_MARGIN):
    """Three-read soft sense of a Gaussian threshold voltage at +1 for bit 0 and -1 for bit 1.

    The center read decides the bit, and the strong bit is set when the low and
    high reads at -margin and +margin agree.
    """
    voltage = 1.0 - 2.0 * bits + sigma * rng.standard_normal(bits.shape)
    center = (voltage < 0).astype(np.int64)
    strong = (np.abs(voltage) >= margin).astype(np.int64)
    return SOFT_LUT[2 * strong + center]
