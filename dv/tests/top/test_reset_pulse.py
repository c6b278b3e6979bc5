from pathlib import Path

import pytest

from top_run import run_top

PULSES = Path(__file__).with_name("bdm_reset_pulse.py")

TESTS = [
    "reset_pulse_1",
    "reset_pulse_2",
    "reset_pulse_3",
]


@pytest.mark.parametrize("num_paths", [1, 2], ids=["single", "diversity"])
@pytest.mark.parametrize("testcase", TESTS)
def test_reset_pulse(testcase, num_paths):
    run_top(PULSES, testcase, num_paths=num_paths)
