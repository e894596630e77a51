#!/usr/bin/env python3
"""Append model-expected accepts to the directed matcher cases."""

import argparse
import os
import sys

CHANNELS = 8
ENGINES = 4


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("inputs", help="directed cases without the expected column")
    parser.add_argument("output", help="cases with the expected column")
    args = parser.parse_args()

    root = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    sys.path.insert(0, os.path.join(root, "model"))
    from pgh_model.matcher import decide

    # Read every case and let the model decide it
    count = 0
    with open(args.inputs) as source, open(args.output, "w") as target:
        for number, text in enumerate(source, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 2 + CHANNELS * ENGINES:
                sys.exit(f"{args.inputs}:{number}: expected {2 + CHANNELS * ENGINES} fields, "
                         f"found {len(fields)}")
            start = int(fields[0])
            bits = int(fields[1], 16)
            values = [int(field) for field in fields[2:]]
            request = [[(bits >> (i * ENGINES + j)) & 1 for j in range(ENGINES)]
                       for i in range(CHANNELS)]
            value = [[values[i * ENGINES + j] for j in range(ENGINES)] for i in range(CHANNELS)]
            accepted = decide(request, value, start)
            target.write(" ".join(fields + [str(engine) for engine in accepted]) + "\n")
            count += 1
    print(f"wrote {count} directed cases with model results to {args.output}")
    if count == 0:
        sys.exit("no directed cases found")


if __name__ == "__main__":
    main()
