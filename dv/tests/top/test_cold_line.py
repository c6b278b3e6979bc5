import sys
from pathlib import Path

import pytest

from top_run import run_top

HERE = Path(__file__).resolve().parent
CASES = HERE / "bdm_cold_line.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402

CUSTOMER = ["cold_line_customer"]
COLD_SET = [f"cold_line_8psk_{esn0}_{form}_s{seed}" for esn0 in ("14db", "10db") for form in ("long", "short")
            for seed in range(1, 7)]
RIGHT_LINE = [f"right_line_{label}_uw_{uw}_s{seed}" for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db")
              for uw in (2076, 2676, 3676) for seed in range(1, 4)]


@pytest.mark.parametrize("testcase", CUSTOMER + COLD_SET + RIGHT_LINE)
def test_cold_line(testcase):
    run_top(CASES, testcase)


@pytest.mark.parametrize("testcase", CUSTOMER + COLD_SET + RIGHT_LINE)
def test_cold_line_diversity(testcase):
    run_diversity_top(CASES, testcase, extra_env={"BGL_NUM_PATHS": "2"})
