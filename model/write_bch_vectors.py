#!/usr/bin/env python3
# BCH decoder test vectors

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pgh_model import bch  # noqa: E402

UNLOAD_WIDTH = 64
UNLOAD_BEATS = bch.INFO_BITS // UNLOAD_WIDTH
SECTOR_BEAT_BYTES = 16


def unload_beats(bits):
    padded = np.zeros(bch.INFO_BITS, dtype=np.uint8)
    padded[:bch.BITS] = bits[:bch.BITS]
    words = np.packbits(padded, bitorder="little").reshape(UNLOAD_BEATS, UNLOAD_WIDTH // 8)
    return [int.from_bytes(w.tobytes(), "little") for w in words]


def sector_beats(bits):
    sector = bch.sector_bytes(bits).tobytes()
    return [int.from_bytes(sector[m:m + SECTOR_BEAT_BYTES], "little")
            for m in range(0, len(sector), SECTOR_BEAT_BYTES)]


def seven_error_word(shift):
    """Bits of x^shift times the generator of the seven-error BCH code of the same field.

    Syndromes 1 to 14 of this word vanish, while its 15th does not, so an error locator that
    meets it grows past the eight coefficients of the decoder at the last step.
    """
    generator = 1
    seen = set()
    for power in range(1, 2 * (bch.T - 1) + 1):
        poly, coset = bch._minimal_polynomial(power)
        if coset & seen:
            continue
        seen |= coset
        generator = bch._poly_mul_gf2(generator, poly)
    bits = np.zeros(bch.BITS, dtype=np.uint8)
    for degree in range(generator.bit_length()):
        if (generator >> degree) & 1:
            bits[bch.BITS - 1 - (degree + shift)] = 1
    syndrome = bch.syndromes(bits)
    assert not any(syndrome[:2 * (bch.T - 1)]) and syndrome[2 * (bch.T - 1)] != 0
    return bits


class CaseWriter:
    def __init__(self, out, rng):
        self.out = out
        self.rng = rng
        self.index = 0
        self.tally = {}

    def message(self, kind="random"):
        if kind == "zeros":
            return np.zeros(bch.DATA_BITS, dtype=np.uint8)
        if kind == "ones":
            return np.ones(bch.DATA_BITS, dtype=np.uint8)
        return self.rng.integers(0, 2, bch.DATA_BITS).astype(np.uint8)

    def write(self, received, raw, result, label, degree=None):
        context = int(self.rng.integers(128))
        self.out.write(f"case {self.index} {int(raw)} {context} {int(result.status)} {result.count}\n")
        if degree is not None:
            self.out.write(f"degree {degree}\n")
        for word in unload_beats(received):
            self.out.write(f"i {word:016x}\n")
        if result.status != bch.BchStatus.FAILED:
            for word in sector_beats(result.bits):
                self.out.write(f"o {word:032x}\n")
        self.out.write("end\n")
        self.index += 1
        key = f"{label} -> {result.status.name.lower()}"
        self.tally[key] = self.tally.get(key, 0) + 1

    def add(self, positions, raw=False, kind="random", label=None):
        codeword = bch.encode(self.message(kind))
        received = codeword.copy()
        received[list(positions)] ^= 1
        result = bch.decode(received, raw=raw)

        # Within the correction radius the model must restore the codeword
        if not raw and len(positions) <= bch.T:
            assert result.status == bch.BchStatus.CORRECTED
            assert np.array_equal(result.bits, codeword)
        self.write(received, raw, result, label or f"{len(positions)} errors")
        return result


def write_cases(path, scale, seed):
    rng = np.random.default_rng(seed)
    with open(path, "w") as out:
        cases = CaseWriter(out, rng)

        def positions(count, low=0, high=bch.BITS):
            return rng.choice(np.arange(low, high), count, replace=False).tolist()

        # Clean codewords
        for kind in ("zeros", "ones", "random"):
            cases.add([], kind=kind, label="clean")

        # Edges and parity
        cases.add([0], label="first bit")
        cases.add([bch.BITS - 1], label="last bit")
        cases.add([0, bch.BITS - 1], label="first and last")
        cases.add([0, 1, 2, 3, 16628, 16629, 16630, 16631], label="edge cluster")
        cases.add(positions(3, bch.DATA_BITS), label="parity only")
        cases.add(positions(8, bch.DATA_BITS), label="parity only")
        cases.add(positions(4, bch.DATA_BITS) + positions(4, 0, bch.DATA_BITS), label="mixed")
        cases.add([16383, 16384, 16511, 16512], kind="ones", label="field borders")

        # Random weights within the radius
        for _ in range(scale):
            for weight in range(1, bch.T + 1):
                cases.add(positions(weight))

        # Exactly nine errors, on seeds the decoder rejects
        nine = skipped = 0
        while nine < max(2, scale // 2):
            codeword = bch.encode(cases.message())
            received = codeword.copy()
            received[positions(9)] ^= 1
            result = bch.decode(received)
            if result.status != bch.BchStatus.FAILED:
                skipped += 1
                continue
            assert np.array_equal(result.bits, received)
            cases.write(received, False, result, "9 errors")
            nine += 1
        print(f"nine-error cases: {nine} written, {skipped} seeds skipped for miscorrection")

        # Error locators above degree eight, from a seven-error codeword alone and with six
        # more errors, which fail without a Chien search
        for extra, expected in ((0, 2 * bch.T - 1), (6, bch.T + 1)):
            word = seven_error_word(int(rng.integers(0, bch.BITS - 2 * bch.PARITY_BITS)))
            codeword = bch.encode(cases.message())
            received = codeword ^ word
            spare = np.flatnonzero(word == 0)
            received[rng.choice(spare, extra, replace=False)] ^= 1
            _, degree = bch.berlekamp_massey(bch.syndromes(received))
            assert degree == expected, degree
            result = bch.decode(received)
            assert result.status == bch.BchStatus.FAILED
            assert np.array_equal(result.bits, received)
            cases.write(received, False, result, f"locator degree {degree}", degree=degree)

        # Far beyond the radius
        for weight in (10, 16, 60, 500):
            cases.add(positions(weight), label="many errors")

        # Raw pass-through
        cases.add([], raw=True, label="raw")
        for weight in (3, 9, 150):
            cases.add(positions(weight), raw=True, label="raw")
        cases.add([0, bch.BITS - 1], raw=True, kind="ones", label="raw")

    for key in sorted(cases.tally):
        print(f"  {key}: {cases.tally[key]}")
    print(f"wrote {cases.index} cases to {path}")


def main():
    parser = argparse.ArgumentParser(description="Write BCH decoder test vectors")
    parser.add_argument("--quick", action="store_true", help="about 40 cases")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/bch/bch_cases.txt")
    args = parser.parse_args()

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    write_cases(args.out, 2 if args.quick else 20, args.seed)


if __name__ == "__main__":
    main()
