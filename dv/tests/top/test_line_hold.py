import sys
from pathlib import Path

import pytest

from top_run import run_top

HERE = Path(__file__).resolve().parent
CASES = HERE / "bdm_line_hold.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402

START_UP = ["start_up_1180"] + [f"start_up_{kind}_s{seed}" for kind, seeds in (
    ("qpsk_1180", (2, 3)), ("bpsk_1088", (4, 5)), ("psk8_1179", (6, 12)), ("qpsk_1120_d2", (8, 9)),
    ("mixed_1120", (10, 11))) for seed in seeds]
HEADER = ["uw_in_header_876", "uw_in_header_846"]
WARM = ["warm_return_3360_s1", "warm_return_3360_s2"]
LONG = ["long_bpsk_reset_s1", "long_bpsk_restart_s2", "long_bpsk_enable_s3", "long_bpsk_blockage_s4",
        "long_bpsk_cold_return_s6", "long_mixed_s5"]


@pytest.mark.parametrize("testcase", START_UP + HEADER + WARM + LONG)
def test_line_hold(testcase):
    run_top(CASES, testcase)


@pytest.mark.parametrize("testcase", START_UP + WARM + LONG)
def test_line_hold_diversity(testcase):
    run_diversity_top(CASES, testcase, extra_env={"BGL_NUM_PATHS": "2"})
