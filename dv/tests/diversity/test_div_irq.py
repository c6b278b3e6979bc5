import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
TOP = HERE.parent / "top"

# the runner hands this process's sys.path to the simulator, so the top cases are found there too
if str(TOP) not in sys.path:
    sys.path.append(str(TOP))

from top_run import run_top  # noqa: E402

CASES = HERE / "div_irq_cases.py"

# on the top bench, which drives each path with its own samples
TESTS = [
    "irq_clear_race_path1",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_irq(testcase):
    run_top(CASES, testcase, num_paths=2)
