import sys
from pathlib import Path

import pytest

from warm_gear_cases import SEEDS
from top_run import run_top

HERE = Path(__file__).resolve().parent
WARM_GEAR = HERE / "bdm_warm_gear.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402

# seeds whose return takes the tracking gear 1.6e-3 to 2e-3 Rs off the carrier on the tree these tests were
# written on (11 is nearest to the case as first seen); the others run with the targets
CI_SEEDS = (11, 23)


def cases():
    for seed in SEEDS:
        name = f"warm_dead_gap_gear_s{seed}"
        yield name if seed in CI_SEEDS else pytest.param(name, marks=pytest.mark.target)


@pytest.mark.parametrize("testcase", list(cases()))
def test_warm_gear(testcase):
    run_top(WARM_GEAR, testcase)


@pytest.mark.parametrize("testcase", [f"warm_dead_gap_gear_s{seed}" for seed in CI_SEEDS[:1]])
def test_warm_gear_diversity(testcase):
    run_diversity_top(WARM_GEAR, testcase, extra_env={"BGL_NUM_PATHS": "2"})
