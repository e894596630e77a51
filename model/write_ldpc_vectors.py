#!/usr/bin/env python3
# LDPC engine test vectors

import argparse
import sys
from collections import namedtuple
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pgh_model.channel import hard_read, random_codewords, soft_read  # noqa: E402
from pgh_model.code import CIRCULANT, INFO_COLUMNS, NUM_COLUMNS, Code  # noqa: E402
from pgh_model.ldpc import DecodeStatus, decode  # noqa: E402

TABLE_PATH = Path(__file__).resolve().parent.parent / "dv/tests/cases/pgh_code_table.hex"
SEED = 7305
HEX_DIGITS = np.array(list("0123456789abcdef"))

# Kind is hard (parameter = bit error rate), soft (parameter = sigma) or raw
Case = namedtuple("Case", "kind parameter limit raw seed special")

# Seeds found with --search whose decode converges only in the extension
EXTENSION_SEEDS = ((1, 0.001, 100003), (2, 0.003, 100234), (4, 0.005, 100409))
# Seeds whose extension ends on a non-clean layer
EXTENSION_FAIL_SEEDS = ((1, 0.001, 100000), (2, 0.003, 100210))


def case_list():
    cases = []
    seed = 0

    def add(kind, parameter, limit, count, raw=0, special=False):
        nonlocal seed
        for _ in range(count):
            cases.append(Case(kind, parameter, limit, raw, seed, special))
            seed += 1

    # Hard reads from error-free to past the waterfall
    add("hard", 0.0, 1, 2, special=True)
    add("hard", 0.0, 20, 4)
    for error_rate in (0.001, 0.003, 0.005, 0.007):
        for limit in (1, 2, 4, 8):
            add("hard", error_rate, limit, 3)
        add("hard", error_rate, 20, 8)
    add("hard", 0.002, 20, 10)
    add("hard", 0.004, 20, 10)
    add("hard", 0.008, 20, 10)
    add("hard", 0.009, 20, 10)
    add("hard", 0.010, 20, 8)
    add("hard", 0.012, 8, 6)

    # Codewords that never converge
    add("hard", 0.03, 20, 4, special=True)
    add("hard", 0.03, 1, 2)
    add("hard", 0.05, 4, 2)

    # Soft senses
    for sigma in (0.35, 0.45, 0.50):
        for limit in (1, 2, 4, 8):
            add("soft", sigma, limit, 3)
        add("soft", sigma, 20, 8)
    add("soft", 0.62, 20, 6)
    add("soft", 0.9, 20, 2, special=True)

    # Raw jobs, mostly at limit 0 as the ladder sends them
    add("raw", 0.005, 0, 8, raw=1)
    add("raw", 0.05, 0, 2, raw=1, special=True)
    add("raw", 0.005, 20, 2, raw=1, special=True)

    # Extension at the limit
    for limit, error_rate, extension_seed in EXTENSION_SEEDS + EXTENSION_FAIL_SEEDS:
        cases.append(Case("hard", error_rate, limit, 0, extension_seed, True))
    return cases


def channel_llr(code, case):
    rng = np.random.default_rng([SEED, case.seed])
    bits = random_codewords(code, rng, 1)[0]
    if case.kind == "soft":
        return soft_read(bits, case.parameter, rng)
    return hard_read(bits, case.parameter, rng)


def llr_line(llr, column):
    lanes = llr[column * CIRCULANT : (column + 1) * CIRCULANT] & 0xF
    return f"llr {column} {''.join(HEX_DIGITS[lanes[::-1]])}"


def hard_line(hard, column):
    lanes = hard[column * CIRCULANT : (column + 1) * CIRCULANT]
    value = int.from_bytes(np.packbits(lanes, bitorder="little").tobytes(), "little")
    return f"hard {column} {value:032x}"


def write_cases(path, cases, llr, result):
    with open(path, "w") as handle:
        for index, case in enumerate(cases):
            status = int(result.status[index])
            handle.write(
                f"case {index} {case.limit} {case.raw} {status} {result.iterations[index]} "
                f"{result.corrected[index]} {result.layers[index]}\n"
            )
            for column in range(NUM_COLUMNS):
                handle.write(llr_line(llr[index], column) + "\n")
            if status != DecodeStatus.FAILED:
                for column in range(INFO_COLUMNS):
                    handle.write(hard_line(result.hard[index], column) + "\n")
            handle.write("end\n")


def search_extension(code, limit, error_rate, first_seed, count=400):
    """Print seeds whose decode at this limit runs into the extension."""
    cases = [Case("hard", error_rate, limit, 0, first_seed + k, True) for k in range(count)]
    llr = np.stack([channel_llr(code, case) for case in cases])
    result = decode(code, llr, limit)
    for index in np.flatnonzero(result.extended):
        print(
            f"seed {cases[index].seed}: limit {limit}, clean {result.clean_at_limit[index]} "
            f"at the limit, status {result.status[index]}, layers {result.layers[index]}"
        )


def main():
    parser = argparse.ArgumentParser(description="Write the LDPC engine case file.")
    parser.add_argument("output", type=Path, nargs="?")
    parser.add_argument("--quick", action="store_true", help="about 40 cases for CI")
    parser.add_argument("--table", type=Path, default=TABLE_PATH)
    parser.add_argument("--search", nargs=3, metavar=("LIMIT", "BER", "SEED"))
    arguments = parser.parse_args()
    code = Code.from_file(arguments.table)

    if arguments.search:
        limit, error_rate, first_seed = arguments.search
        search_extension(code, int(limit), float(error_rate), int(first_seed))
        return
    if arguments.output is None:
        parser.error("an output path is required")

    # Pick the cases, keeping every special one in the quick set
    cases = case_list()
    if arguments.quick:
        cases = [case for number, case in enumerate(cases) if case.special or number % 8 == 0]
    print(f"generating {len(cases)} cases", flush=True)
    llr = np.stack([channel_llr(code, case) for case in cases])

    # Decode the whole set as one batch
    limits = np.array([case.limit for case in cases])
    raw = np.array([case.raw for case in cases], dtype=bool)
    result = decode(code, llr, limits, raw)
    for status in DecodeStatus:
        print(f"{status.name.lower()}: {int((result.status == status).sum())}")
    extension = np.flatnonzero(result.extended & (result.status == DecodeStatus.CONVERGED))
    print(f"converged in the extension: cases {extension.tolist()}")

    arguments.output.parent.mkdir(parents=True, exist_ok=True)
    write_cases(arguments.output, cases, llr, result)
    print(f"wrote {arguments.output}")


if __name__ == "__main__":
    main()
