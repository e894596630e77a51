# Code construction and encoder checks

import subprocess
import sys

import numpy as np
import scipy.sparse

from conftest import MODEL, TABLE
from pgh_model.code import (
    CHECKS,
    CIRCULANT,
    CODE_BITS,
    INFO_BITS,
    NUM_COLUMNS,
    NUM_LAYERS,
    TABLE_HEADER,
    read_table,
)
from pgh_model.ldpc import stall_cycles


def sparse_h(code):
    rows, columns = [], []
    checks = np.arange(CIRCULANT)
    for layer in range(NUM_LAYERS):
        for column in range(NUM_COLUMNS):
            shift = code.base[layer, column]
            if shift >= 0:
                rows.append(layer * CIRCULANT + checks)
                columns.append(column * CIRCULANT + (checks + shift) % CIRCULANT)
    rows = np.concatenate(rows)
    columns = np.concatenate(columns)
    data = np.ones(rows.size, dtype=np.int64)
    return scipy.sparse.csr_matrix((data, (rows, columns)), shape=(CHECKS, CODE_BITS))


def test_table_file_format():
    lines = TABLE.read_text().splitlines()
    assert lines[0] == TABLE_HEADER
    assert len(lines) == 305
    for line in lines[1:]:
        assert len(line) == 8
        assert int(line, 16) < 1 << 31
    assert len(read_table(TABLE)) == 304


def test_weights(code):
    assert np.all(code.column_weights() == 4)
    weights = code.layer_weights()
    assert sorted(weights.tolist()) == [32] * 2 + [33] * 16
    for weight, words in zip(weights, code.layer_word_counts):
        assert words == (weight + 1) // 2


def test_banks(code):
    assert code.bank_violations() == 0
    for word in code.words:
        assert word.column_even == 0xFF or word.column_odd == 0xFF or (
            word.column_even % 2 == 0 and word.column_odd % 2 == 1
        )


def test_girth_and_spacing(code):
    assert code.four_cycles() == 0
    assert code.layer_spacing() >= 2


def test_four_cycle_check_can_fail(code):
    words = list(code.words)
    broken = type(code)(words)
    shared = np.flatnonzero((broken.base[0] >= 0) & (broken.base[3] >= 0))
    first, second = shared[:2]
    difference = (broken.base[0, first] - broken.base[3, first]) % CIRCULANT
    broken.base[0, second] = (broken.base[3, second] + difference) % CIRCULANT
    assert broken.four_cycles() > 0


def test_parity_rank_and_free_bit(code):
    assert code.parity_rank() == CHECKS - 1
    assert code.free_bits == [CODE_BITS - 1]


def test_encoder_zero_syndrome(code):
    rng = np.random.default_rng(11)
    info = rng.integers(0, 2, (24, INFO_BITS), dtype=np.uint8)
    codewords = code.encode(info)
    assert np.array_equal(codewords[:, :INFO_BITS], info)
    assert np.all(codewords[:, code.free_bits] == 0)
    syndrome = (sparse_h(code) @ codewords.T.astype(np.int64)) % 2
    print(f"checked {len(codewords)} codewords against a sparse H")
    assert not syndrome.any()
    assert not code.syndrome(codewords).any()


def test_stall_counter_by_hand():
    class Table:
        pass

    table = Table()
    word = type(read_table(TABLE)[0])
    table.words = [word(1, 0, 0, 1, 0), word(1, 2, 0, 3, 0), word(1, 0, 0, 5, 0)]
    table.layer_word_counts = [1, 1, 1]

    # Column 0 is written at cycle 0 + 10 + 0, so the third read waits until cycle 11
    assert stall_cycles(table, latency=10, iterations=1) == [9]


def test_stalls_at_writeback_latency(code):
    stalls = stall_cycles(code, latency=10)
    print(f"stalls per iteration at latency 10: {stalls}")
    assert stalls[-1] == 0
    assert stall_cycles(code, latency=40)[-1] > 0


def test_table_is_reproducible(tmp_path):
    output = tmp_path / "table.hex"
    subprocess.run(
        [sys.executable, str(MODEL / "construct_code.py"), "--output", str(output)],
        check=True,
        capture_output=True,
    )
    assert output.read_text() == TABLE.read_text()
