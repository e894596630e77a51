# Limit scenarios of the top-level vectors

import numpy as np

import write_top_vectors as vectors
from pgh_model import bch, ladder
from pgh_model.ldpc import DecodeStatus, decode


def test_edge_patterns_are_corrected_at_their_positions():
    for positions in (vectors.BCH_EDGES, vectors.BCH_LAST_BEAT):
        error = np.zeros(bch.BITS, dtype=np.uint8)
        error[positions] = 1
        result = bch.decode(error)
        assert len(positions) == bch.T
        assert result.status == bch.BchStatus.CORRECTED and result.errors == positions


def test_nine_at_edges_fails():
    positions = vectors.nine_at_edges(np.random.default_rng(1))
    error = np.zeros(bch.BITS, dtype=np.uint8)
    error[positions] = 1
    assert len(positions) == bch.T + 1 and set(vectors.BCH_EDGES) < set(positions)
    assert bch.decode(error).status == bch.BchStatus.FAILED


def test_late_page_converges_in_the_extension_at_limit_63(code):
    partition = vectors.Partition(index=2, region_base=16, region_size=8,
                                  settings=vectors.standard_settings(hard_limit=63))
    die_map = {vectors.LATE_DIE: vectors.LATE}
    d = vectors.late_page(code, partition, die_map)
    stored = vectors.limit_page(code, d.data)
    record, _ = vectors.run_ladder(code, stored, d, partition, die_map)
    assert record["status"] == ladder.Status.OK and record["step"] == 0
    assert record["iterations"] == 63
    llr = np.where(vectors.die.hard_read(stored, 0, *(d.channel, d.die, d.block, d.page,
                                                      d.codeword), die_map=die_map) == 1, -4, 4)
    result = decode(code, llr, 63)
    assert result.status[0] == DecodeStatus.CONVERGED and result.layers[0] > 63 * 18


def test_every_descriptor_lists_its_reads(code, tmp_path):
    path = tmp_path / "ladderlimit.txt"
    vectors.build(vectors.ladder_limit(code, 1), code, path)
    lines = path.read_text().splitlines()
    count = sum(line.startswith("descriptor ") for line in lines[: lines.index("end")])
    reads = [line.split() for line in lines[lines.index("end"):] if line.startswith("reads ")]
    assert [int(words[1]) for words in reads] == list(range(count))
    for words in reads:
        assert len(words) == 3 + 2 * int(words[2])

    # The dead page at the largest address reads step 0, seven retries and the raw step
    top = reads[2]
    assert int(top[2]) == 9 and top[-2:] == ["0", "0"]
    assert all(kind == "0" for kind in top[3::2])


def test_refresh_full_asks_for_more_blocks_than_the_queue_holds(code, tmp_path):
    path = tmp_path / "refreshfull.txt"
    vectors.build(vectors.refresh_full(1), code, path)
    lines = path.read_text().splitlines()
    blocks = [line.split() for line in lines if line.startswith("hostrefresh ")]
    assert len(blocks) == vectors.REFRESH_FULL_READS > 16
    assert len({tuple(words[1:5]) for words in blocks}) == len(blocks)
