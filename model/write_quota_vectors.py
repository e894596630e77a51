#!/usr/bin/env python3
"""Write cycle vectors of the buffer quota rules for the pgh_llr testbench.

Each block starts with a settings line and ends with every claim released. Each cycle line
gives the claim, dropped claim, bind and verdict release driven in that cycle, followed by the
outputs the buffer unit must show before the edge: can_claim and can_bind as bit masks, the
claimed and held counts per partition, the free count and the buffer a bind would take.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__))))

from pgh_model.quota import NUM_BUFFERS, NUM_PARTITIONS, BufferPool, Release  # noqa: E402


def mask(bits):
    return sum(1 << p for p, bit in enumerate(bits) if bit)


def fit(reserve, buffers):
    """Cut the reserves in partition order to a smaller pool."""
    left = buffers
    granted = []
    for r in reserve:
        granted.append(min(r, left))
        left -= granted[-1]
    return granted


def settings(rng, kind, buffers):
    """Quotas and reserves of one block, with the reserves within the pool and each quota."""
    if kind == "tight":
        reserve = [0, 3, 3, 2, 2, 2, 2, 2]
        quota = [1, 4, 4, 3, 3, 3, 3, 3]
    elif kind == "oversubscribed":
        reserve = [1] * NUM_PARTITIONS
        quota = [6] * NUM_PARTITIONS
    else:
        reserve = []
        left = buffers
        for _ in range(NUM_PARTITIONS):
            r = rng.randint(0, min(3, left))
            reserve.append(r)
            left -= r
        quota = [max(r, rng.randint(1, buffers)) for r in reserve]
    return quota, fit(reserve, buffers)


def write_block(rng, pool, lines, cycles, draining_from):
    """Drive legal random traffic and record the expected outputs of every cycle."""
    bound = []
    for cycle in range(cycles):
        draining = cycle >= draining_from
        claims = [p for p in range(NUM_PARTITIONS) if pool.can_claim(p)]
        binds = [p for p in range(NUM_PARTITIONS) if pool.can_bind(p)]
        unbound = [p for p in range(NUM_PARTITIONS) if pool.held[p] < pool.claimed[p]]
        lowest = pool.owner.index(None) if None in pool.owner else 0
        expected = [mask(pool.can_claim(p) for p in range(NUM_PARTITIONS)),
                    mask(pool.can_bind(p) for p in range(NUM_PARTITIONS))]
        expected += pool.claimed + pool.held + [pool.free, lowest]

        claim = rng.choice(claims) if claims and not draining and rng.random() < 0.5 else None
        bind = rng.choice(binds) if binds and rng.random() < 0.6 else None
        cancel = None
        if bind is None and unbound and rng.random() < 0.05:
            cancel = rng.choice(unbound)
        release = None
        if bound and rng.random() < (0.6 if draining else 0.3):
            release = bound.pop(rng.randrange(len(bound)))

        fields = [int(claim is not None), claim or 0, int(cancel is not None), cancel or 0,
                  int(bind is not None), bind or 0, int(release is not None), release or 0]
        lines.append("cycle " + " ".join(str(f) for f in fields + expected))

        # Apply the edge against the state before it. The bind takes the lowest buffer that was
        # free before the edge, so it goes ahead of the release.
        if claim is not None:
            pool.claimed[claim] += 1
        if cancel is not None:
            pool.claimed[cancel] -= 1
        if bind is not None:
            buffer = pool.owner.index(None)
            assert buffer == lowest
            pool.owner[buffer] = bind
            pool.claimed_with[buffer] = True
            pool.held[bind] += 1
            bound.append(buffer)
        if release is not None:
            pool.release(release, Release.VERDICT)
        if draining and not bound and not any(pool.claimed):
            return


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/llr/quota_vectors.txt")
    parser.add_argument("--seed", type=int, default=27)
    parser.add_argument("--buffers", type=int, default=NUM_BUFFERS)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = []
    blocks = ["random", "oversubscribed", "tight", "random", "oversubscribed", "random"]
    for kind in blocks:
        quota, reserve = settings(rng, kind, args.buffers)
        pool = BufferPool(quota, reserve, buffers=args.buffers)
        lines.append("settings " + " ".join(str(v) for v in quota + reserve))
        before = len(lines)
        write_block(rng, pool, lines, 20_000, 3_000)
        assert not any(pool.claimed) and pool.free == args.buffers, "block did not drain"
        print(f"write_quota_vectors: {kind} block, {len(lines) - before} cycles, "
              f"quotas {quota}, reserves {reserve}")
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"write_quota_vectors: wrote {len(lines)} lines to {args.out}")


if __name__ == "__main__":
    main()
