from pathlib import Path

import pytest

from div_run import run_diversity_top

CASES = Path(__file__).with_name("div_top_cases.py")

TESTS = [
    "both_clean",
    "mast_blockages",
    "one_path_frame_blocked",
    "complementary_blockages",
    "unconfirmed_return",
    "slip_8psk_one_path",
    "code_change_drain",
    "reset_mid_traffic",
    "selector_registers",
]

# three runs over the same samples (each path alone, then both), run with pytest -m target
TARGET_TESTS = [
    "unequal_esn0",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_top(testcase):
    run_diversity_top(CASES, testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGET_TESTS)
def test_div_top_long(testcase):
    run_diversity_top(CASES, testcase)
