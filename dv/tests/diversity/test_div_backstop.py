from pathlib import Path

import pytest

from div_run import run_diversity_top

CASES = Path(__file__).with_name("div_backstop_cases.py")

TESTS = [
    "blocked_after_last_bpsk_burst",
    "both_paths_lose_uw_after_last_burst",
    "path0_samples_stop",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_backstop(testcase):
    run_diversity_top(CASES, testcase)
