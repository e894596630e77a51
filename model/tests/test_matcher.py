# Matcher model checks

import numpy as np
import pytest

from judge_matching import maximum_sizes
from pgh_model.matcher import (
    DEFICIT_MAX,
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
    weight_shift,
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
                model.usage(e, p, settings[p].hard_limit, cycles)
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


def test_private_engines_leave_no_debt():
    # Partition 1 alone uses engines 1 to 3, without credit, so those decodes cost it nothing
    settings = [PartitionSettings(0x1, 15, 8, 20), PartitionSettings(0xF, 1, 8, 20)]
    served, lowest, _ = backlog_run(settings, 20000, lambda rng, p: 900, channels_of=[0, 1])
    print(f"served {served}, lowest deficits {lowest}")
    assert lowest[1] > -4 * max_cost(8)
    assert lowest[0] > DEFICIT_MIN
    assert served[0] > 0.2 * sum(served)


def test_round_clock():
    # Weights 2 and 1 with the bonus make a round of 544 + 288 = 832 engine cycles, 48 of
    # which pass every slot, so rounds end after 18, 17 and 17 slots in turn
    model = SlotMatcher([PartitionSettings(0xF, 2, 8, 20), PartitionSettings(0xF, 1, 8, 20)])
    credited = []
    for k in range(160):
        _, events = model.slot(0, in_flight=0x3)
        if events.replenished:
            credited.append(k)
    print(f"replenished in slots {credited}")

    # The sixth round stops at the caps of six rounds, and capped partitions end no round
    assert credited == [17, 34, 51, 69, 86, 103]
    assert model.deficit == [6 * 2 * QUANTUM, 6 * QUANTUM]
    assert model.capped == [True, True]


def test_capped_partition_leaves_round():
    model = SlotMatcher([PartitionSettings(0xF, 2, 8, 20), PartitionSettings(0xF, 1, 8, 20)])
    model.deficit = [6 * 2 * QUANTUM, -5000]
    model.slot(0, in_flight=0x3)
    assert model.capped == [True, False]

    # The round is now partition 1's 288 cycles alone, which six slots fill
    replenished = [model.slot(0, in_flight=0x3)[1].replenished for _ in range(5)]
    assert replenished == [False, False, False, False, True]
    assert model.deficit == [6 * 2 * QUANTUM, -5000 + QUANTUM + 32]


def test_cap_keeps_credit_above_it():
    # A lower weight lowers the cap, and a round then leaves the deficit where it is
    settings = [PartitionSettings(0xF, 8, 8, 20)]
    model = SlotMatcher(settings)
    model.deficit = [5000]
    model.settings[0] = PartitionSettings(0xF, 2, 8, 20)
    model.clock = 2 * QUANTUM + 32 - 48
    _, events = model.slot(0, in_flight=0x1)
    assert events.replenished
    assert events.credited_over_cap == [0]
    assert model.deficit == [5000]
    assert model.capped == [True]


def test_credit_dropped_when_idle():
    model = SlotMatcher([PartitionSettings(0xF, 2, 8, 20), PartitionSettings(0xF, 1, 8, 20)])
    for _ in range(18):
        model.slot(0, in_flight=0x3)
    assert model.deficit == [2 * QUANTUM + 32, QUANTUM + 32]

    # Partition 0 drops out of the backlog and the round shrinks to partition 1 alone
    _, events = model.slot(0, in_flight=0x2)
    assert events.credit_lost == [0]
    assert model.deficit == [0, QUANTUM + 32]
    for _ in range(5):
        model.slot(0, in_flight=0x2)
    assert model.deficit == [0, 2 * (QUANTUM + 32)]


def test_debt_kept_when_idle():
    model = SlotMatcher([PartitionSettings(0xF, 1, 8, 20)])
    model.deficit = [500]
    model.add_ready(0, 0, 0, 0, 0)
    model.slot(0x1)
    model.usage(0, 0, 8, 2900)
    model.slot(0)
    assert model.deficit == [-2400]


def test_free_decode_charged_where_shared():
    # Partition 1 may use engine 1 only, which partition 0 may also use
    model = SlotMatcher([PartitionSettings(0xF, 1, 8, 20), PartitionSettings(0x2, 1, 8, 20)])
    model.deficit = [300, -5000]
    model.booking = [max_cost(8), 0]
    model.jobs[3] = [(False, True, True)]
    model.add_ready(0, 0, 0, 0, 0)
    model.add_ready(1, 1, 1, 1, 0)
    commands, events = model.slot(0x3)
    assert sorted((c.partition, c.engine) for c in commands) == [(0, 0), (1, 1)]
    assert sorted(events.uncredited) == [0, 1]
    assert events.charged_shared == [1]
    model.usage(3, 0, 8, 200)
    for c in commands:
        model.usage(c.engine, c.partition, 8, 1500)
    model.slot(0, in_flight=0x3)

    # The credited decode is charged in full, and so is partition 1's on the shared engine.
    # Partition 0's on engine 0, which no other partition may use, is charged down to zero.
    assert model.deficit == [0, -6500]
    assert model.booking == [0, 0]


def test_credit_cap():
    # A partition in flight that never has a ready buffer collects six rounds of credit
    model = SlotMatcher([PartitionSettings(0xF, 15, 8, 20)])
    slots = 0
    while not model.capped[0]:
        model.slot(0, in_flight=0x1)
        slots += 1
        assert slots < 20000
    print(f"capped after {slots} slots")
    assert model.deficit == [6 * 15 * QUANTUM]
    for _ in range(200):
        assert not model.slot(0, in_flight=0x1)[1].replenished
    assert model.deficit == [6 * 15 * QUANTUM] and 6 * 15 * QUANTUM < DEFICIT_MAX


def test_long_decode_waits_for_credit():
    # Partition 1 stays in flight on the same engines, so partition 0 is not alone
    settings = [PartitionSettings(0xF, 1, 8, 60), PartitionSettings(0xF, 1, 8, 60)]
    model = SlotMatcher(settings)
    model.add_ready(0, 0, 0, 0, 8)
    model.add_ready(1, 1, 0, 1, 0)
    commands, _ = model.slot(0x1, in_flight=0x2)
    assert [(c.buffer, c.limit) for c in commands] == [(1, 8)]
    model.usage(0, 0, 8, 1000)

    # The soft decode goes out after the replenish that makes the rank positive
    waited = 0
    while True:
        commands, _ = model.slot(0x2, in_flight=0x2)
        if commands:
            break
        waited += 1
        assert model.rank(0) <= 0
        assert waited < 100
    assert [(c.buffer, c.limit) for c in commands] == [(0, 60)]
    assert model.rank(0) + max_cost(60) > 0
    print(f"soft decode waited {waited} slots")


def test_spare_half_empty_behind_long_decode():
    settings = [PartitionSettings(0x1, 4, 8, 60), PartitionSettings(0x1, 1, 8, 20)]
    model = SlotMatcher(settings)
    model.deficit = [4 * QUANTUM + max_cost(60), 0]
    model.add_ready(0, 0, 0, 0, 8)
    commands, _ = model.slot(0x1)
    assert [c.limit for c in commands] == [60]

    # Engine 0 reports a free half, but a short decode must not queue behind the long one
    model.add_ready(1, 1, 1, 1, 0)
    for _ in range(3):
        commands, _ = model.slot(0x1)
        assert commands == []
    model.usage(0, 0, 60, 60 * 304 + 40)
    commands, _ = model.slot(0x1)
    assert [(c.buffer, c.engine) for c in commands] == [(1, 0)]


def test_value_scaled_by_weight():
    settings = [PartitionSettings(0x1, 8, 8, 20), PartitionSettings(0x1, 1, 8, 20)]
    model = SlotMatcher(settings)
    model.deficit = [8000, 1500]
    model.add_ready(0, 0, 0, 0, 0)
    model.add_ready(1, 1, 1, 1, 0)
    assert (model.value(0), model.value(1)) == (1000, 1500)
    commands, _ = model.slot(0x1)
    assert [c.partition for c in commands] == [1]
    assert weight_shift(15) == 3
    assert weight_shift(4) == 2
    assert weight_shift(1) == 0


def test_oldest_buffer_of_best_partition():
    settings = [PartitionSettings(0xF, 1, 8, 20), PartitionSettings(0xF, 4, 8, 20)]
    model = SlotMatcher(settings)
    model.add_ready(5, 2, 0, 10, 0)
    model.add_ready(6, 2, 1, 11, 0)
    model.add_ready(7, 2, 1, 12, 8)
    model.add_ready(8, 2, 0, 13, 0)
    model.deficit = [QUANTUM, 16 * QUANTUM]
    commands, _ = model.slot(0x1)
    assert [(c.buffer, c.partition, c.limit) for c in commands] == [(6, 1, 8)]
    commands, _ = model.slot(0x2)
    assert [(c.buffer, c.partition, c.limit) for c in commands] == [(7, 1, 20)]


def test_bookings_refunded():
    settings = [PartitionSettings(0xF, 1, 5, 20)]
    model = SlotMatcher(settings)
    model.add_ready(0, 0, 0, 0, 8)
    model.add_ready(1, 1, 0, 1, 9)
    model.deficit = [20 * QUANTUM]
    commands, _ = model.slot(0x3)
    assert model.booking == [max_cost(20) + max_cost(0)]
    model.usage(commands[0].engine, 0, 20, 1000)
    model.usage(commands[1].engine, 0, 0, 40)
    assert model.booking == [0]
    assert model.deficit == [20 * QUANTUM - 1040]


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


def test_one_long_decode_per_slot():
    # Four long decodes wait, and the smallest credit sends the oldest one only
    settings = [PartitionSettings(0xF, 1, 8, 63), PartitionSettings(0x8, 1, 8, 20)]
    model = SlotMatcher(settings)
    model.deficit = [1, 0]
    for n in range(4):
        model.add_ready(n, n, 0, n, 8)
    commands, events = model.slot(0xF, in_flight=0x2)
    assert [c.buffer for c in commands] == [0]
    assert sorted(events.second_long) == [1, 2, 3]

    # The booking takes the credit away until the decode is charged
    commands, events = model.slot(0xE, in_flight=0x2)
    assert commands == [] and events.second_long == []
    assert not model.usage(0, 0, 63, max_cost(63))
    model.slot(0, in_flight=0x3)
    assert model.deficit[0] == 1 - max_cost(63)
    assert model.deficit[0] > DEFICIT_MIN


def test_lone_partition_takes_long_decodes_free():
    # Alone, partition 0 fills every engine with long decodes, one per slot
    settings = [PartitionSettings(0x3, 4, 8, 60), PartitionSettings(0xC, 1, 8, 20)]
    model = SlotMatcher(settings)
    model.deficit = [-5000, 0]
    for n in range(3):
        model.add_ready(n, n, 0, n, 8)
    granted = []
    for free in (0x3, 0x2, 0x0):
        commands, events = model.slot(free, in_flight=0x3)
        granted += [(c.buffer, c.engine) for c in commands]
        assert events.lone_long == [0] * len(commands)
    assert granted == [(0, 0), (1, 1)]
    assert model.rank(0) == -5000 - 2 * max_cost(60)

    # Free decodes leave the debt as it was
    model.usage(0, 0, 60, 18_280)
    model.usage(1, 0, 60, 18_280)
    model.slot(0, in_flight=0x3)
    assert model.deficit[0] == -5000

    # Partition 1 on the same engines makes the last long decode wait for credit
    settings[1].engine_mask = 0xF
    commands, events = model.slot(0x3, in_flight=0x3)
    assert commands == [] and events.held_back == [2]


def test_heavy_partition_returns_after_cap():
    # Partition 2 (weight 15) stays in flight without a buffer while partition 1 (weight 1)
    # takes every engine, then both keep a buffer ready on every channel
    decode = 4 * 304 + 40
    settings = [PartitionSettings(0xF, 1, 20, 60) for _ in range(8)]
    settings[2] = PartitionSettings(0xF, 15, 20, 60)
    model = SlotMatcher(settings)
    queues = [[] for _ in range(NUM_ENGINES)]
    loading = [0] * NUM_ENGINES
    ends = [None] * NUM_ENGINES
    served = [0, 0]
    buffer = 0
    for slot in range(200_000 // 12):
        cycle = 12 * slot
        for e in range(NUM_ENGINES):
            if ends[e] is not None and ends[e] <= cycle:
                p, limit = queues[e].pop(0)
                model.usage(e, p, limit, decode)
                ends[e] = None
            if ends[e] is None and queues[e] and loading[e] <= cycle:
                ends[e] = cycle + decode
                if cycle >= 100_000:
                    served[queues[e][0][0] - 1] += decode
        for p in ([1] if cycle < 48_000 else [1, 2]):
            have = {b.channel for b in model.ready if b.partition == p}
            for c in set(range(NUM_CHANNELS)) - have:
                model.add_ready(buffer, c, p, 0, 0)
                buffer += 1
        free = sum(1 << e for e in range(NUM_ENGINES)
                   if len(queues[e]) < 2 and loading[e] <= cycle)
        commands, _ = model.slot(free, in_flight=0x6)
        for c in commands:
            queues[c.engine].append((c.partition, c.limit))
            loading[c.engine] = cycle + 12 + 160
        assert model.deficit[1] > DEFICIT_MIN

    # Partition 1 is owed 288 of every 4,128 engine cycles
    share = served[0] / (sum(served) * 288 / 4128)
    print(f"partition 1 after the return: {100 * share:.1f}% of its share")
    assert share >= 0.95
