# Matcher model checks

import numpy as np
import pytest

from judge_matching import maximum_sizes
from pgh_model.matcher import (
    DEFICIT_MIN,
    NUM_CHANNELS,
    NUM_ENGINES,
    QUANTUM,
    PartitionSettings,
    SlotMatcher,
    check_matching,
    decide,
    decide_adjacent,
    max_cost,
)


def matrix(pairs, values=None):
    request = [[0] * NUM_ENGINES for _ in range(NUM_CHANNELS)]
    value = [[0] * NUM_ENGINES for _ in range(NUM_CHANNELS)]
    for n, (i, j) in enumerate(pairs):
        request[i][j] = 1
        value[i][j] = values[n] if values else 0
    return request, value


def size(accepted):
    return sum(a >= 0 for a in accepted)


@pytest.mark.parametrize("ports", [4, 8])
def test_single_iteration_formula(ports):
    # With independent random values, grant and accept are uniform random choices
    rng = np.random.default_rng(ports)
    full = [[1] * ports for _ in range(ports)]
    trials = 20000
    matched = 0
    for _ in range(trials):
        value = rng.random((ports, ports)).tolist()
        matched += size(decide(full, value, int(rng.integers(ports)), passes=0))
    fraction = matched / (trials * ports)
    formula = 1 - (1 - 1 / ports) ** ports
    print(f"N = {ports}: single iteration matches {fraction:.4f}, formula {formula:.4f}")
    assert abs(fraction - formula) <= 0.01 * formula


def test_quality_sample():
    rng = np.random.default_rng(5)
    count = 5000
    request = (rng.random((count, NUM_CHANNELS, NUM_ENGINES)) < 0.5).astype(int)
    value = rng.integers(-1000, 1000, (count, NUM_CHANNELS, NUM_ENGINES)).tolist()
    start = rng.integers(0, NUM_CHANNELS, count).tolist()
    best = maximum_sizes(request)
    request = request.tolist()

    full_hits = adjacent_hits = 0
    for n in range(count):
        accepted = decide(request[n], value[n], start[n])
        assert not check_matching(request[n], accepted)
        if size(accepted) == best[n]:
            full_hits += 1
        else:
            print(f"miss: start {start[n]}, request {request[n]}, got {accepted}")
        adjacent = decide_adjacent(request[n], value[n], start[n])
        assert not check_matching(request[n], adjacent)
        adjacent_hits += size(adjacent) == best[n]

    print(f"full rule {100 * full_hits / count:.2f}%, "
          f"adjacent rule {100 * adjacent_hits / count:.2f}% maximum-size")
    assert full_hits / count >= 0.98


def test_valid_at_every_density():
    rng = np.random.default_rng(6)
    for probability in (0.1, 0.25, 0.75, 0.9):
        for _ in range(500):
            request = (rng.random((NUM_CHANNELS, NUM_ENGINES)) < probability).astype(int).tolist()
            value = rng.integers(-3, 4, (NUM_CHANNELS, NUM_ENGINES)).tolist()
            accepted = decide(request, value, int(rng.integers(NUM_CHANNELS)))
            assert not check_matching(request, accepted)


@pytest.mark.parametrize("start", range(NUM_CHANNELS))
def test_tie_pointers_rotate(start):
    request, value = matrix([(i, j) for i in range(NUM_CHANNELS) for j in range(NUM_ENGINES)])
    accepted = decide(request, value, start)
    expected = [-1] * NUM_CHANNELS
    for j in range(NUM_ENGINES):
        expected[(start + 2 * j) % NUM_CHANNELS] = j
    assert accepted == expected


@pytest.mark.parametrize("start", range(NUM_CHANNELS))
def test_review_ping_pong(start):
    request, value = matrix([(0, 0), (1, 0), (0, 1), (5, 1), (1, 2)], [9, 1, 9, 1, 9])
    accepted = decide(request, value, start)
    assert size(accepted) == 3


def test_wrap_over_channel_without_request():
    request, value = matrix([(7, 0), (7, 1), (1, 1)], [10, 10, 1])
    trace = []
    accepted = decide(request, value, 0, trace=trace)
    assert trace == [(1, 1, 7, 1)]
    assert accepted == [-1, 1, -1, -1, -1, -1, -1, 0]


def test_longest_held_grant_moves_on():
    # Channel 6 has no ungranted requester, so it pushes engine 0 to channel 7, which frees engine 2
    request, value = matrix([(6, 0), (6, 1), (7, 0), (7, 2), (1, 2)], [50, 50, 3, 50, 1])
    trace = []
    accepted = decide(request, value, 0, trace=trace)
    assert trace[:2] == [(1, 0, 6, 7), (2, 2, 7, 1)]
    assert size(accepted) == 3


def test_accept_takes_highest_value():
    request, value = matrix([(3, 0), (3, 1), (3, 2)], [4, 9, -2])
    assert decide(request, value, 0)[3] == 1


# Slot level

def backlog_run(settings, slots, decode, channels_of=None, seed=0):
    """Keep every partition backlogged and return engine cycles served per partition."""
    rng = np.random.default_rng(seed)
    model = SlotMatcher(settings)
    busy_until = [0] * NUM_ENGINES
    running = [None] * NUM_ENGINES
    served = [0] * len(settings)
    lowest = [0] * len(settings)
    buffer = 0
    for k in range(slots):
        cycle = 12 * k
        for p in range(len(settings)):
            while sum(b.partition == p for b in model.ready) < 2:
                channel = channels_of[p] if channels_of else int(rng.integers(NUM_CHANNELS))
                model.add_ready(buffer, channel, p, buffer % 128, 0)
                buffer += 1
        free = 0
        for e in range(NUM_ENGINES):
            if running[e] and busy_until[e] <= cycle:
                p, cycles = running[e]
                model.usage(p, settings[p].hard_limit, cycles)
                served[p] += cycles
                running[e] = None
            if running[e] is None:
                free |= 1 << e
        commands, _ = model.slot(free)
        for c in commands:
            cycles = decode(rng, c.partition)
            running[c.engine] = (c.partition, cycles)
            busy_until[c.engine] = cycle + cycles
        for p in range(len(settings)):
            lowest[p] = min(lowest[p], model.deficit[p])
            assert model.booking[p] >= 0
    return served, lowest, model


def test_weighted_share():
    settings = [PartitionSettings(0xF, 3, 8, 20), PartitionSettings(0xF, 1, 8, 20)]
    served, _, _ = backlog_run(settings, 20000, lambda rng, p: int(rng.integers(300, 1300)))
    share = served[0] / sum(served)
    print(f"weight 3 against 1: share {share:.3f}")
    assert abs(share - 0.75) < 0.03


def test_debt_floor_with_private_engines():
    # Partition 1 alone uses engines 1 to 3, so only the floor keeps its debt bounded
    settings = [PartitionSettings(0x1, 15, 8, 20), PartitionSettings(0xF, 1, 8, 20)]
    served, lowest, _ = backlog_run(settings, 20000, lambda rng, p: 900, channels_of=[0, 1])
    print(f"served {served}, lowest deficits {lowest}")
    assert lowest[1] == DEFICIT_MIN
    assert served[0] > 0.2 * sum(served)


def test_credit_dropped_without_ready_buffer():
    model = SlotMatcher([PartitionSettings(0xF, 2, 8, 20), PartitionSettings(0xF, 1, 8, 20)])
    model.add_ready(0, 0, 0, 0, 0)
    model.add_ready(1, 1, 1, 1, 0)
    model.slot(0)
    assert model.deficit == [2 * QUANTUM, QUANTUM]
    model.slot(0x1)
    assert model.deficit == [2 * QUANTUM, QUANTUM]
    assert model.booking == [max_cost(8), 0]
    model.slot(0)
    assert model.deficit == [0, QUANTUM]


def test_credit_kept_while_in_flight():
    model = SlotMatcher([PartitionSettings(0xF, 2, 8, 20), PartitionSettings(0xF, 1, 8, 20)])
    model.add_ready(0, 0, 0, 0, 0)
    model.add_ready(1, 1, 1, 1, 0)
    model.slot(0, in_flight=0x3)
    model.slot(0x1, in_flight=0x3)
    model.slot(0x2, in_flight=0x3)
    assert model.deficit == [2 * QUANTUM, QUANTUM]

    # Only partition 1 waits, so the replenish also credits partition 0 in flight
    model.usage(1, 8, 2 * QUANTUM)
    model.add_ready(2, 2, 1, 2, 0)
    _, events = model.slot(0, in_flight=0x3)
    assert events.replenished
    assert events.credit_kept == [0]
    assert model.deficit == [4 * QUANTUM, 0]

    # Partition 0 goes idle and loses its credit
    _, events = model.slot(0, in_flight=0x2)
    assert events.credit_lost == [0]
    assert model.deficit[0] == 0


def isolation_run(in_flight, slots=34000, warm=100000, window=100000, read=2900, seed=1):
    """Partition 0 fails every step down to soft decode, the rest read ordinary pages.

    Every partition holds two buffers, and a buffer goes back to a read at its load end.
    Returns the lowest weighted share of every partition over the windows and the
    engine cycles one partition can supply with two buffers.
    """
    rng = np.random.default_rng(seed)
    weights = [4, 1, 2, 4, 8, 1, 2, 4]
    partitions = len(weights)
    settings = [PartitionSettings(0xF, weights[0], 8, 60)]
    settings += [PartitionSettings(0xF, w, 20, 20) for w in weights[1:]]
    model = SlotMatcher(settings)
    load = 160
    windows = (slots * 12 - warm) // window
    busy = np.zeros((windows, partitions))
    load_end = [-1] * NUM_ENGINES
    jobs = [[] for _ in range(NUM_ENGINES)]
    reads = []
    releases = []
    held = [0] * partitions
    idle_contexts = list(range(8))
    next_step = [0] * 8
    context_of = {}
    buffer = 0
    for k in range(slots):
        cycle = 12 * k

        # Free buffers at load end and report finished decodes
        for p in [r[1] for r in releases if r[0] <= cycle]:
            held[p] -= 1
        releases = [r for r in releases if r[0] > cycle]
        for e in range(NUM_ENGINES):
            for p, limit, begin, end, context, step in [j for j in jobs[e] if j[3] <= cycle]:
                model.usage(p, limit, end - begin)
                if p == 0:
                    next_step[context] = {7: 8, 9: 0}.get(step, step + 1)
                    idle_contexts.append(context)
            jobs[e] = [j for j in jobs[e] if j[3] > cycle]

        # Issue reads into free buffers and deliver finished ones
        for p in range(partitions):
            while held[p] < 2 and (p or idle_contexts):
                context = idle_contexts.pop(0) if p == 0 else -1
                held[p] += 1
                reads.append((cycle + read, p, next_step[context] if p == 0 else 0, context))
        for _, p, step, context in [r for r in reads if r[0] <= cycle]:
            buffer += 1
            context_of[buffer] = context
            model.add_ready(buffer, int(rng.integers(NUM_CHANNELS)), p, buffer % 128, step)
        reads = [r for r in reads if r[0] > cycle]

        # Decide and queue the decodes
        free = 0
        for e in range(NUM_ENGINES):
            if cycle >= load_end[e] and len(jobs[e]) < 2:
                free |= 1 << e
        commands, _ = model.slot(free, in_flight)
        for c in commands:
            if c.partition == 0:
                cycles = {8: 60 * 304 + 40, 9: 200}.get(c.step, 8 * 304 + 40)
            else:
                cycles = int(rng.integers(2, 6)) * 304 + int(rng.integers(20, 60))
            load_end[c.engine] = cycle + load
            begin = max([load_end[c.engine]] + [j[3] for j in jobs[c.engine]])
            jobs[c.engine].append((c.partition, c.limit, begin, begin + cycles,
                                   context_of[c.buffer], c.step))
            releases.append((cycle + load, c.partition))
            for w in range(windows):
                low, high = warm + w * window, warm + (w + 1) * window
                busy[w][c.partition] += max(0, min(high, begin + cycles) - max(low, begin))

    share = busy / (np.array(weights) / sum(weights) * busy.sum(axis=1, keepdims=True))
    supply = 2 * window / (read + load) * (3.5 * 304 + 40)
    return share.min(axis=0), busy.min(axis=0), supply


def test_isolation_credit_kept_through_reads():
    old, _, _ = isolation_run(in_flight=0)
    new, cycles, supply = isolation_run(in_flight=0xFF)
    print("lowest share, ready buffers only:", " ".join(f"{s:.2f}" for s in old))
    print("lowest share, contexts in flight:", " ".join(f"{s:.2f}" for s in new))
    print(f"partition 4 supplies at most {supply:.0f} cycles a window, got {cycles[4]:.0f}")

    # Credit lost in every read leaves the weights without effect
    assert old[0] > 1.5
    assert max(old[3], old[4], old[7]) < 0.8

    # Kept credit meets every share that two buffers can supply
    assert new[0] < old[0] - 0.3
    for p in (1, 2, 3, 5, 6, 7):
        assert new[p] >= 0.95
    assert new[4] < 0.95
    assert cycles[4] >= 0.85 * supply


def test_oldest_buffer_of_best_partition():
    settings = [PartitionSettings(0xF, 1, 8, 20), PartitionSettings(0xF, 4, 8, 20)]
    model = SlotMatcher(settings)
    model.add_ready(5, 2, 0, 10, 0)
    model.add_ready(6, 2, 1, 11, 0)
    model.add_ready(7, 2, 1, 12, 8)
    model.add_ready(8, 2, 0, 13, 0)
    commands, events = model.slot(0x1)
    assert events.replenished
    assert [(c.buffer, c.partition, c.limit) for c in commands] == [(6, 1, 8)]
    commands, _ = model.slot(0x2)
    assert [(c.buffer, c.partition, c.limit) for c in commands] == [(7, 1, 20)]


def test_bookings_refunded():
    settings = [PartitionSettings(0xF, 1, 5, 20)]
    model = SlotMatcher(settings)
    model.add_ready(0, 0, 0, 0, 8)
    model.add_ready(1, 1, 0, 1, 9)
    commands, _ = model.slot(0x3)
    assert model.booking == [max_cost(20) + max_cost(0)]
    model.usage(0, 20, 1000)
    model.usage(0, 0, 40)
    assert model.booking == [0]
    assert model.deficit == [QUANTUM - 1040]


def test_judge_flags_bad_results(tmp_path):
    import subprocess
    import sys
    from pathlib import Path

    from write_match_vectors import write_core

    model = Path(__file__).resolve().parent.parent
    cases = tmp_path / "cases.txt"
    write_core(str(cases), 200, seed=4)
    lines = cases.read_text().splitlines()
    expected = [line.split()[34:] for line in lines]

    def judge(results):
        path = tmp_path / "results.txt"
        path.write_text("".join(" ".join(r) + "\n" for r in results))
        run = subprocess.run([sys.executable, str(model / "judge_matching.py"), str(cases), str(path)],
                             capture_output=True, text=True)
        return run.returncode, run.stdout.splitlines()[-1]

    assert judge(expected) == (0, f"{len(lines)} passed, 0 failed")

    # Grant an unrequested engine, drop a grant and lose the last line
    broken = [list(r) for r in expected]
    empty = next(n for n, line in enumerate(lines) if line.split()[1] == "00000000")
    broken[empty][0] = "2"
    granted = next(n for n, r in enumerate(expected) if r.count("-1") < 8 and n != empty)
    broken[granted] = ["-1"] * 8
    code, summary = judge(broken[:-1])
    assert code == 1
    assert summary == f"{len(lines) - 3} passed, 3 failed"


def test_refund_after_floor_gives_no_credit():
    # Two soft decodes booked near the debt floor stop early; the refund must leave the
    # partition charged with exactly the cycles it used, never with credit
    settings = [PartitionSettings(0xF, 1, 8, 30), PartitionSettings(0xF, 1, 8, 30)]
    model = SlotMatcher(settings)
    model.deficit = [DEFICIT_MIN + 384, QUANTUM]
    model.add_ready(0, 0, 0, 0, 8)
    model.add_ready(1, 1, 0, 1, 8)
    commands, events = model.slot(0x3)
    assert events.replenished
    assert [c.partition for c in commands] == [0, 0]
    assert model.booking[0] == 2 * max_cost(30)
    charged = model.deficit[0]
    model.usage(0, 30, 1560)
    model.usage(0, 30, 1560)
    assert model.booking[0] == 0
    assert model.deficit[0] == charged - 2 * 1560
    assert model.rank(0) < 0
