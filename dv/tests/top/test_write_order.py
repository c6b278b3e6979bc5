from pathlib import Path

import pytest

from top_run import run_top

WRITE_ORDER = Path(__file__).with_name("bdm_write_order.py")

TESTS = [
    "address_ahead_of_data",
    "response_held",
    "random_channel_timing",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_write_order(testcase):
    run_top(WRITE_ORDER, testcase)
