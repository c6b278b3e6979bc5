from pathlib import Path

import pytest

from dc_drift_cases import DC_DRIFT_CASES
from top_run import run_top

DC_DRIFT = Path(__file__).with_name("bdm_dc_drift.py")


@pytest.mark.parametrize("testcase", list(DC_DRIFT_CASES))
def test_dc_drift(testcase):
    run_top(DC_DRIFT, testcase)
