from pathlib import Path

import pytest

from dc_carrier_cases import DC_CARRIER_CASES
from top_run import run_top

DC_CARRIER = Path(__file__).with_name("bdm_dc_carrier.py")


# about 68,000 samples each
@pytest.mark.parametrize("testcase", list(DC_CARRIER_CASES))
def test_dc_carrier(testcase):
    run_top(DC_CARRIER, testcase)
