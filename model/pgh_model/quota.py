# Codeword buffer quotas

from enum import Enum

NUM_BUFFERS = 16
NUM_PARTITIONS = 8


class Release(Enum):
    LOAD_END = "load end"
    VERDICT = "verdict"


class BufferPool:
    """Buffer ownership as pgh_llr keeps it.

    A read is claimed at its issue and counts in its partition's quota from then on. It binds
    a buffer at the first beat of its first transfer, and the buffer counts in the reserves from
    then on. Both end at the release. reserve_buffer takes a claim and a buffer in one step, as
    the buffer unit did before the short hold, and is kept for the system model.
    """

    def __init__(self, quota, reserve, enable=None, buffers=NUM_BUFFERS):
        self.quota = list(quota)
        self.reserve = list(reserve)
        self.enable = list(enable) if enable is not None else [True] * len(self.quota)
        assert sum(self.reserve) <= buffers
        self.owner = [None] * buffers
        self.claimed_with = [False] * buffers
        self.held = [0] * len(self.quota)
        self.claimed = [0] * len(self.quota)

    @property
    def free(self):
        return self.owner.count(None)

    def outstanding(self, partition):
        return max(self.reserve[partition] - self.held[partition], 0)

    def others_outstanding(self, partition):
        return sum(self.outstanding(q) for q in range(len(self.quota)) if q != partition)

    # Claims at issue, which ignore the enable because it stops only admission
    def room(self, partition):
        """Buffers the partition could bind with every other reserve held."""
        others = sum(r for q, r in enumerate(self.reserve) if q != partition)
        return max(len(self.owner) - others, 0)

    def can_claim(self, partition):
        return (self.claimed[partition] < self.quota[partition]
                and self.claimed[partition] < self.room(partition))

    def claim(self, partition):
        assert self.can_claim(partition), f"partition {partition} may not claim"
        self.claimed[partition] += 1

    def cancel(self, partition):
        """Drop the claim of a read that never reached a channel."""
        assert self.claimed[partition] > self.held[partition], f"partition {partition} has no unbound claim"
        self.claimed[partition] -= 1

    # Binding at the first beat, which ignores the enable of a partition that has claimed
    def can_bind(self, partition):
        return (self.held[partition] < self.claimed[partition]
                and self.free > self.others_outstanding(partition))

    def bind_buffer(self, partition):
        """Take the lowest free buffer for a claimed read."""
        assert self.can_bind(partition), f"partition {partition} may not bind"
        buffer = self.owner.index(None)
        self.owner[buffer] = partition
        self.claimed_with[buffer] = True
        self.held[partition] += 1
        return buffer

    # Claim and buffer in one step
    def can_reserve(self, partition, quota=True):
        if not quota:
            return self.free > self.others_outstanding(partition)
        return (self.enable[partition] and self.held[partition] < self.quota[partition]
                and self.free > self.others_outstanding(partition))

    def reserve_buffer(self, partition, quota=True):
        """Take the lowest free buffer for a partition that may reserve."""
        assert self.can_reserve(partition, quota), f"partition {partition} may not reserve"
        buffer = self.owner.index(None)
        self.owner[buffer] = partition
        self.claimed_with[buffer] = False
        self.held[partition] += 1
        return buffer

    def release(self, buffer, reason):
        assert isinstance(reason, Release)
        partition = self.owner[buffer]
        assert partition is not None, f"buffer {buffer} released while free"
        self.owner[buffer] = None
        self.held[partition] -= 1
        if self.claimed_with[buffer]:
            self.claimed[partition] -= 1
        return partition
