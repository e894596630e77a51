# Buffer quota checks

import numpy as np
import pytest

from pgh_model.quota import NUM_BUFFERS, BufferPool, Release


def test_quota_caps_a_partition():
    pool = BufferPool(quota=[3, 16], reserve=[0, 0])
    for _ in range(3):
        pool.reserve_buffer(0)
    assert not pool.can_reserve(0)
    assert pool.can_reserve(1)


def test_reserve_kept_for_others():
    pool = BufferPool(quota=[16, 16, 16], reserve=[0, 4, 2])
    taken = 0
    while pool.can_reserve(0):
        pool.reserve_buffer(0)
        taken += 1
    assert taken == NUM_BUFFERS - 6
    assert pool.can_reserve(1) and pool.can_reserve(2)

    # A partition inside its reserve keeps the others' reserves intact
    pool.reserve_buffer(1)
    assert pool.free == 5
    assert not pool.can_reserve(0)


def test_disabled_partition():
    pool = BufferPool(quota=[4, 4], reserve=[1, 1], enable=[True, False])
    assert pool.can_reserve(0)
    assert not pool.can_reserve(1)


def test_release_rules():
    pool = BufferPool(quota=[4], reserve=[0])
    buffer = pool.reserve_buffer(0)
    assert pool.release(buffer, Release.LOAD_END) == 0
    with pytest.raises(AssertionError):
        pool.release(buffer, Release.VERDICT)
    with pytest.raises(AssertionError):
        pool.release(5, Release.LOAD_END)


def test_random_traffic_keeps_invariants():
    rng = np.random.default_rng(11)
    quota = [4, 2, 8, 16, 3, 5, 1, 6]
    reserve = [2, 1, 3, 0, 1, 2, 1, 0]
    pool = BufferPool(quota, reserve)
    in_use = []
    reservations = 0
    for cycle in range(20000):
        p = int(rng.integers(8))
        below = pool.held[p] < reserve[p]
        if pool.can_reserve(p):
            in_use.append(pool.reserve_buffer(p))
            reservations += 1
        else:
            # A partition below its reserve is refused only by its own quota
            assert not below or pool.held[p] >= quota[p]
        if in_use and rng.random() < 0.45:
            buffer = in_use.pop(int(rng.integers(len(in_use))))
            pool.release(buffer, Release.LOAD_END if rng.random() < 0.7 else Release.VERDICT)
        assert all(pool.held[q] <= quota[q] for q in range(8))
        assert pool.free >= sum(pool.outstanding(q) for q in range(8))
        assert pool.free + len(in_use) == NUM_BUFFERS
    print(f"{reservations} reservations without a quota violation")
