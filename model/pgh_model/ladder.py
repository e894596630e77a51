# Recovery ladder rules

from dataclasses import dataclass, field
from enum import IntEnum

STEP_HARD = 0
STEP_SOFT = 8
STEP_RAW = 9
NUM_RETRIES = 7
NUM_CHANNELS = 8
NUM_CODEWORDS = 8


class ReadKind(IntEnum):
    HARD = 0
    SOFT = 1


class ReadStatus(IntEnum):
    OK = 0
    CHANNEL_ERROR = 1
    MEMORY_ERROR = 2


class DecodeStatus(IntEnum):
    CONVERGED = 0
    FAILED = 1
    RAW = 2
    MEMORY_ERROR = 3


class BchStatus(IntEnum):
    CORRECTED = 0
    FAILED = 1
    RAW = 2
    MEMORY_ERROR = 3


class Status(IntEnum):
    OK = 0
    ERASED = 1
    UNCORRECTABLE = 2
    DESCRIPTOR_ERROR = 3
    CHANNEL_ERROR = 4
    BUS_ERROR = 5
    MEMORY_ERROR = 6


@dataclass
class LadderSettings:
    base_offset: int = 0
    retry_offset: list = field(default_factory=lambda: [0] * NUM_RETRIES)
    retry_count: int = 0
    soft_offset: int = 0
    soft_enable: bool = True
    hard_limit: int = 8
    soft_limit: int = 20
    erased_threshold: int = 0
    refresh_step: int = 0
    refresh_corrected: int = 0


def next_step(step, settings):
    """Step to run after a decode or BCH failure at a step."""
    if step < settings.retry_count:
        return step + 1
    if settings.soft_enable and step < STEP_SOFT:
        return STEP_SOFT
    return STEP_RAW


def read_kind(step):
    return ReadKind.SOFT if step == STEP_SOFT else ReadKind.HARD


def read_offset(step, settings):
    if step == STEP_SOFT:
        return settings.soft_offset
    if 1 <= step <= NUM_RETRIES:
        return settings.retry_offset[step - 1]
    return settings.base_offset


def iteration_limit(step, settings):
    if step == STEP_RAW:
        return 0
    if step == STEP_SOFT:
        return settings.soft_limit
    return settings.hard_limit


def is_erased(step, zero_count, settings):
    return step == STEP_HARD and zero_count <= settings.erased_threshold


def read_verdict(step, read_status, zero_count, settings):
    """None to decode the buffer, else the final status (the buffer is released)."""
    if read_status == ReadStatus.CHANNEL_ERROR:
        return Status.CHANNEL_ERROR
    if read_status == ReadStatus.MEMORY_ERROR:
        return Status.MEMORY_ERROR
    if is_erased(step, zero_count, settings):
        return Status.ERASED
    return None


def decode_outcome(step, decode_status, bch_status, settings):
    """(final status, None) when the context finishes, else (None, next step)."""
    if decode_status == DecodeStatus.MEMORY_ERROR or bch_status == BchStatus.MEMORY_ERROR:
        return Status.MEMORY_ERROR, None
    if step == STEP_RAW:
        assert decode_status == DecodeStatus.RAW and bch_status == BchStatus.RAW
        return Status.UNCORRECTABLE, None
    if decode_status == DecodeStatus.FAILED or bch_status == BchStatus.FAILED:
        return None, next_step(step, settings)
    return Status.OK, None


def refresh_reasons(status, step, ldpc_corrected, settings):
    """Reasons (step, corrected, uncorrectable) for a refresh request of a finished read."""
    if status not in (Status.OK, Status.UNCORRECTABLE):
        return False, False, False
    by_step = settings.refresh_step != 0 and step >= settings.refresh_step
    by_count = settings.refresh_corrected != 0 and ldpc_corrected >= settings.refresh_corrected
    return by_step, by_count, status == Status.UNCORRECTABLE


def needs_refresh(status, step, ldpc_corrected, settings):
    return any(refresh_reasons(status, step, ldpc_corrected, settings))


def descriptor_valid(channel, codeword, destination):
    return channel < NUM_CHANNELS and codeword < NUM_CODEWORDS and destination % 16 == 0


def parse_descriptor(dwords):
    """Fields of a 32-byte descriptor given as eight little-endian dwords."""
    return {
        "destination": dwords[0],
        "tag": dwords[1] & 0xFFFF,
        "channel": (dwords[1] >> 16) & 0xF,
        "codeword": (dwords[1] >> 20) & 0xF,
        "die": (dwords[1] >> 24) & 0x7,
        "block": dwords[2] & 0xFFF,
        "page": (dwords[2] >> 16) & 0x3FF,
    }


def steps_taken(settings, fails_at):
    """Steps a codeword runs through when every step in fails_at fails."""
    steps = [STEP_HARD]
    while steps[-1] != STEP_RAW and steps[-1] in fails_at:
        steps.append(next_step(steps[-1], settings))
    return steps
