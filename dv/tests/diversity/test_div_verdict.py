from pathlib import Path

import pytest

from div_run import run_diversity_top

VERDICT = Path(__file__).resolve().parents[1] / "top" / "bdm_verdict.py"

# the verdict tests of the single-path build with both paths blocked together, each with its own noise
TESTS = [
    "blockage_after_burst_d1",
    "blockage_inside_burst",
    "slip_before_blocked_uw",
    "blocked_uw_after_last_burst",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_verdict(testcase):
    run_diversity_top(VERDICT, testcase)
