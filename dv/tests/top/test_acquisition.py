from pathlib import Path

import pytest

from acquisition_cases import DC_CASES, DISABLE_CASES
from top_run import run_top

ACQUISITION = Path(__file__).with_name("bdm_acquisition.py")


@pytest.mark.parametrize("testcase", list(DC_CASES))
def test_dc_startup(testcase):
    run_top(ACQUISITION, testcase)


@pytest.mark.parametrize("testcase", list(DISABLE_CASES))
def test_disable(testcase):
    run_top(ACQUISITION, testcase)


@pytest.mark.parametrize("testcase", list(DISABLE_CASES)[:1])
def test_disable_diversity(testcase):
    run_top(ACQUISITION, testcase, num_paths=2)
