# System scheduling model checks

from pgh_model.matcher import DECISION_PERIOD, Rules
from pgh_model.schedule import (
    BIN,
    NUM_CHANNELS,
    NUM_PARTITIONS,
    WARMUP,
    WINDOW,
    PartitionSetup,
    Scenario,
    System,
    lowest_shares,
    simulate,
    window_losses,
)


def synthetic(busy, weights, idle_partition=None):
    system = System(Scenario("synthetic", [PartitionSetup(weight=w) for w in weights]))
    bins = range(WARMUP // BIN, (WARMUP + WINDOW) // BIN)
    for b in bins:
        system.busy_bins[b] = [cycles // len(bins) for cycles in busy]
        system.idle_bins[b] = [False] * NUM_PARTITIONS
        system.weight_bins[b] = [{w} if w else set() for w in weights]
    if idle_partition is not None:
        system.idle_bins[bins[3]][idle_partition] = True
    system.cycle = WARMUP + WINDOW
    return system.windows()


def test_share_arithmetic():
    # Partition 7 is never backlogged, so its weight stays out of W
    weights = [4, 1, 2, 4, 8, 1, 2, 0]
    busy = [60000, 20000, 30000, 60000, 110000, 10000, 30000, 0]
    (k, first, counted, shares), = synthetic(busy, weights)
    assert (k, first, counted) == (0, WARMUP, busy)
    total = sum(busy)
    for p in range(7):
        assert abs(shares[p] - busy[p] / (weights[p] / 22 * total)) < 1e-12
    assert 7 not in shares
    assert abs(shares[1] - 20000 / (total / 22)) < 1e-12


def test_partly_backlogged_window_not_judged():
    weights = [4, 1, 2, 4, 8, 1, 2, 4]
    (_, _, _, shares), = synthetic([10000] * 8, weights, idle_partition=4)
    assert shares is None


def test_weighted_run_adds_up():
    scenario = Scenario("weighted", [
        PartitionSetup(weight=w, quota=r + 1, reserve=r, contexts=4 if p == 0 else 16,
                       hard_limit=8 if p == 0 else 20, dead=p == 0, retries=0)
        for p, (w, r) in enumerate(zip([4, 1, 2, 4, 8, 1, 2, 4], [2, 1, 1, 2, 4, 1, 1, 2]))],
        windows=10)
    system, results = simulate(scenario)
    judged = [r for r in results if r[3] is not None]
    assert len(judged) == 10

    # The weighted shares of one window always sum to the weight of the backlog
    for _, _, busy, shares in judged:
        total = sum(scenario.partitions[p].weight * shares[p] for p in shares)
        assert abs(total - 26) < 1e-9
        assert busy[0] > 0
    lowest = lowest_shares(results)
    print(" ".join(f"{p}: {100 * share:.1f}% (window {k})" for p, (share, k) in lowest.items()))
    assert set(lowest) == set(range(1, NUM_PARTITIONS))


def weighted_scenario(windows, rules=Rules()):
    return Scenario("weighted", [
        PartitionSetup(weight=w, quota=r + 1, reserve=r, contexts=4 if p == 0 else 16,
                       hard_limit=8 if p == 0 else 20, dead=p == 0, retries=0)
        for p, (w, r) in enumerate(zip([4, 1, 2, 4, 8, 1, 2, 4], [2, 1, 1, 2, 4, 1, 1, 2]))],
        windows=windows, rules=rules)


def test_losses_add_up_to_shortfall():
    system, results = simulate(weighted_scenario(2))
    table = window_losses(system, results)
    assert len(table) == 2 * 7
    for _, p, share, shortfall, causes in table:
        split = causes["partition 0"] + causes["free"] + causes["credited"]
        if shortfall > 0:
            assert share < 1
            assert abs(split - shortfall) < 1e-6
        else:
            assert split == 0


def test_short_hold_keeps_quotas_and_pool():
    rules = Rules(short_hold=True)
    system = System(weighted_scenario(1, rules))
    for p in range(NUM_PARTITIONS):
        system.admit(p)
    waited = 0
    full = 0
    for _ in range(20_000):
        system.run(DECISION_PERIOD)
        pool = system.pool
        assert all(pool.claimed[p] <= pool.quota[p] for p in range(NUM_PARTITIONS))
        assert all(pool.held[p] <= pool.claimed[p] for p in range(NUM_PARTITIONS))
        assert pool.free >= 0
        assert all(taken <= 1 for taken in system.before_final)
        waiting = sum(1 for c in range(NUM_CHANNELS) if system.waiting[c] is not None
                      and system.bus_free[c] <= system.cycle)
        waited += waiting
        full += waiting > 0 and system.pool.free == 0

    # Transfers must have waited with every buffer held, and still the decodes went on
    print(f"{waited} channel slots waited for a buffer, {full} slots with every buffer held")
    assert full > 0
    assert sum(sum(b) for b in system.busy_bins.values()) > 0


def test_rules_parse():
    assert Rules.parse("round_bonus=16") == Rules(round_bonus=16)
    assert Rules.parse("") == Rules()
    assert Rules.parse("charge_shared=0").charge_shared is False

    # The built rules are on by default, and none turns every rule off first
    built = Rules()
    assert (built.short_hold, built.charge_shared, built.credit_cap, built.round_bonus,
            built.round_uncapped, built.one_long) == (True, True, 6, 32, True, True)
    old = Rules.parse("none,short_hold")
    assert old.short_hold and not old.charge_shared and old.credit_cap == 0
    assert not old.round_uncapped and not old.one_long
