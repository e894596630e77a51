#!/usr/bin/env python3
# Top-level matching quality judge

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from judge_matching import SHOWN_MISSES, TARGET, maximum_sizes, show_matrix, unpack_request  # noqa: E402
from pgh_model.matcher import NUM_CHANNELS, NUM_ENGINES, check_matching, decide  # noqa: E402

SLOT_FIELDS = 5 + NUM_CHANNELS + NUM_CHANNELS * NUM_ENGINES


class Slot:
    def __init__(self, scenario, fields):
        self.scenario = scenario
        self.number = int(fields[1])
        self.cycle = int(fields[2])
        self.start = int(fields[3])
        self.request = unpack_request(int(fields[4], 16))
        self.accepted = [int(x) for x in fields[5:5 + NUM_CHANNELS]]
        values = [int(x) for x in fields[5 + NUM_CHANNELS:]]
        self.value = [values[i * NUM_ENGINES:(i + 1) * NUM_ENGINES] for i in range(NUM_CHANNELS)]

    def requested(self):
        return any(any(row) for row in self.request)


def read_slots(scenario, path, problems):
    """Slots of one monitor file; every line that is not a slot or a comment is a problem."""
    if not os.path.isfile(path):
        problems.append(f"{scenario}: slot file {path} is missing")
        return []
    slots = []
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            try:
                if fields[0] != "slot" or len(fields) != SLOT_FIELDS:
                    raise ValueError
                slots.append(Slot(scenario, fields))
            except ValueError:
                problems.append(f"{path}:{number}: cannot parse: {line.strip()}")
    if not slots:
        problems.append(f"{scenario}: no decision slots in {path}")
    return slots


def check_slot(slot):
    """Rule violations of one slot's grants."""
    errors = []
    if any(a < -1 or a >= NUM_ENGINES for a in slot.accepted):
        errors.append(f"engine out of range in {slot.accepted}")
        return errors
    return check_matching(slot.request, slot.accepted)


def judge(inputs):
    problems = []
    slots = []

    # Read every scenario's slot file
    for scenario, path in inputs:
        found = read_slots(scenario, path, problems)
        print(f"{scenario}: read {len(found)} decision slots from {path}")
        slots += found

    # Check grants and agreement with the model
    invalid = 0
    disagreements = 0
    for slot in slots:
        errors = check_slot(slot)
        if errors:
            invalid += 1
            if invalid <= SHOWN_MISSES:
                print(f"FAIL {slot.scenario} slot {slot.number} at cycle {slot.cycle}: "
                      f"{'; '.join(errors)}")
            continue
        expected = decide(slot.request, slot.value, slot.start)
        if expected != slot.accepted:
            disagreements += 1
            if disagreements <= SHOWN_MISSES:
                print(f"FAIL {slot.scenario} slot {slot.number} at cycle {slot.cycle}: "
                      f"accepted {slot.accepted}, model {expected}")
    # A channel's port carries one engine, so only engines can be granted twice
    print(f"grant check: {len(slots) - invalid} of {len(slots)} slots grant only requested pairs "
          f"and each engine at most once (one engine per channel by port shape)")
    print(f"model check: {len(slots) - invalid - disagreements} of {len(slots) - invalid} "
          f"valid slots accept exactly the model's engines")

    # Measure quality over slots with at least one request
    counted = [slot for slot in slots if slot.requested()]
    print("rule: a slot counts when the matcher saw at least one request, "
          "because an empty slot is maximum by definition")
    print(f"{len(slots) - len(counted)} of {len(slots)} slots had no request and are left out")
    if not counted:
        problems.append("no decision slot with a request")
        fraction = 0.0
        misses = []
    else:
        best = maximum_sizes([slot.request for slot in counted])
        sizes = [sum(a >= 0 for a in slot.accepted) for slot in counted]
        misses = [n for n in range(len(counted)) if sizes[n] != best[n]]
        fraction = 1 - len(misses) / len(counted)
        for size in range(1, NUM_ENGINES + 1):
            numbers = [n for n in range(len(counted)) if best[n] == size]
            if numbers:
                hits = sum(1 for n in numbers if sizes[n] == size)
                print(f"  maximum size {size}: {hits} of {len(numbers)} slots reach it")
        for scenario, _ in inputs:
            numbers = [n for n, slot in enumerate(counted) if slot.scenario == scenario]
            hits = sum(1 for n in numbers if sizes[n] == best[n])
            if numbers:
                print(f"  {scenario}: maximum-size matching in {hits} of {len(numbers)} slots "
                      f"({100 * hits / len(numbers):.3f}%)")

        # Print the misses as matrices
        for n in misses[:SHOWN_MISSES]:
            slot = counted[n]
            print(f"miss in {slot.scenario} slot {slot.number} at cycle {slot.cycle}")
            show_matrix(slot.start, slot.request, slot.value, slot.accepted, best[n])
        if len(misses) > SHOWN_MISSES:
            print(f"... {len(misses) - SHOWN_MISSES} more misses")

    if slots:
        print(f"counting empty slots too would give {100 * (1 - len(misses) / len(slots)):.3f}% "
              f"over {len(slots)} slots (not used)")
    print(f"maximum-size matching in {len(counted) - len(misses)} of {len(counted)} slots "
          f"with a request ({100 * fraction:.3f}%), target {100 * TARGET:.0f}%")

    # Sum up
    for problem in problems:
        print(f"FAIL: {problem}")
    failed = len(problems) + invalid + disagreements
    if problems or fraction < TARGET:
        print(f"FAIL: target of {100 * TARGET:.0f}% not met")
        failed += 1
    passed = len(slots) - invalid - disagreements
    print(f"{passed} passed, {failed} failed")
    return failed == 0


def scenario_path(text):
    scenario, separator, path = text.partition("=")
    if not separator:
        return os.path.splitext(os.path.basename(text))[0], text
    return scenario, path


def main():
    parser = argparse.ArgumentParser(description="Judge the matcher's decision slots from a top-level run")
    parser.add_argument("slots", nargs="+", type=scenario_path, metavar="[SCENARIO=]FILE",
                        help="slot file written by pgh_match_monitor")
    args = parser.parse_args()
    sys.exit(0 if judge(args.slots) else 1)


if __name__ == "__main__":
    main()
