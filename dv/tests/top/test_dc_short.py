from pathlib import Path

import pytest

from dc_carrier_cases import DC_SHORT_CASES
from top_run import run_top

DC_SHORT = Path(__file__).with_name("bdm_dc_short.py")


# about 64,000 samples each
@pytest.mark.parametrize("testcase", list(DC_SHORT_CASES))
def test_dc_short(testcase):
    run_top(DC_SHORT, testcase)
