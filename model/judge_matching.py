#!/usr/bin/env python3
# Matcher result judge

import argparse
import os
import sys

import numpy as np
from scipy.sparse import csr_matrix
from scipy.sparse.csgraph import maximum_bipartite_matching

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pgh_model.matcher import (  # noqa: E402
    NUM_CHANNELS,
    NUM_ENGINES,
    check_matching,
    decide,
    decide_adjacent,
)

TARGET = 0.98
SHOWN_MISSES = 20


def maximum_sizes(requests):
    """Maximum matching size of every request matrix, by SciPy."""
    requests = np.asarray(requests, dtype=bool)
    count, channels, engines = requests.shape
    case, row, column = np.nonzero(requests)

    # Stack all cases into one block-diagonal graph, whose components do not interact
    graph = csr_matrix((np.ones(len(row), dtype=np.int8),
                        (case * channels + row, case * engines + column)),
                       shape=(count * channels, count * engines))
    matched = maximum_bipartite_matching(graph, perm_type="column") >= 0
    return matched.reshape(count, channels).sum(axis=1)


def unpack_request(word):
    return [[(word >> (i * NUM_ENGINES + j)) & 1 for j in range(NUM_ENGINES)]
            for i in range(NUM_CHANNELS)]


def read_cases(path):
    cases = []
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            fields = line.split()
            if len(fields) != 1 + 1 + 32 + 8:
                sys.exit(f"{path}:{number}: cannot parse case line")
            start = int(fields[0])
            request = unpack_request(int(fields[1], 16))
            values = [int(x) for x in fields[2:34]]
            value = [values[i * NUM_ENGINES:(i + 1) * NUM_ENGINES] for i in range(NUM_CHANNELS)]
            expected = [int(x) for x in fields[34:42]]
            cases.append((start, request, value, expected))
    return cases


def read_results(path):
    results = []
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            fields = line.split()
            if len(fields) != NUM_CHANNELS:
                sys.exit(f"{path}:{number}: cannot parse result line")
            results.append([int(x) for x in fields])
    return results


def show_matrix(start, request, value, accepted, best):
    print(f"  start {start}, matched {sum(a >= 0 for a in accepted)} of {best}")
    for i in range(NUM_CHANNELS):
        row = " ".join(f"{value[i][j]:>8}" if request[i][j] else "       ." for j in range(NUM_ENGINES))
        print(f"    channel {i}: {row}   -> {accepted[i]}")


def quality(cases, matchings, label):
    best = maximum_sizes([c[1] for c in cases])
    misses = [n for n, accepted in enumerate(matchings)
              if sum(a >= 0 for a in accepted) != best[n]]
    fraction = 1 - len(misses) / len(cases)
    print(f"{label}: maximum-size matching in {len(cases) - len(misses)} of {len(cases)} "
          f"slots ({100 * fraction:.3f}%)")
    return fraction, misses, best


def information_figures(count, seed):
    rng = np.random.default_rng(seed)
    for probability in (0.25, 0.5, 0.75):
        request = (rng.random((count, NUM_CHANNELS, NUM_ENGINES)) < probability).astype(int)
        value = rng.integers(-1000, 1000, (count, NUM_CHANNELS, NUM_ENGINES)).tolist()
        start = rng.integers(0, NUM_CHANNELS, count).tolist()
        best = maximum_sizes(request)
        request = request.tolist()
        for name, rule in (("full rule", decide), ("adjacent rule", decide_adjacent)):
            hits = sum(sum(a >= 0 for a in rule(request[n], value[n], start[n])) == best[n]
                       for n in range(count))
            print(f"  p = {probability:.2f}, {name}: {100 * hits / count:.3f}% maximum-size")


def main():
    parser = argparse.ArgumentParser(description="Judge matcher results against the model and SciPy")
    parser.add_argument("cases", help="match_core_cases.txt")
    parser.add_argument("results", nargs="?", help="RTL results, one line of 8 engines per case")
    parser.add_argument("--model", action="store_true", help="judge the model's own column")
    parser.add_argument("--figures", type=int, default=0, metavar="N",
                        help="also print model figures on N random matrices per density")
    args = parser.parse_args()
    if not args.results and not args.model:
        parser.error("give a results file or --model")

    cases = read_cases(args.cases)
    print(f"read {len(cases)} cases from {args.cases}")
    matchings = [c[3] for c in cases] if args.model else read_results(args.results)
    passed = failed = 0

    # Check every matching and compare with the model
    if len(matchings) != len(cases):
        print(f"FAIL: {len(matchings)} results for {len(cases)} cases")
        failed += abs(len(cases) - len(matchings))
    mismatches = 0
    for n, (case, accepted) in enumerate(zip(cases, matchings)):
        start, request, value, expected = case
        errors = check_matching(request, accepted)
        if any(a < -1 or a >= NUM_ENGINES for a in accepted):
            errors.append("engine out of range")
        if errors:
            print(f"FAIL case {n}: invalid matching {accepted}: {'; '.join(errors)}")
            failed += 1
        elif accepted != expected:
            mismatches += 1
            if mismatches <= SHOWN_MISSES:
                print(f"FAIL case {n}: got {accepted}, model {expected}")
            failed += 1
        else:
            passed += 1
    if mismatches > SHOWN_MISSES:
        print(f"... {mismatches - SHOWN_MISSES} more mismatches with the model")

    # Measure matching quality
    judged = cases[:len(matchings)]
    fraction, misses, best = quality(judged, matchings[:len(judged)], "results")
    for n in misses[:SHOWN_MISSES]:
        start, request, value, _ = judged[n]
        print(f"miss in case {n}")
        show_matrix(start, request, value, matchings[n], best[n])
    if len(misses) > SHOWN_MISSES:
        print(f"... {len(misses) - SHOWN_MISSES} more misses")
    if fraction < TARGET:
        print(f"FAIL: maximum-size fraction {fraction:.4f} is below {TARGET}")
        failed += 1

    if args.figures:
        print(f"model figures on {args.figures} random matrices per density (information)")
        information_figures(args.figures, seed=7)

    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
