import sys
from pathlib import Path

import pytest

from top_run import run_top

HERE = Path(__file__).resolve().parent
CASES = HERE / "bdm_line_hold_low.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402

# two seeds of each kind; the others run in make regress (dv/tests/conftest.py)
LOW = [f"{kind}_{label}_s{seed}" for kind, seeds in (("cold", (1, 2)), ("warm", (5, 7)))
       for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db") for seed in seeds]
LOW_REGRESS = [f"{kind}_{label}_s{seed}" for kind, seeds in (("cold", (3, 4)), ("warm", (6, 8)))
               for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db") for seed in seeds]
# the first seed of each kind on the diversity build, in make regress
LOW_DIVERSITY = [f"{kind}_{label}_s{seed}" for kind, seed in (("cold", 1), ("warm", 5))
                 for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db")]


@pytest.mark.parametrize("testcase", LOW + LOW_REGRESS)
def test_line_hold_low(testcase):
    run_top(CASES, testcase)


@pytest.mark.parametrize("testcase", LOW_DIVERSITY)
def test_line_hold_low_diversity(testcase):
    run_diversity_top(CASES, testcase, extra_env={"BGL_NUM_PATHS": "2"})
