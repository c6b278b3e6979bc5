import sys
from pathlib import Path

import pytest

from restart_frame_cases import RESTART_CASES, STARTUP_CASES
from top_run import run_top

HERE = Path(__file__).resolve().parent
RESTART_FRAME = HERE / "bdm_restart_frame.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402

# COMMAND[0] 80, 110 and 150 symbols after the UW starts; on the tree these tests were written on every
# single-path run from 80 symbols on left frame 3 undelivered. The other cases run with the targets.
CI = ["restart_in_uw_o80_s1", "restart_in_uw_o110_s2", "restart_in_uw_o150_s1"]
CI_DIVERSITY = []


def marked(names, ci):
    return [name if name in ci else pytest.param(name, marks=pytest.mark.target) for name in names]


@pytest.mark.parametrize("testcase", marked(list(RESTART_CASES) + list(STARTUP_CASES), CI))
def test_restart_frame(testcase):
    run_top(RESTART_FRAME, testcase)


@pytest.mark.parametrize("testcase", marked(list(RESTART_CASES) + list(STARTUP_CASES), CI_DIVERSITY))
def test_restart_frame_diversity(testcase):
    run_diversity_top(RESTART_FRAME, testcase, extra_env={"BGL_NUM_PATHS": "2"})
