# Decoder checks

from types import SimpleNamespace

import numpy as np
import pytest

from pgh_model.code import CIRCULANT, INFO_BITS, INFO_COLUMNS, NUM_COLUMNS, NUM_LAYERS
from pgh_model.channel import hard_read, random_codewords
from pgh_model.code import TableWord
from pgh_model.ldpc import DecodeStatus, check_update, decode, engine_cycles, max_cost, stall_cycles
import write_ldpc_vectors as vectors


def saturate(value, limit):
    return max(-limit, min(limit, value))


def reference_decode(code, llr, limit):
    """Edge-by-edge layered decode written straight from the fixed-point rules."""
    app = [int(value) for value in llr]
    messages = {}
    clean = layers = 0
    while True:
        for layer in range(NUM_LAYERS):
            columns = code.layer_columns[layer]
            shifts = code.layer_shifts[layer]
            layer_clean = True
            for check in range(CIRCULANT):
                bits = [c * CIRCULANT + (check + s) % CIRCULANT for c, s in zip(columns, shifts)]
                q = [saturate(app[v] - messages.get((layer, e, check), 0), 31) for e, v in enumerate(bits)]
                magnitudes = [abs(value) for value in q]
                first = min(magnitudes)
                index = magnitudes.index(first)
                second = min(magnitudes[:index] + magnitudes[index + 1 :])
                parity_sign = sum(value < 0 for value in q) % 2
                parity = 0
                for e, v in enumerate(bits):
                    magnitude = max((second if e == index else first) - 1, 0)
                    message = -magnitude if parity_sign ^ (q[e] < 0) else magnitude
                    messages[(layer, e, check)] = message
                    updated = saturate(q[e] + message, 127)
                    layer_clean &= (updated < 0) == (app[v] < 0)
                    parity ^= updated < 0
                    app[v] = updated
                layer_clean &= parity == 0

            layers += 1
            clean = clean + 1 if layer_clean else 0
            if clean == 18:
                return DecodeStatus.CONVERGED, layers, np.array(app) < 0
            if layers >= 18 * limit and clean == 0:
                return DecodeStatus.FAILED, layers, np.array(app) < 0


def test_hand_checked_layer():
    # Two checks of four edges each, second iteration messages in r_old
    read = np.array([[9, -60], [-4, 45], [20, -2], [6, 1]])
    r_old = np.array([[2, 5], [-1, -10], [0, 0], [-3, 0]])
    q, r_new, app = check_update(read, r_old)

    # Check 0: Q = 7 -3 20 9, m1 3 at edge 1, m2 7, odd sign parity
    # Check 1: Q saturates to -31 31, m1 1 at edge 3, m2 2, even sign parity
    assert q.tolist() == [[7, -31], [-3, 31], [20, -2], [9, 1]]
    assert r_new.tolist() == [[-2, 0], [6, 0], [-2, 0], [-2, 1]]
    assert app.tolist() == [[5, -31], [3, 31], [18, -2], [7, 2]]


def test_error_free_codeword(code):
    rng = np.random.default_rng(3)
    llr = hard_read(random_codewords(code, rng, 1), 0.0, rng)
    result = decode(code, llr, 1)
    assert result.status[0] == DecodeStatus.CONVERGED
    assert (result.layers[0], result.iterations[0], result.corrected[0]) == (18, 1, 0)


def test_corrects_a_few_errors(code):
    rng = np.random.default_rng(5)
    codewords = random_codewords(code, rng, 4)
    llr = np.where(codewords == 1, -4, 4)
    flips = [rng.choice(INFO_BITS, size=5 + 4 * row, replace=False) for row in range(4)]
    for row, positions in enumerate(flips):
        llr[row, positions] *= -1
    result = decode(code, llr, 20)
    print(f"iterations {result.iterations.tolist()}, corrected {result.corrected.tolist()}")
    assert np.all(result.status == DecodeStatus.CONVERGED)
    assert np.array_equal(result.hard, codewords)
    assert result.corrected.tolist() == [len(positions) for positions in flips]


@pytest.mark.parametrize("source", ["failing", "extension"])
def test_matches_edge_reference(code, source):
    if source == "failing":
        rng = np.random.default_rng(17)
        limit, llr = 2, hard_read(random_codewords(code, rng, 1), 0.004, rng)[0]
    else:
        limit, llr = extension_case(code, vectors.EXTENSION_SEEDS[0])
    result = decode(code, llr, limit)
    status, layers, hard = reference_decode(code, llr, limit)
    print(f"status {status.name}, layers {layers}")
    assert result.status[0] == status
    assert result.layers[0] == layers
    assert np.array_equal(result.hard[0].astype(bool), hard)


def test_batch_matches_single_decodes(code):
    rng = np.random.default_rng(23)
    llr = hard_read(random_codewords(code, rng, 6), 0.006, rng)
    limits = np.array([1, 2, 4, 8, 20, 3])
    batch = decode(code, llr, limits)
    for row in range(len(llr)):
        single = decode(code, llr[row], limits[row])
        assert single.status[0] == batch.status[row]
        assert single.layers[0] == batch.layers[row]
        assert np.array_equal(single.hard[0], batch.hard[row])


def test_raw_job(code):
    rng = np.random.default_rng(29)
    llr = hard_read(random_codewords(code, rng, 2), 0.005, rng)
    result = decode(code, llr, [0, 20], raw=np.array([True, False]))
    assert result.status[0] == DecodeStatus.RAW
    assert (result.layers[0], result.iterations[0], result.corrected[0]) == (0, 0, 0)
    assert np.array_equal(result.hard[0], (llr[0] < 0).astype(np.uint8))
    assert result.status[1] == DecodeStatus.CONVERGED


def extension_case(code, entry):
    limit, error_rate, seed = entry
    case = vectors.Case("hard", error_rate, limit, 0, seed, True)
    return limit, vectors.channel_llr(code, case)


@pytest.mark.parametrize("entry", vectors.EXTENSION_SEEDS)
def test_extension_converges(code, entry):
    limit, llr = extension_case(code, entry)
    trace = []
    result = decode(code, llr, limit, trace=trace)
    at_limit = int(result.clean_at_limit[0])
    print(f"limit {limit}: clean {at_limit} at the limit, {result.layers[0]} layers")
    assert 1 <= at_limit <= 17
    assert trace[18 * limit - 1][0] == at_limit
    assert result.status[0] == DecodeStatus.CONVERGED
    assert result.layers[0] == 18 * limit + 18 - at_limit
    assert result.iterations[0] == limit + 1
    assert result.extended[0]

    # Without the extension the decode would stop failed at the limit
    assert trace[18 * limit - 1][0] < 18


@pytest.mark.parametrize("entry", vectors.EXTENSION_FAIL_SEEDS)
def test_extension_fails_on_unclean_layer(code, entry):
    limit, llr = extension_case(code, entry)
    trace = []
    result = decode(code, llr, limit, trace=trace)
    assert result.clean_at_limit[0] >= 1
    assert result.status[0] == DecodeStatus.FAILED
    assert 18 * limit < result.layers[0] < 18 * limit + 18
    assert trace[-1][0] == 0
    assert result.corrected[0] == 0


def test_case_file_round_trip(code, tmp_path):
    cases = [c for c in vectors.case_list() if c.kind == "raw"][:1]
    cases += [vectors.case_list()[0], vectors.Case("hard", 0.03, 1, 0, 5, False)]
    llr = np.stack([vectors.channel_llr(code, case) for case in cases])
    result = decode(code, llr, [c.limit for c in cases], np.array([c.raw for c in cases], dtype=bool))
    path = tmp_path / "cases.txt"
    vectors.write_cases(path, cases, llr, result)

    # Parse every line back into LLRs and hard decisions
    lines = iter(path.read_text().splitlines())
    for index in range(len(cases)):
        header = next(lines).split()
        assert header[:3] == ["case", str(index), str(cases[index].limit)]
        assert int(header[4]) == result.status[index]
        parsed = np.zeros(NUM_COLUMNS * CIRCULANT, dtype=np.int64)
        for column in range(NUM_COLUMNS):
            word, number, digits = next(lines).split()
            assert (word, int(number), len(digits)) == ("llr", column, 128)
            value = int(digits, 16)
            for lane in range(CIRCULANT):
                nibble = (value >> (4 * lane)) & 0xF
                parsed[column * CIRCULANT + lane] = nibble - 16 if nibble & 8 else nibble
        assert np.array_equal(parsed, llr[index])
        if result.status[index] != DecodeStatus.FAILED:
            for column in range(INFO_COLUMNS):
                word, number, digits = next(lines).split()
                assert (word, int(number), len(digits)) == ("hard", column, 32)
                value = int(digits, 16)
                bits = [(value >> lane) & 1 for lane in range(CIRCULANT)]
                assert bits == result.hard[index, column * CIRCULANT : (column + 1) * CIRCULANT].tolist()
        assert next(lines) == "end"
    assert next(lines, None) is None


def test_max_cost():
    assert max_cost(0) == 384
    assert max_cost(20) == 6784


def small_table(layers):
    """A table of the given layers, each a list of (even column, odd column) pairs."""
    words = []
    for pairs in layers:
        for position, (even, odd) in enumerate(pairs):
            words.append(TableWord(int(position == len(pairs) - 1), even, 0, odd, 0))
    return SimpleNamespace(words=words, layer_word_counts=[len(pairs) for pairs in layers])


def test_engine_cycles_of_the_committed_table(code):
    # Two fetch cycles, 25 cycles to the last layer's result, three to drain and one to report
    overhead = 2 + 25 + 3 + 1
    counts = code.layer_word_counts
    assert stall_cycles(code) == [0, 0, 0]
    for layers in range(1, 4 * NUM_LAYERS + 1):
        full, rest = divmod(layers, NUM_LAYERS)
        words = full * sum(counts) + sum(counts[:rest])
        assert engine_cycles(code, layers) == words + overhead, f"{layers} layers"
    assert engine_cycles(code, NUM_LAYERS) == 335
    assert engine_cycles(code, 20 * NUM_LAYERS) == 6111


def test_engine_cycles_of_a_raw_job(code):
    assert engine_cycles(code, 0, raw=True) == 65 + 2 + 1
    assert engine_cycles(code, 90, raw=True) == 68


def test_engine_cycles_count_stalls():
    # Layer 1 reads columns 0 and 1 first, which layer 0 writes back 11 cycles after its
    # last read in cycle 11, so the read stream stalls for 10 cycles
    first = [(2 * k, 2 * k + 1) for k in range(9)]
    second = [(2 * k, 2 * k + 1) for k in range(9)]
    table = small_table([first, second])
    assert stall_cycles(table, latency=10, iterations=1) == [10]
    assert engine_cycles(table, 1) == 2 + 9 + (9 + 8) + 3 + 1
    assert engine_cycles(table, 2) == 2 + 18 + 10 + (9 + 8) + 3 + 1


def test_engine_cycles_wait_for_the_write_phase():
    # A layer of 9 words after one of 10 has its result one cycle late, behind the write
    # phase of the longer layer
    longer = [(2 * k, 2 * k + 1) for k in range(10)]
    shorter = [(2 * k, 2 * k + 1) for k in range(10, 19)]
    table = small_table([longer, shorter])
    assert stall_cycles(table, latency=10, iterations=1) == [0]
    assert engine_cycles(table, 1) == 2 + 10 + (10 + 8) + 3 + 1
    assert engine_cycles(table, 2) == 2 + 19 + (9 + 8) + 1 + 3 + 1


def test_engine_cycles_refuse_an_empty_decode(code):
    with pytest.raises(ValueError):
        engine_cycles(code, 0)
