# Recovery ladder rules

import pytest

from pgh_model.ladder import (
    STEP_RAW,
    STEP_SOFT,
    BchStatus,
    DecodeStatus,
    LadderSettings,
    ReadKind,
    ReadStatus,
    Status,
    decode_outcome,
    descriptor_valid,
    iteration_limit,
    needs_refresh,
    refresh_reasons,
    next_step,
    parse_descriptor,
    read_kind,
    read_offset,
    read_verdict,
    steps_taken,
)


@pytest.mark.parametrize("retries", range(8))
@pytest.mark.parametrize("soft", [False, True])
def test_full_climb(retries, soft):
    settings = LadderSettings(retry_count=retries, soft_enable=soft)
    steps = steps_taken(settings, fails_at=set(range(10)))
    expected = list(range(retries + 1)) + ([STEP_SOFT] if soft else []) + [STEP_RAW]
    assert steps == expected


def test_next_step():
    settings = LadderSettings(retry_count=3, soft_enable=True)
    assert [next_step(s, settings) for s in (0, 2, 3, 8)] == [1, 3, STEP_SOFT, STEP_RAW]
    settings.soft_enable = False
    assert next_step(3, settings) == STEP_RAW


def test_step_parameters():
    settings = LadderSettings(base_offset=3, retry_offset=[10, 11, 12, 13, 14, 15, 16],
                              retry_count=7, soft_offset=21, hard_limit=9, soft_limit=25)
    assert [read_offset(s, settings) for s in range(10)] == [3, 10, 11, 12, 13, 14, 15, 16, 21, 3]
    assert [iteration_limit(s, settings) for s in (0, 5, 8, 9)] == [9, 9, 25, 0]
    assert [read_kind(s) for s in (0, 7, 8, 9)] == [ReadKind.HARD] * 2 + [ReadKind.SOFT, ReadKind.HARD]


def test_erased_only_at_step_zero():
    settings = LadderSettings(erased_threshold=40, retry_count=2)
    assert read_verdict(0, ReadStatus.OK, 40, settings) == Status.ERASED
    assert read_verdict(0, ReadStatus.OK, 41, settings) is None
    assert read_verdict(1, ReadStatus.OK, 0, settings) is None
    assert read_verdict(9, ReadStatus.OK, 0, settings) is None


def test_read_errors_finish():
    settings = LadderSettings(erased_threshold=40)
    assert read_verdict(0, ReadStatus.CHANNEL_ERROR, 0, settings) == Status.CHANNEL_ERROR
    assert read_verdict(8, ReadStatus.MEMORY_ERROR, 900, settings) == Status.MEMORY_ERROR


def test_decode_outcomes():
    settings = LadderSettings(retry_count=1, soft_enable=True)
    assert decode_outcome(0, DecodeStatus.CONVERGED, BchStatus.CORRECTED, settings) == (Status.OK, None)
    assert decode_outcome(0, DecodeStatus.FAILED, None, settings) == (None, 1)
    assert decode_outcome(1, DecodeStatus.CONVERGED, BchStatus.FAILED, settings) == (None, STEP_SOFT)
    assert decode_outcome(8, DecodeStatus.FAILED, None, settings) == (None, STEP_RAW)
    assert decode_outcome(9, DecodeStatus.RAW, BchStatus.RAW, settings) == (Status.UNCORRECTABLE, None)
    assert decode_outcome(8, DecodeStatus.MEMORY_ERROR, None, settings) == (Status.MEMORY_ERROR, None)
    outcome = decode_outcome(0, DecodeStatus.CONVERGED, BchStatus.MEMORY_ERROR, settings)
    assert outcome == (Status.MEMORY_ERROR, None)


def test_refresh_rule():
    settings = LadderSettings(refresh_step=3, refresh_corrected=100)
    assert not needs_refresh(Status.OK, 2, 99, settings)
    assert needs_refresh(Status.OK, 3, 0, settings)
    assert needs_refresh(Status.OK, 0, 100, settings)
    assert needs_refresh(Status.UNCORRECTABLE, 9, 0, settings)
    assert not needs_refresh(Status.ERASED, 0, 0, LadderSettings(refresh_step=0, refresh_corrected=0))
    assert not needs_refresh(Status.CHANNEL_ERROR, 3, 100, settings)
    off = LadderSettings(refresh_step=0, refresh_corrected=0)
    assert needs_refresh(Status.UNCORRECTABLE, 9, 5000, off)
    assert refresh_reasons(Status.UNCORRECTABLE, 9, 0, off) == (False, False, True)
    assert refresh_reasons(Status.OK, 3, 100, settings) == (True, True, False)


def test_descriptor_validity():
    fields = parse_descriptor([0x8000_0010, 0x0537_BEEF, 0x0155_0ABC, 0, 0, 0, 0, 0])
    assert fields == {"destination": 0x8000_0010, "tag": 0xBEEF, "channel": 7, "codeword": 3,
                      "die": 5, "block": 0xABC, "page": 0x155}
    assert descriptor_valid(fields["channel"], fields["codeword"], fields["destination"])
    assert not descriptor_valid(8, 0, 0)
    assert not descriptor_valid(0, 8, 0)
    assert not descriptor_valid(0, 0, 0x18)
