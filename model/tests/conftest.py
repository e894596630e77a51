# Shared fixtures for the model tests

import sys
from pathlib import Path

import pytest

MODEL = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(MODEL))

from pgh_model.code import Code  # noqa: E402

TABLE = MODEL.parent / "dv/tests/cases/pgh_code_table.hex"


@pytest.fixture(scope="session")
def code():
    return Code.from_file(TABLE)


def pytest_terminal_summary(terminalreporter):
    stats = terminalreporter.stats
    passed = len(stats.get("passed", []))
    failed = len(stats.get("failed", [])) + len(stats.get("error", []))
    terminalreporter.write_line(f"{passed} passed, {failed} failed")
