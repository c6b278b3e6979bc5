import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
TOP = HERE.parent / "top"

# the runner hands this process's sys.path to the simulator, so the top bench is found there too
if str(TOP) not in sys.path:
    sys.path.append(str(TOP))

from top_run import run_top  # noqa: E402

CASES = HERE / "integrity_cases.py"

# in both builds
BOTH = [
    "slip_then_missed_uw",
    "slip_then_missed_uw_at_frame_start",
]

SINGLE = [
    "silent_frame_backstop",
]


@pytest.mark.parametrize("num_paths", [1, 2])
@pytest.mark.parametrize("testcase", BOTH)
def test_integrity(testcase, num_paths):
    run_top(CASES, testcase, num_paths)


@pytest.mark.parametrize("testcase", SINGLE)
def test_integrity_single(testcase):
    run_top(CASES, testcase)
