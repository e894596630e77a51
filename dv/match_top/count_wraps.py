#!/usr/bin/env python3
# Passing chains across the ring wrap in top-level slots

import argparse
import os
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))

from judge_top_matching import read_slots  # noqa: E402
from pgh_model.matcher import NUM_CHANNELS, decide  # noqa: E402


def passed_over(slot, engine, sender, receiver):
    """Channels between sender and receiver, downstream, that did not request the engine."""
    skipped = []
    channel = (sender + 1) % NUM_CHANNELS
    while channel != receiver:
        if not slot.request[channel][engine]:
            skipped.append(channel)
        channel = (channel + 1) % NUM_CHANNELS
    return skipped


def main():
    parser = argparse.ArgumentParser(description="Count grant passes that wrap the channel ring.")
    parser.add_argument("inputs", nargs="+", help="scenario=slot file")
    arguments = parser.parse_args()

    problems = []
    totals = {"slots": 0, "passes": 0, "wraps": 0, "over": 0, "disagree": 0}
    for item in arguments.inputs:
        scenario, path = item.split("=", 1)
        slots = read_slots(scenario, path, problems)
        wraps = 0
        for slot in slots:
            trace = []
            accepted = decide(slot.request, slot.value, slot.start, trace=trace)
            totals["slots"] += 1
            totals["passes"] += len(trace)
            if accepted != slot.accepted:
                totals["disagree"] += 1

            # Count a pass to a channel below its sender as a wrap of the ring
            wrapped = [(engine, sender, receiver) for _, engine, sender, receiver in trace
                       if receiver < sender]
            if not wrapped:
                continue
            wraps += 1
            totals["wraps"] += 1
            for engine, sender, receiver in wrapped:
                skipped = passed_over(slot, engine, sender, receiver)
                if skipped:
                    totals["over"] += 1
                    break
        print(f"{scenario}: {len(slots)} slots, {wraps} with a pass across the wrap")

    # Report the counts and any slot the RTL decided differently
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"{totals['slots']} slots, {totals['passes']} grant passes, {totals['wraps']} slots with "
          f"a pass across the wrap, {totals['over']} of them over a channel that did not request "
          f"the engine")
    if totals["disagree"]:
        print(f"FAIL {totals['disagree']} slots where the RTL accepts differ from the model")
    sys.exit(1 if problems or totals["disagree"] else 0)


if __name__ == "__main__":
    main()
