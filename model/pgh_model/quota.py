# Codeword buffer quotas

from enum import Enum

NUM_BUFFERS = 16
NUM_PARTITIONS = 8


class Release(Enum):
    LOAD_END = "load end"
    VERDICT = "verdict"


class BufferPool:
    """Buffer ownership as pgh_llr keeps it: held counts, quotas and reserved minimums."""

    def __init__(self, quota, reserve, enable=None, buffers=NUM_BUFFERS):
        self.quota = list(quota)
        self.reserve = list(reserve)
        self.enable = list(enable) if enable is not None else [True] * len(self.quota)
        assert sum(self.reserve) <= buffers
        self.owner = [None] * buffers
        self.held = [0] * len(self.quota)

    @property
    def free(self):
        return self.owner.count(None)

    def outstanding(self, partition):
        return max(self.reserve[partition] - self.held[partition], 0)

    def can_reserve(self, partition, quota=True):
        others = sum(self.outstanding(q) for q in range(len(self.quota)) if q != partition)
        return (self.enable[partition] and (not quota or self.held[partition] < self.quota[partition])
                and self.free > others)

    def reserve_buffer(self, partition, quota=True):
        """Take the lowest free buffer for a partition that may reserve."""
        assert self.can_reserve(partition, quota), f"partition {partition} may not reserve"
        buffer = self.owner.index(None)
        self.owner[buffer] = partition
        self.held[partition] += 1
        return buffer

    def release(self, buffer, reason):
        assert isinstance(reason, Release)
        partition = self.owner[buffer]
        assert partition is not None, f"buffer {buffer} released while free"
        self.owner[buffer] = None
        self.held[partition] -= 1
        return partition
