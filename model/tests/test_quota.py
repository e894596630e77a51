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


def test_quota_counts_claims_from_issue():
    pool = BufferPool(quota=[2, 16], reserve=[0, 0])
    pool.claim(0)
    pool.claim(0)
    assert not pool.can_claim(0)
    assert pool.held[0] == 0 and pool.free == NUM_BUFFERS
    buffer = pool.bind_buffer(0)
    assert not pool.can_claim(0)
    pool.release(buffer, Release.LOAD_END)
    assert pool.can_claim(0) and pool.claimed[0] == 1


def test_bind_waits_for_a_buffer():
    pool = BufferPool(quota=[16, 16], reserve=[0, 0])
    taken = []
    for _ in range(NUM_BUFFERS):
        pool.claim(0)
        taken.append(pool.bind_buffer(0))
    pool.claim(1)
    assert not pool.can_bind(1)
    pool.release(taken[5], Release.VERDICT)
    assert pool.can_bind(1)
    assert pool.bind_buffer(1) == taken[5]


def test_bind_keeps_reserves_and_ignores_enable():
    pool = BufferPool(quota=[16, 4], reserve=[0, 3])
    for _ in range(NUM_BUFFERS - 3):
        pool.claim(0)
        pool.bind_buffer(0)
    assert not pool.can_claim(0)
    pool.claim(1)
    pool.enable[1] = False
    assert pool.can_bind(1)
    pool.bind_buffer(1)
    assert not pool.can_bind(1)
    pool.claim(1)
    assert pool.can_bind(1)


def test_dropped_claim():
    pool = BufferPool(quota=[1], reserve=[0])
    pool.claim(0)
    pool.cancel(0)
    assert pool.can_claim(0)
    with pytest.raises(AssertionError):
        pool.cancel(0)


def test_claims_bounded_by_the_other_reserves():
    pool = BufferPool(quota=[1, 4, 4, 4, 4, 4, 4, 4], reserve=[0, 3, 3, 2, 2, 2, 2, 2])
    assert not pool.can_claim(0)
    for _ in range(3):
        pool.claim(1)
    assert not pool.can_claim(1)
    assert pool.room(1) == 3
