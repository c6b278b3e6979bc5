from pathlib import Path

import pytest

from top_run import run_top

CASES = Path(__file__).with_name("bdm_cases.py")

# about five minutes of simulation together at the present speed of the build
TESTS = [
    "register_reset_values",
    "register_access",
    "stream_dense",
    "stream_sparse",
    "missing_burst",
    "code_change_drain",
    "invalid_header_fields",
    "header_fail_on_modulation_change",
    "reset_mid_traffic",
    "reset_mid_output",
]

# longer streams, the blockage path and further framing cases, run with pytest -m target
TARGET_TESTS = [
    "stream_dense_long",
    "stream_sparse_long",
    "blocked_burst",
    "lost_burst_zero_at_code_change",
]


def run_cases(testcase):
    run_top(CASES, testcase)


@pytest.mark.parametrize("testcase", TESTS)
def test_top(testcase):
    run_cases(testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGET_TESTS)
def test_top_long(testcase):
    run_cases(testcase)
