# Layered offset min-sum decoder

from dataclasses import dataclass
from enum import IntEnum

import numpy as np

from .code import CIRCULANT, EMPTY_COLUMN, INFO_BITS, INFO_COLUMNS, NUM_LAYERS

MESSAGE_MAX = 31
APP_MAX = 127
MIN_SUM_OFFSET = 1
CLEAN_LAYERS_TO_STOP = NUM_LAYERS
MAX_EXTENSION = CLEAN_LAYERS_TO_STOP - 1
WRITEBACK_LATENCY = 10
COST_PER_ITERATION = 320
COST_FILL = 64

# Engine cycles of one decode, as ENGINE_CYCLES counts them
FETCH_CYCLES = 2
RESULT_CYCLES = 8
DRAIN_CYCLES = 3
REPORT_CYCLES = 1
RAW_PAIRS = INFO_COLUMNS // 2
RAW_DRAIN_CYCLES = 2


class DecodeStatus(IntEnum):
    CONVERGED = 0
    FAILED = 1
    RAW = 2


@dataclass
class DecodeResult:
    status: np.ndarray
    layers: np.ndarray
    iterations: np.ndarray
    corrected: np.ndarray
    hard: np.ndarray
    clean_at_limit: np.ndarray
    extended: np.ndarray


def max_cost(limit):
    return (limit + 1) * COST_PER_ITERATION + COST_FILL


def check_update(read, r_old):
    """One layer of offset min-sum on edge values shaped (..., edges, checks).

    Returns Q, R_new and the updated APP values of the edges.
    """
    q = np.clip(read.astype(np.int16) - r_old, -MESSAGE_MAX, MESSAGE_MAX)
    magnitude = np.abs(q)
    negative = q < 0

    # Find both minima and the parity of the signs
    minimum_index = np.argmin(magnitude, axis=-2)
    minimum = np.take_along_axis(magnitude, minimum_index[..., None, :], axis=-2)
    edge = np.arange(magnitude.shape[-2])[:, None]
    is_minimum = edge == minimum_index[..., None, :]
    second = np.where(is_minimum, MESSAGE_MAX + 1, magnitude).min(axis=-2, keepdims=True)
    parity = np.bitwise_xor.reduce(negative, axis=-2, keepdims=True)

    # Build new messages and APP values
    chosen = np.where(is_minimum, second, minimum)
    chosen = np.maximum(chosen - MIN_SUM_OFFSET, 0)
    r_new = np.where(parity ^ negative, -chosen, chosen).astype(np.int16)
    app = np.clip(q + r_new, -APP_MAX, APP_MAX)
    return q, r_new, app


def decode(code, llr, limits, raw=None, trace=None):
    """Decode a batch of channel LLR rows (values -8..7) as the engine does.

    limits gives the iteration limit per row and raw marks rows that skip the
    decode. When trace is a list, every layer appends the clean count of all
    rows (-1 once a row has stopped).
    """
    llr = np.atleast_2d(np.asarray(llr, dtype=np.int16))
    count = llr.shape[0]
    limits = np.broadcast_to(np.asarray(limits, dtype=np.int64), (count,)).copy()
    raw = np.zeros(count, dtype=bool) if raw is None else raw
    raw = np.broadcast_to(np.asarray(raw, dtype=bool), (count,)).copy()
    channel_hard = (llr < 0).astype(np.uint8)

    status = np.full(count, DecodeStatus.RAW, dtype=np.int64)
    layers_done = np.zeros(count, dtype=np.int64)
    clean_at_limit = np.zeros(count, dtype=np.int64)
    hard = channel_hard.copy()

    # Start every decode from the channel values with zero messages
    active = np.flatnonzero(~raw)
    app = llr[active].copy()
    messages = [
        np.zeros((active.size, len(edges), CIRCULANT), dtype=np.int16)
        for edges in code.edge_bits
    ]
    clean = np.zeros(active.size, dtype=np.int64)
    stop_layer = NUM_LAYERS * limits[active]
    layers = 0

    while active.size:
        for layer, edges in enumerate(code.edge_bits):
            read = app[:, edges]
            _, r_new, updated = check_update(read, messages[layer])
            messages[layer] = r_new
            app[:, edges] = updated

            # Check the layer and count consecutive clean layers
            new_sign = updated < 0
            satisfied = ~np.bitwise_xor.reduce(new_sign, axis=1).any(axis=1)
            steady = (new_sign == (read < 0)).all(axis=(1, 2))
            clean = np.where(satisfied & steady, clean + 1, 0)
            layers += 1
            at_limit = stop_layer == layers
            clean_at_limit[active[at_limit]] = clean[at_limit]
            if trace is not None:
                snapshot = np.full(count, -1, dtype=np.int64)
                snapshot[active] = clean
                trace.append(snapshot)

            # Retire rows that converged or failed
            converged = clean == CLEAN_LAYERS_TO_STOP
            failed = ~converged & (layers >= stop_layer) & (clean == 0)
            finished = converged | failed
            if finished.any():
                rows = active[finished]
                status[rows] = np.where(converged[finished], DecodeStatus.CONVERGED, DecodeStatus.FAILED)
                layers_done[rows] = layers
                hard[rows] = (app[finished] < 0).astype(np.uint8)
                keep = ~finished
                active = active[keep]
                app = app[keep]
                messages = [message[keep] for message in messages]
                clean = clean[keep]
                stop_layer = stop_layer[keep]
                if not active.size:
                    break

    # Count information bits flipped by converged decodes
    # The reported count saturates at the largest 6-bit value, which a limit-63 decode
    # reaches when it converges in the extension layers.
    iterations = np.minimum(-(-layers_done // NUM_LAYERS), 63)
    flipped = (hard[:, :INFO_BITS] != channel_hard[:, :INFO_BITS]).sum(axis=1)
    corrected = np.where(status == DecodeStatus.CONVERGED, flipped, 0)
    extended = (status != DecodeStatus.RAW) & (layers_done > NUM_LAYERS * limits)
    return DecodeResult(status, layers_done, iterations, corrected, hard, clean_at_limit, extended)


def stall_cycles(code, latency=WRITEBACK_LATENCY, iterations=3):
    """Read-stream stalls of every iteration for one decode of the table.

    Word k of a layer is written back latency + k cycles after the read of the
    layer's last word, and a column can be read again from the next cycle.
    """
    ready = np.zeros(256, dtype=np.int64)
    cycle = -1
    stalls = []
    layer_words = []
    start = 0
    for count in code.layer_word_counts:
        layer_words.append(code.words[start : start + count])
        start += count

    for _ in range(iterations):
        stall = 0
        for words in layer_words:
            for word in words:
                wanted = cycle + 1
                cycle = max(wanted, ready[word.column_even], ready[word.column_odd])
                stall += cycle - wanted
            last_read = cycle

            # Book the write-back of every word of the layer
            for position, word in enumerate(words):
                for column in (word.column_even, word.column_odd):
                    if column != EMPTY_COLUMN:
                        ready[column] = last_read + latency + position + 1
        stalls.append(stall)
    return stalls


def engine_cycles(code, layers, raw=False, latency=WRITEBACK_LATENCY):
    """Busy cycles of one decode that processed the given number of layers.

    Cycle 0 is the start, so the first table word is read in cycle FETCH_CYCLES + 1. The
    check result of a layer of n words arrives n + RESULT_CYCLES cycles after the read of
    its last word, and never less than n cycles after the result of the layer before,
    because the write phases of two layers take the write port one after the other.
    """
    if raw:
        return RAW_PAIRS + RAW_DRAIN_CYCLES + REPORT_CYCLES
    if layers < 1:
        raise ValueError(f"a decode processes at least one layer, not {layers}")
    layer_words = []
    start = 0
    for count in code.layer_word_counts:
        layer_words.append(code.words[start : start + count])
        start += count

    # Walk the read stream and the write phases layer by layer
    ready = np.zeros(256, dtype=np.int64)
    cycle = FETCH_CYCLES
    result = None
    for index in range(layers):
        words = layer_words[index % len(layer_words)]
        for word in words:
            cycle = max(cycle + 1, ready[word.column_even], ready[word.column_odd])
        count = len(words)
        earliest = cycle + count + RESULT_CYCLES
        result = earliest if result is None else max(earliest, result + count)

        # A write phase that waits moves the write-back of its columns with it
        phase = result - count - RESULT_CYCLES
        for position, word in enumerate(words):
            for column in (word.column_even, word.column_odd):
                if column != EMPTY_COLUMN:
                    ready[column] = phase + latency + position + 1
    return int(result) + DRAIN_CYCLES + REPORT_CYCLES


__all__ = [
    "DecodeResult",
    "DecodeStatus",
    "check_update",
    "decode",
    "engine_cycles",
    "max_cost",
    "stall_cycles",
]
