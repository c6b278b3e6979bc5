from pathlib import Path

import pytest

from top_run import run_top

STATS = Path(__file__).with_name("bdm_stats.py")

# report drops (design review R17) and saturation counting at the top level
TESTS = [
    "report_fifo_full",
    "saturation_overdrive",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_stats(testcase):
    run_top(STATS, testcase)
