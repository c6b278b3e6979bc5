from pathlib import Path

import pytest

from top_run import run_top

CASES = Path(__file__).with_name("bdm_line_hold_low.py")

# two seeds of each kind; the others run in make regress (dv/tests/conftest.py)
LOW = [f"{kind}_{label}_s{seed}" for kind, seeds in (("cold", (1, 2)), ("warm", (5, 7)))
       for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db") for seed in seeds]
LOW_REGRESS = [f"{kind}_{label}_s{seed}" for kind, seeds in (("cold", (3, 4)), ("warm", (6, 8)))
               for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db") for seed in seeds]


@pytest.mark.parametrize("testcase", LOW + LOW_REGRESS)
def test_line_hold_low(testcase):
    run_top(CASES, testcase)
