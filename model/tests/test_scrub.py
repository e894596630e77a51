from pgh_model.ladder import STEP_HARD, STEP_RAW, STEP_SOFT, Status
from pgh_model.scrub import (
    MAX_BUDGET,
    REASON_CORRECTED,
    REASON_STEP,
    REASON_UNCORRECTABLE,
    REFRESH_DEPTH,
    WINDOW_CYCLES,
    Budget,
    RefreshQueue,
    Region,
    budget_refused,
    pass_length,
    refresh_reasons,
    scrub_steps,
    step_cost,
    usage_refund,
    walk,
)


def test_step_costs():
    assert step_cost(STEP_HARD, 20, 30) == 21 * 320 + 64
    assert step_cost(STEP_SOFT, 20, 30) == 31 * 320 + 64
    assert step_cost(STEP_RAW, 20, 30) == 384
    assert usage_refund(20, 1000) == 6784 - 1000


def test_refused_apply():
    assert not budget_refused(0, 63, 63, True)
    assert budget_refused(6783, 20, 8, True)
    assert not budget_refused(6784, 20, 8, True)
    assert budget_refused(6783, 8, 20, True)
    assert not budget_refused(6784, 8, 20, False) and budget_refused(2943, 8, 20, False)
    assert not budget_refused(MAX_BUDGET, 20, 20, True)
    assert budget_refused(MAX_BUDGET + 1, 20, 20, True)


def test_budget_within_window():
    budget = Budget(8000)
    assert budget.grant(10, 6784)
    budget.book(10, 6784)
    assert budget.balance_at(10) == 8000
    assert budget.balance_at(11) == 1216
    assert not budget.grant(12, 6784)
    budget.refund(20, 5000)
    assert budget.balance_at(21) == 1216
    assert budget.balance_at(22) == 6216


def test_rollover_carries_at_most_one_budget():
    budget = Budget(8000)
    last = WINDOW_CYCLES - 1
    assert budget.balance_at(last + 1) == 16000
    assert budget.balance_at(2 * WINDOW_CYCLES) == 16000
    budget.book(2 * WINDOW_CYCLES + 5, 12000)
    assert budget.balance_at(3 * WINDOW_CYCLES) == 8000 + 4000


def test_booking_in_the_rollover_cycle():
    budget = Budget(8000)
    last = WINDOW_CYCLES - 1
    budget.book(last, 7000)
    assert budget.balance_at(last + 1) == 8000 + 1000
    budget.book(WINDOW_CYCLES + 10, 8500)
    budget.refund(2 * WINDOW_CYCLES - 2, 500)
    assert budget.balance_at(2 * WINDOW_CYCLES - 1) == 500
    assert budget.balance_at(2 * WINDOW_CYCLES) == 8000 + 1000


def test_walk_order():
    region = Region(channels=0b1010_0000, dies=0b11, first_block=7, last_block=8,
                    first_page=3, last_page=3)
    codewords = list(walk(region))
    assert len(codewords) == pass_length(region) == 2 * 2 * 2 * 1 * 8
    assert codewords[:9] == [(5, 0, 7, 3, c) for c in range(8)] + [(7, 0, 7, 3, 0)]
    assert codewords[16] == (5, 1, 7, 3, 0)
    assert codewords[32] == (5, 0, 8, 3, 0)
    assert not Region(1, 1, 5, 4, 0, 0).active()


def test_refresh_reasons():
    assert refresh_reasons(Status.OK, 0, 10, 0, 0) == 0
    assert refresh_reasons(Status.OK, 3, 10, 2, 11) == REASON_STEP
    assert refresh_reasons(Status.OK, 0, 11, 2, 11) == REASON_CORRECTED
    assert refresh_reasons(Status.UNCORRECTABLE, STEP_RAW, 0, 0, 0) == REASON_UNCORRECTABLE
    assert refresh_reasons(Status.ERASED, 0, 0, 1, 1) == 0
    assert refresh_reasons(Status.CHANNEL_ERROR, 5, 0, 1, 1) == 0


def test_queue_merges_by_block():
    queue = RefreshQueue()
    assert queue.push((0, 1, 2, 300), REASON_STEP) == "queued"
    assert queue.push((0, 1, 2, 301), REASON_STEP) == "queued"
    assert queue.push((0, 1, 2, 300), REASON_CORRECTED) == "merged"
    assert queue.entries[0] == [(0, 1, 2, 300), REASON_STEP | REASON_CORRECTED]
    assert queue.push((0, 1, 2, 300), REASON_UNCORRECTABLE, popping=True) == "queued"
    assert [entry[0][3] for entry in queue.entries] == [301, 300]


def test_full_queue_drops():
    queue = RefreshQueue()
    for block in range(REFRESH_DEPTH):
        assert queue.push((1, 0, 0, block), REASON_STEP) == "queued"
    assert queue.push((1, 0, 0, 3), REASON_CORRECTED) == "merged"
    assert queue.push((1, 0, 0, 99), REASON_STEP) == "dropped"
    assert queue.dropped == 1
    assert queue.push((1, 0, 0, 99), REASON_STEP, popping=True) == "queued"
    assert len(queue.entries) == REFRESH_DEPTH


def test_scrub_pacing():
    assert scrub_steps(0, 4) == [1, 2, 3]
    assert scrub_steps(3, 13) == [4, 8, 12]
