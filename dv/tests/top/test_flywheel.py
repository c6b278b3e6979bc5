import sys
from pathlib import Path

import pytest

from top_run import run_top

HERE = Path(__file__).resolve().parent
FLYWHEEL = HERE / "bdm_flywheel.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402


# about 290,000 samples each
def test_flywheel():
    run_top(FLYWHEEL, "flywheel_two_lost_uws")


def test_flywheel_diversity():
    run_diversity_top(FLYWHEEL, "flywheel_two_lost_uws", extra_env={"BGL_NUM_PATHS": "2"})


# about 570,000 samples each
@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_flywheel_long_gap(seed):
    run_top(FLYWHEEL, f"flywheel_long_gap_s{seed}")


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_flywheel_long_gap_diversity(seed):
    run_diversity_top(FLYWHEEL, f"flywheel_long_gap_s{seed}", extra_env={"BGL_NUM_PATHS": "2"})
