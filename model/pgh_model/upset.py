"""Outcome of an uncorrectable RAM error by source, and the RAMs that are scrubbed."""

from dataclasses import dataclass

NUM_ENGINES = 4
ENGINE_SOURCE_BASE = 27
ENGINE_SOURCE_STRIDE = 7
NUM_RAM_SOURCES = 59

# The read behind the failed word completes with status memory error
FAIL = "fail"
# The partition enters its error state and drops the descriptors it has fetched
DROP = "drop"
# The read behind a lost queue link is found again, so no record changes
RELINK = "relink"
# The running decode fails, and no decode starts until the table is loaded again
TABLE = "table"

ENGINE_RULES = [FAIL, TABLE, FAIL, FAIL, FAIL, FAIL, FAIL]


@dataclass(frozen=True)
class RamRule:
    outcome: str
    scrubbed: bool


def ram_rule(source):
    """Rule of the specification's RAM source table for one source number."""
    if not 0 <= source < NUM_RAM_SOURCES:
        raise ValueError(f"no RAM source {source}")
    if source == 0:
        return RamRule(DROP, True)
    if source == 1:
        return RamRule(FAIL, True)
    if source == 2:
        return RamRule(RELINK, True)
    engine_end = ENGINE_SOURCE_BASE + ENGINE_SOURCE_STRIDE * NUM_ENGINES
    if ENGINE_SOURCE_BASE <= source < engine_end:
        outcome = ENGINE_RULES[(source - ENGINE_SOURCE_BASE) % ENGINE_SOURCE_STRIDE]
        return RamRule(outcome, outcome == TABLE)
    return RamRule(FAIL, False)


def records_allowed(outcome):
    """Whether an uncorrectable error of this kind may turn records into memory errors."""
    return outcome in (FAIL, TABLE)
