#!/usr/bin/env python3
# LDPC code construction

import argparse
import itertools
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pgh_model.code import (  # noqa: E402
    CHECKS,
    CIRCULANT,
    COLUMN_WEIGHT,
    EMPTY_COLUMN,
    INFO_COLUMNS,
    NUM_COLUMNS,
    NUM_LAYERS,
    Code,
    TableWord,
    gf2_eliminate,
    write_table,
)
from pgh_model.ldpc import WRITEBACK_LATENCY, stall_cycles  # noqa: E402

SEED = 20240611
MIN_SPACING = 3
SHORT_LAYERS = (8, 17)
FAMILIES = 8
TABLE_PATH = Path("dv/tests/cases/pgh_code_table.hex")


def spacing_patterns():
    patterns = []
    for gaps in itertools.product(range(MIN_SPACING, NUM_LAYERS), repeat=COLUMN_WEIGHT):
        if sum(gaps) == NUM_LAYERS:
            patterns.append(np.cumsum((0,) + gaps[:-1]))
    return patterns


def layer_sets(rng):
    """Return 148 layer sets, each layer in 33 sets except the two short ones."""
    patterns = spacing_patterns()
    chosen = rng.choice(len(patterns), size=FAMILIES, replace=False)
    sets = []

    # Rotate each pattern once around the 18 layers
    for index in chosen:
        for start in range(NUM_LAYERS):
            sets.append(tuple(sorted((start + patterns[index]) % NUM_LAYERS)))

    # Cover the 16 long layers once more with four extra columns
    spare = [layer for layer in range(NUM_LAYERS) if layer not in SHORT_LAYERS]
    for first in range(4):
        sets.append(tuple(spare[first + 4 * step] for step in range(4)))
    return sets


def bank_cost(assignment):
    counts = np.zeros(NUM_LAYERS, dtype=np.int64)
    for column in range(0, NUM_COLUMNS, 2):
        counts[list(assignment[column])] += 1
    cost = 0
    for layer in range(NUM_LAYERS):
        low, high = (16, 16) if layer in SHORT_LAYERS else (16, 17)
        cost += max(low - counts[layer], 0) + max(counts[layer] - high, 0)
    return cost


def balance_banks(sets, rng):
    """Assign sets to columns so that every layer fits its words as even/odd pairs."""
    assignment = [sets[index] for index in rng.permutation(len(sets))]
    cost = bank_cost(assignment)
    while cost:
        even = 2 * rng.integers(NUM_COLUMNS // 2)
        odd = 2 * rng.integers(NUM_COLUMNS // 2) + 1
        assignment[even], assignment[odd] = assignment[odd], assignment[even]
        trial = bank_cost(assignment)
        if trial <= cost:
            cost = trial
        else:
            assignment[even], assignment[odd] = assignment[odd], assignment[even]
    return assignment


def parity_pattern_rank(assignment):
    pattern = np.zeros((NUM_LAYERS, NUM_COLUMNS - INFO_COLUMNS), dtype=np.uint8)
    for column in range(INFO_COLUMNS, NUM_COLUMNS):
        pattern[list(assignment[column]), column - INFO_COLUMNS] = 1
    return len(gf2_eliminate(pattern)[0])


def swap_into_parity(assignment, rng):
    parity = int(rng.integers(INFO_COLUMNS, NUM_COLUMNS))
    info = 2 * int(rng.integers(INFO_COLUMNS // 2)) + parity % 2
    assignment[parity], assignment[info] = assignment[info], assignment[parity]


class ShiftPicker:
    """Choose shifts column by column so that no two columns close a 4-cycle."""

    def __init__(self, rng):
        self.rng = rng
        self.used = {}

    def place(self, layers):
        shifts = {}
        for layer in layers:
            allowed = np.ones(CIRCULANT, dtype=bool)
            for earlier, shift in shifts.items():
                for difference in self.used.get((earlier, layer), ()):
                    allowed[(shift - difference) % CIRCULANT] = False
            shifts[layer] = int(self.rng.choice(np.flatnonzero(allowed)))
        for first, second in itertools.combinations(layers, 2):
            difference = (shifts[first] - shifts[second]) % CIRCULANT
            self.used.setdefault((first, second), set()).add(difference)
            self.used.setdefault((second, first), set()).add((CIRCULANT - difference) % CIRCULANT)
        return shifts


def build_words(base):
    """Pair even and odd columns of each layer, reads that feed a later layer first."""
    words = []
    for layer in range(NUM_LAYERS):
        ahead = base[(layer + 2) % NUM_LAYERS] >= 0
        behind = base[(layer - 2) % NUM_LAYERS] >= 0

        # Read columns shared with layer r+2 first and with layer r-2 last
        def rank(column):
            return (int(behind[column]) - int(ahead[column]), column)

        columns = np.flatnonzero(base[layer] >= 0)
        evens = sorted((c for c in columns if c % 2 == 0), key=rank)
        odds = sorted((c for c in columns if c % 2 == 1), key=rank)
        count = max(len(evens), len(odds))
        for position in range(count):
            even = evens[position] if position < len(evens) else EMPTY_COLUMN
            odd = odds[position] if position < len(odds) else EMPTY_COLUMN
            words.append(
                TableWord(
                    int(position == count - 1),
                    int(even),
                    int(base[layer, even]) if even != EMPTY_COLUMN else 0,
                    int(odd),
                    int(base[layer, odd]) if odd != EMPTY_COLUMN else 0,
                )
            )
    return words


def construct(seed):
    rng = np.random.default_rng(seed)
    assignment = balance_banks(layer_sets(rng), rng)

    attempt = 0
    while True:
        attempt += 1

        # Keep the parity columns' base pattern at rank 17
        while parity_pattern_rank(assignment) != NUM_LAYERS - 1:
            swap_into_parity(assignment, rng)

        # Place parity shifts first, then the information columns
        picker = ShiftPicker(rng)
        base = np.full((NUM_LAYERS, NUM_COLUMNS), -1, dtype=np.int64)
        for column in list(range(INFO_COLUMNS, NUM_COLUMNS)) + list(range(INFO_COLUMNS)):
            for layer, shift in picker.place(assignment[column]).items():
                base[layer, column] = shift

        code = Code(build_words(base))
        rank = code.parity_rank()
        print(f"attempt {attempt}: parity rank {rank}", flush=True)
        if rank == CHECKS - 1:
            return code
        swap_into_parity(assignment, rng)


def main():
    parser = argparse.ArgumentParser(description="Construct the LDPC code table.")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--output", type=Path, default=TABLE_PATH)
    arguments = parser.parse_args()

    code = construct(arguments.seed)

    # Check every construction rule before writing
    weights = code.layer_weights()
    checks = {
        "column weight 4": bool(np.all(code.column_weights() == COLUMN_WEIGHT)),
        "layer weights 16 x 33 + 2 x 32": sorted(weights.tolist()) == [32] * 2 + [33] * 16,
        "no 4-cycles": code.four_cycles() == 0,
        "layer spacing >= 2": code.layer_spacing() >= 2,
        "banks": code.bank_violations() == 0,
        "parity rank 2303": code.parity_rank() == CHECKS - 1,
        "304 words": len(code.words) == 304,
    }
    for name, passed in checks.items():
        print(f"{'ok  ' if passed else 'FAIL'} {name}")
    if not all(checks.values()):
        sys.exit(1)

    stalls = stall_cycles(code, WRITEBACK_LATENCY)
    print(f"layer spacing {code.layer_spacing()}, free parity bit {code.free_bits}")
    print(f"stalls per iteration at WritebackLatency {WRITEBACK_LATENCY}: {stalls[-1]}")
    arguments.output.parent.mkdir(parents=True, exist_ok=True)
    write_table(arguments.output, code.words)
    print(f"wrote {arguments.output}")


if __name__ == "__main__":
    main()
