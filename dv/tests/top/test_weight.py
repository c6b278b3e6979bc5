from pathlib import Path

import pytest

from top_run import run_top

CASES = Path(__file__).with_name("bdm_weight.py")

# the likelihood weight of the first bytes after a restart, seen through the erasure threshold
TESTS = [
    "first_burst_weight_erasure",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_weight(testcase):
    run_top(CASES, testcase)
