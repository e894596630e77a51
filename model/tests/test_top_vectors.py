# Channel fault scenario of the top-level vectors

from dataclasses import replace

import numpy as np
import pytest

import write_top_vectors as vectors
from pgh_model import ladder
from pgh_model.ladder import Status


@pytest.fixture(scope="module")
def chanfault_lines(code, tmp_path_factory):
    path = tmp_path_factory.mktemp("vectors") / "chanfault.txt"
    vectors.build(vectors.channel_faults(1), code, path)
    lines = path.read_text().splitlines()
    return lines[: lines.index("end")]


def descriptor_blocks(lines):
    """Descriptor lines, each with the chanfail lines that follow it."""
    blocks = []
    for line in lines:
        words = line.split()
        if words[0] == "descriptor":
            blocks.append((words, []))
        elif words[0] == "chanfail":
            blocks[-1][1].append([int(w) for w in words[1:]])
    return blocks


def test_plan_puts_one_partition_on_each_channel():
    scenario = vectors.channel_faults(1)
    assert len(scenario.descriptors) == 8 * vectors.CHANFAULT_READS
    for d in scenario.descriptors:
        assert d.partition == d.channel
    faults = {(d.channel, d.fault) for d in scenario.descriptors if d.fault != vectors.FAULT_NONE}
    assert faults == {
        (0, vectors.FAULT_NO_LAST), (1, vectors.FAULT_STOP_RESUME), (2, vectors.FAULT_SILENT),
        (2, vectors.FAULT_STOP), (3, vectors.FAULT_EXTRA_LAST), (4, vectors.FAULT_STALE_TAG),
        (5, vectors.FAULT_SHORT), (6, vectors.FAULT_WRONG_TAG),
    }
    assert scenario.strays == [vectors.CHANFAULT_STRAY]
    assert scenario.fault_records


def test_stale_tag_leaves_the_read_alone(code):
    partition = vectors.even_partitions(1)[0]
    d = vectors.Descriptor(0, 0, 0, 17, 3, 2)
    stored = np.ones(vectors.CODE_BITS, dtype=np.uint8)
    clean, _ = vectors.run_ladder(code, stored, d, partition, vectors.die.DEFAULT_MAP)
    stale, _ = vectors.run_ladder(code, stored, replace(d, fault=vectors.FAULT_STALE_TAG),
                                  partition, vectors.die.DEFAULT_MAP)
    assert stale == clean
    for kind in vectors.FAILING_FAULTS:
        failed, sector = vectors.run_ladder(code, stored, replace(d, fault=kind), partition,
                                            vectors.die.DEFAULT_MAP)
        assert failed == dict(status=Status.CHANNEL_ERROR, step=0) and sector is None


def test_every_descriptor_has_a_record_per_read(chanfault_lines):
    blocks = descriptor_blocks(chanfault_lines)
    assert len(blocks) == 8 * vectors.CHANFAULT_READS
    for words, records in blocks:
        assert records, f"descriptor {words[1:3]} has no chanfail line"
        assert [r[0] for r in records] == list(range(len(records)))
        for read, status, step, iterations, ldpc, bch, refresh in records:
            assert status == int(Status.CHANNEL_ERROR)
            assert (iterations, ldpc, bch, refresh) == (0, 0, 0, 0)
        steps = [r[2] for r in records]
        assert steps == sorted(steps) and steps[0] == ladder.STEP_HARD


def test_soft_fault_reads_come_from_the_clean_run(chanfault_lines):
    # The soft sense whose low transfer is cut reaches the soft step through every retry
    blocks = descriptor_blocks(chanfault_lines)
    faulted = [b for b in blocks if int(b[0][1]) == vectors.CHANFAULT_SOFT_CHANNEL
               and int(b[0][2]) == 1]
    assert len(faulted) == 1
    steps = [r[2] for r in faulted[0][1]]
    settings = vectors.standard_settings()
    assert steps == list(range(settings.retry_count + 1)) + [ladder.STEP_SOFT]


def test_fault_and_stray_lines(chanfault_lines):
    kinds = sorted(int(line.split()[6]) for line in chanfault_lines
                   if line.split()[0] == "fault")
    assert kinds == sorted([vectors.FAULT_NO_LAST, vectors.FAULT_STOP_RESUME,
                            vectors.FAULT_SILENT, vectors.FAULT_STOP, vectors.FAULT_EXTRA_LAST,
                            vectors.FAULT_STALE_TAG, vectors.FAULT_WRONG_TAG])
    soft = [line.split() for line in chanfault_lines if line.split()[0] == "softfault"]
    assert [(int(s[1]), int(s[6]), int(s[7])) for s in soft] == [(5, vectors.FAULT_SHORT, 1)]
    strays = [line for line in chanfault_lines if line.startswith("stray ")]
    assert strays == ["stray %d %d %d %d" % vectors.CHANFAULT_STRAY]


def test_other_scenarios_write_no_fault_records(code, tmp_path):
    path = tmp_path / "smoke.txt"
    vectors.build(vectors.smoke(1), code, path)
    assert not any(line.startswith(("chanfail", "stray ")) for line in path.read_text().splitlines())


def test_erased_gives_every_read_a_fault_record(code, tmp_path):
    # Its short and long transfers are framing faults that can end a neighbouring read
    path = tmp_path / "erased.txt"
    vectors.build(vectors.erased_and_errors(1), code, path)
    lines = path.read_text().splitlines()
    blocks = descriptor_blocks(lines[: lines.index("end")])
    assert len(blocks) == 28
    for words, records in blocks:
        assert records and [r[0] for r in records] == list(range(len(records)))
        assert all(r[1] == int(Status.CHANNEL_ERROR) for r in records)


def test_merge_error_gives_way_to_a_channel_fault(code, tmp_path):
    # Both merge-plane reads end at the soft sense, and each keeps a record for every read
    path = tmp_path / "chanmemerr.txt"
    vectors.build(vectors.channel_memory_error(1), code, path)
    lines = path.read_text().splitlines()
    blocks = descriptor_blocks(lines[: lines.index("end")])
    expects = [line.split() for line in lines if line.startswith("expect ")]
    outcomes = [(int(e[1]), int(e[2])) for e in expects]
    assert outcomes[1] == (int(Status.MEMORY_ERROR), ladder.STEP_SOFT)
    assert outcomes[3] == (int(Status.CHANNEL_ERROR), ladder.STEP_SOFT)
    for index in (0, 2, 4):
        assert outcomes[index] == (int(Status.OK), ladder.STEP_SOFT)
    for words, records in blocks:
        assert [r[2] for r in records] == [ladder.STEP_HARD, ladder.STEP_SOFT]
    sectors = [line.split()[1] for line in lines if line.startswith("sector ")]
    assert sectors[1] == "none" and sectors[3] == "none"
