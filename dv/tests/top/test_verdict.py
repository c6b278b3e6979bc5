from pathlib import Path

import pytest

from top_run import run_top

VERDICT = Path(__file__).with_name("bdm_verdict.py")

# verdicts of a burst whose next unique word is blocked
TESTS = [
    "blockage_after_burst_d1",
    "blockage_inside_burst",
    "slip_before_blocked_uw",
    "blocked_uw_after_last_burst",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_verdict(testcase):
    run_top(VERDICT, testcase)
