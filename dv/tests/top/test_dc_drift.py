import sys
from pathlib import Path

import pytest

from dc_drift_cases import DC_DRIFT_CASES, DC_DRIFT_DIVERSITY
from top_run import run_top

HERE = Path(__file__).resolve().parent
DC_DRIFT = HERE / "bdm_dc_drift.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402


@pytest.mark.parametrize("testcase", list(DC_DRIFT_CASES))
def test_dc_drift(testcase):
    run_top(DC_DRIFT, testcase)


# both paths take the same samples, so the decode follows the single-path model
@pytest.mark.parametrize("testcase", DC_DRIFT_DIVERSITY)
def test_dc_drift_diversity(testcase):
    run_diversity_top(DC_DRIFT, testcase, extra_env={"BGL_NUM_PATHS": "2"})
