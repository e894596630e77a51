# Vector-driven system model checks

import json

import write_top_vectors as writer
from pgh_model.ladder import LadderSettings
from pgh_model.matcher import STEP_RAW, STEP_SOFT
from isolation_vectors import (
    COMMAND_DELAY,
    FIRST_BEAT_DELAY,
    FIRST_COLUMN_DELAY,
    LOAD_COLUMNS,
    START_DELAY,
    VERDICT_DELAY,
    NUM_PARTITIONS,
    SENSE_CYCLES,
    SPAN,
    STATE_COLUMNS,
    TRANSFER_BEATS,
    WARMUP,
    WINDOW_STEP,
    VectorDescriptor,
    VectorPartition,
    Vectors,
    VectorSystem,
    decode_reads,
    ladder_partition,
    read_vectors,
)

WEIGHTS = [4, 1, 2, 4, 8, 1, 2, 4]
RESERVES = [2, 1, 1, 2, 4, 1, 1, 2]
PART_FIELDS = 30


def register_words(p, weight=1, quota=2, reserve=1, contexts=16, hard=20, soft=20):
    partition = writer.Partition(index=p, region_base=16 * p, region_size=contexts,
                                 weight=weight, quota=quota, reserve=reserve, ring_log2=4,
                                 settings=writer.standard_settings(hard_limit=hard,
                                                                   soft_limit=soft))
    return partition.registers()


def synthetic_vectors(count=40, soft_every=0):
    """Every partition on every channel, hard reads of 1,200 table words, some soft ones."""
    partitions, descriptors = {}, {}
    for p in range(NUM_PARTITIONS):
        partitions[p] = VectorPartition(p, register_words(
            p, WEIGHTS[p], RESERVES[p] + 1, RESERVES[p], 4 if p == 0 else 16,
            8 if p == 0 else 20, 60 if p == 0 else 20))
        items = []
        for k in range(count):
            d = VectorDescriptor(p, k, (k + p) % 8, 0, k, 0, 0, 0, 0)
            if soft_every and p == 0 and k % soft_every == 0:
                d.reads = [(0, 0, 2432, 2463), (STEP_SOFT, 1, 18240, 18271),
                           (STEP_RAW, 0, 0, 68)]
            else:
                d.reads = [(0, 0, 1200, 1231)]
            items.append(d)
        descriptors[p] = items
    return Vectors("isolation", partitions, descriptors, {}, {})


def traced_run(tmp_path, count, cycles):
    """Run the vector model on synthetic vectors with its event trace in tmp_path."""
    vectors = synthetic_vectors(count=count)
    system = VectorSystem(vectors)
    path = tmp_path / "model_isolation.trace"
    with path.open("w") as trace:
        system.trace = trace
        system.run(cycles)
    return vectors, system, path


def test_register_words_round_trip():
    words = register_words(3, weight=4, quota=3, reserve=2, contexts=16, hard=20, soft=60)
    partition = VectorPartition(3, words)
    assert (partition.weight, partition.quota, partition.reserve) == (4, 3, 2)
    assert (partition.mask, partition.contexts, partition.ring_entries) == (0xF, 16, 16)
    assert (partition.hard_limit, partition.soft_limit) == (20, 60)
    rebuilt = ladder_partition(writer, LadderSettings, partition)
    assert rebuilt.registers()[6:] == words[6:]


def test_vector_file_is_read(tmp_path):
    words = register_words(0, weight=4, quota=3, reserve=2, contexts=4, hard=8, soft=60)
    dword1 = 0x0001 | (5 << 16) | (3 << 20) | (7 << 24)
    dword2 = 17 | (9 << 16)
    path = tmp_path / "isolation.txt"
    path.write_text("\n".join([
        "scenario isolation 480000",
        "die 5 7 600 1400",
        "partition 0 " + " ".join(f"{w:08x}" for w in words),
        "page 5 7 17 9 3",
        "ffff",
        f"descriptor 0 0 01000000 {dword1:08x} {dword2:08x} 0",
        "expect 2 9 0 0 0 1",
        "sector none",
        "engine 0 20802",
        "end",
    ]) + "\n")
    vectors = read_vectors(path)
    print(f"read {path.name}: {vectors.descriptors[0][0]}")
    assert vectors.name == "isolation"
    assert vectors.dies == {(5, 7): (600, 1400)}
    d, = vectors.descriptors[0]
    assert (d.channel, d.die, d.block, d.page, d.codeword) == (5, 7, 17, 9, 3)
    assert (d.status, d.step, d.stored) == (2, 9, "ffff")
    assert vectors.engine_cycles == {0: 20802}

    # Reads kept beside the vectors are taken back without a decode
    cache = tmp_path / "isolation.reads.json"
    cache.write_text(json.dumps({"0": [[[0, 0, 2432, 2463], [8, 1, 18240, 18271], [9, 0, 0, 68]]]}))
    decode_reads(vectors, cache)
    assert d.reads == [(0, 0, 2432, 2463), (8, 1, 18240, 18271), (9, 0, 0, 68)]


def test_channel_and_buffer_timing():
    system = VectorSystem(synthetic_vectors(soft_every=1))
    issued, bound, final = [], [], []
    take = system.issue
    start = system.start_transfer

    # Follow every issue and transfer start
    def watch_issue(c, time):
        done = take(c, time)
        if done:
            issued.append((c, time, system.requests[c][-1]))
        return done

    def watch_start(c, end, order):
        before = list(system.transfers[c])
        done = start(c, end, order)
        if done and before[0][1] == 0:
            bound.append(before[0][0])
        if done and before[0][1] == len(before[0][0].due) - 1:
            final.append((c, before[0][0].final_beat))
        return done

    system.issue = watch_issue
    system.start_transfer = watch_start
    system.run(120_000)
    print(f"{len(issued)} reads issued, {len(bound)} bound")
    assert len(issued) > 250 and bound

    # Senses run one at a time from the issue, and a soft read binds at its center transfer
    for read in bound:
        assert read.due[0] >= read.issued + SENSE_CYCLES
        assert read.bound >= read.due[0]
        if read.soft and read.final_beat >= 0:
            assert read.due[1:] == [read.due[0] + SENSE_CYCLES, read.due[0] + 2 * SENSE_CYCLES]
            assert read.final_beat >= read.due[2] + FIRST_BEAT_DELAY
    assert any(read.soft for read in bound)

    # A channel takes a request only after the final first beat of every earlier one
    for c, time, read in issued:
        earlier = [r for c2, _, r in issued if c2 == c and r.issued < read.issued]
        assert len([r for r in earlier if r.final_beat < 0 or r.final_beat >= time]) == 0
        assert len([r for r in earlier
                    if r.final_beat + TRANSFER_BEATS > time]) < 2


def test_quota_and_pool_hold_in_vector_run():
    system = VectorSystem(synthetic_vectors())
    worst = [0] * NUM_PARTITIONS
    measure = system.measure

    def watch(ranks, backlog, granted):
        for p in range(NUM_PARTITIONS):
            worst[p] = max(worst[p], system.pool.claimed[p])
            assert system.pool.held[p] <= system.pool.claimed[p]
        assert system.pool.free >= 0
        measure(ranks, backlog, granted)

    system.measure = watch
    system.run(100_000)
    print(f"most reads claimed per partition {worst}")
    assert worst == [r + 1 for r in RESERVES]


def test_breakdown_lines_follow_the_format():
    system = VectorSystem(synthetic_vectors(count=200, soft_every=3))
    windows = 2
    system.run((WARMUP // WINDOW_STEP + windows + SPAN - 1) * WINDOW_STEP)
    lines = system.table(windows)
    parts = [line.split() for line in lines if line.startswith("part ")]
    channels = [line.split() for line in lines if line.startswith("chan ")]
    pools = [line.split() for line in lines if line.startswith("pool ")]
    print(f"{len(parts)} part, {len(channels)} chan and {len(pools)} pool lines")
    assert len(parts) == windows * NUM_PARTITIONS
    assert len(channels) == windows * 8 and len(pools) == windows
    assert all(len(fields) == PART_FIELDS for fields in parts)
    assert all(len(fields) == 16 for fields in channels)
    for fields in parts:
        received, fair, credit, starved = (int(fields[k]) for k in (7, 8, 11, 12))
        states = [int(v) for v in fields[13:13 + len(STATE_COLUMNS)]]
        assert fields[5] == "1"
        assert abs(float(fields[6]) - 100.0 * received / fair) < 0.1
        assert starved == sum(states) <= credit
    engine_cycles = sum(int(fields[7]) for fields in parts[:NUM_PARTITIONS])
    fair_cycles = sum(int(fields[8]) for fields in parts[:NUM_PARTITIONS])
    assert abs(engine_cycles - fair_cycles) < 1e-4 * engine_cycles


def test_contexts_retire_in_descriptor_order():
    # Partition 1 starts with a soft read, so its later hard reads finish first
    vectors = synthetic_vectors(count=40)
    vectors.descriptors[1][0].reads = [(0, 0, 2432, 2463), (STEP_SOFT, 1, 18240, 18271),
                                       (STEP_RAW, 0, 0, 68)]
    ordered = VectorSystem(vectors)
    order = []
    retire = ordered.retire

    def watch(p):
        before = ordered.retired[p]
        retire(p)
        if p == 1:
            order.extend(range(before, ordered.retired[p]))

    ordered.retire = watch
    ordered.run(60_000)
    loose = VectorSystem(synthetic_vectors(count=40), in_order=False)
    loose.vectors.descriptors[1][0].reads = vectors.descriptors[1][0].reads
    loose.run(60_000)
    print(f"partition 1 retired {ordered.retired[1]} in order, {loose.retired[1]} in any order")
    assert order == list(range(ordered.retired[1]))
    assert all(not c.finished for c in ordered.live[1][:1])
    assert loose.retired[1] > ordered.retired[1]


def test_decodes_take_the_engine_cycles_of_the_vectors():
    system = VectorSystem(synthetic_vectors(count=40, soft_every=2))
    started = [0] * NUM_PARTITIONS
    start = system.start_decode

    # Add up the engine cycles of every decode as it starts
    def watch(e, time):
        engine = system.engines[e]
        waiting = engine.decoding is None and engine.waiting
        if waiting:
            read = engine.waiting[0][0]
            started[read.context.partition] += read.cycles
        start(e, time)

    system.start_decode = watch
    system.run(80_000)
    busy = [sum(row.get("engine", [0] * NUM_PARTITIONS)[p] for row in system.busy.bins.values())
            for p in range(NUM_PARTITIONS)]
    print(f"engine cycles started {started}, counted {busy}")
    assert busy == started
    assert started[1] % 1231 == 0 and started[1] > 0
    assert started[0] % 2463 != 0


def test_trace_follows_the_issue_rule_and_retirement_time(tmp_path):
    from compare_traces import Trace, percentile
    from isolation_vectors import TRACED_RETIRE_CYCLES
    from pgh_model.matcher import DECISION_PERIOD

    # Trace a run and read it back as the comparison does
    vectors, _, path = traced_run(tmp_path, 120, 200_000)
    followed = Trace(path, "model", vectors)
    latencies = followed.retirement()
    phases, reads = followed.phases(4)
    print(f"{followed.round_robin} of {followed.takes} issues in round-robin order, retirement "
          f"median {percentile(latencies, 0.5)} over {len(latencies)}, partition 4 {reads} reads "
          f"{phases}")
    # Channels that take within one slot see each other's claims in channel order, not in
    # time order, so a few issues look out of turn
    assert followed.takes > 100 and followed.round_robin >= 0.98 * followed.takes
    assert latencies and all(TRACED_RETIRE_CYCLES <= v < TRACED_RETIRE_CYCLES + DECISION_PERIOD
                             for v in latencies)
    assert reads > 0 and all(value > 0 for value in phases.values())


def test_engine_load_follows_the_slot_and_the_input_half(tmp_path):
    from compare_traces import Trace

    # Trace a run and follow every read from its verdict to its decode start
    vectors, _, path = traced_run(tmp_path, 120, 150_000)
    followed = Trace(path, "model", vectors)
    reads = [r for r in followed.reads
             if all(name in r for name in ("verdict", "grant", "fill", "filled", "start"))]
    print(f"{len(reads)} of {len(followed.reads)} loads followed to their decode start")
    assert len(reads) > 400

    # A slot sees only verdicts of earlier cycles, and its commands leave at the next sample
    for read in reads:
        assert read["verdict"] < read["grant"]
        assert 0 <= read["load"] - read["grant"] - COMMAND_DELAY < 4
        assert read["fill"] - read["load"] == FIRST_COLUMN_DELAY
        assert read["filled"] - read["fill"] == LOAD_COLUMNS - 1
        assert read["start"] >= read["filled"] + START_DELAY

    # A waiting codeword starts the cycle after the usage report
    gaps = followed.engine_gaps()
    assert gaps and min(gaps) == START_DELAY
    assert sum(gap == START_DELAY for gap in gaps) > 0.9 * len(gaps)


def test_verdict_follows_the_last_beat(tmp_path):
    _, _, path = traced_run(tmp_path, 40, 60_000)

    # Pair every verdict with the bind of its buffer
    bound = {}
    spans = []
    for line in path.read_text().splitlines():
        fields = line.split()
        time, kind = int(fields[0]), fields[1]
        if kind not in ("bind", "verdict"):
            continue
        values = [int(v) for v in fields[2:]]
        if kind == "bind":
            bound[(values[0], values[1])] = time
        elif kind == "verdict":
            spans.append(time - bound[(values[2], values[0])])
    print(f"{len(spans)} verdicts, first beat to verdict {min(spans)} to {max(spans)} cycles")
    assert spans and set(spans) == {TRANSFER_BEATS + VERDICT_DELAY}


def test_ranks_are_traced_as_one_word(tmp_path):
    from compare_traces import read_trace
    from isolation_vectors import pack_ranks, unpack_ranks

    # Round-trip the extremes of the rank format
    ranks = [-82176, 6144, 0, -1, 1, (1 << 20) - 1, -(1 << 20), 300]
    assert unpack_ranks(pack_ranks(ranks)) == ranks

    # Every slot of a traced run logs the ranks that its matcher used
    _, system, path = traced_run(tmp_path, 20, 30_000)
    logged = [fields for _, kind, fields in read_trace(path) if kind == "ranks"]
    print(f"{len(logged)} slots traced, last ranks {logged[-1]}")
    assert len(logged) == 30_000 // 12
    assert logged[-1] == system.matcher.last_rank
    assert any(rank > 0 for fields in logged for rank in fields)
