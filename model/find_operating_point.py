#!/usr/bin/env python3
# Hard-read operating point for the throughput run

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pgh_model.channel import hard_read, random_codewords  # noqa: E402
from pgh_model.code import Code  # noqa: E402
from pgh_model.ldpc import DecodeStatus, decode  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
TABLE_PATH = ROOT / "dv/tests/cases/pgh_code_table.hex"
OUTPUT_PATH = ROOT / "dv/tests/cases/operating_point.txt"
SEED = 4242
STEP = 0.00025
TARGET_ITERATIONS = 4.0


def measure(code, error_rate, limit, samples):
    rng = np.random.default_rng([SEED, round(error_rate / STEP)])
    codewords = random_codewords(code, rng, samples)
    result = decode(code, hard_read(codewords, error_rate, rng), limit)
    frame_errors = (result.status != DecodeStatus.CONVERGED).sum()
    return result.iterations.mean(), frame_errors / samples


def main():
    parser = argparse.ArgumentParser(description="Find the hard-read operating point.")
    parser.add_argument("--limit", type=int, default=20)
    parser.add_argument("--samples", type=int, default=400)
    parser.add_argument("--output", type=Path, default=OUTPUT_PATH)
    arguments = parser.parse_args()
    code = Code.from_file(TABLE_PATH)

    # Raise the error rate until the mean iteration count passes the target
    best = None
    error_rate = STEP
    while True:
        iterations, frame_error_rate = measure(code, error_rate, arguments.limit, arguments.samples)
        print(f"bit error rate {error_rate:.5f}: mean iterations {iterations:.3f}, "
              f"frame error rate {frame_error_rate:.4f}", flush=True)
        if iterations > TARGET_ITERATIONS:
            break
        best = (error_rate, iterations, frame_error_rate)
        error_rate += STEP
    if best is None:
        sys.exit("no error rate meets the iteration target")

    lines = [
        f"bit_error_rate {best[0]:.5f}",
        f"mean_iterations {best[1]:.3f}",
        f"frame_error_rate {best[2]:.4f}",
        f"sample_size {arguments.samples}",
        f"iteration_limit {arguments.limit}",
    ]
    arguments.output.parent.mkdir(parents=True, exist_ok=True)
    arguments.output.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"wrote {arguments.output}")


if __name__ == "__main__":
    main()
