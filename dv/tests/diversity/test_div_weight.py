from pathlib import Path

import pytest

from div_run import run_diversity_top

CASES = Path(__file__).with_name("div_weight_cases.py")

TESTS = [
    "fade_code_change",
    "weaker_after_restart",
    "first_burst_weight_selection",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_weight(testcase):
    run_diversity_top(CASES, testcase)
