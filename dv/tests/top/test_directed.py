from pathlib import Path

import pytest

from top_run import run_top

DIRECTED = Path(__file__).with_name("bdm_directed.py")

# register races, strobe wraps, cycle slips and the first burst after a restart
TESTS = [
    "register_races",
    "write_effect_cycle",
    "strobe_insert_mid_codeword",
    "strobe_skip_mid_codeword",
    "cycle_slips",
    "first_burst_after_restart",
]

# reacquisition after blockages and the eighth-power search, run with pytest -m target (make targets)
TARGET_TESTS = [
    "first_burst_after_blockage",
    "warm_return_into_8psk",
    "warm_return_timing_step_8psk",
    "weaker_return_after_blockage",
    "m_acq_8_two_lines",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_directed(testcase):
    run_top(DIRECTED, testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGET_TESTS)
def test_directed_long(testcase):
    run_top(DIRECTED, testcase)
