from pathlib import Path

import pytest

from bgl_sim import run
from test_path import SOURCES

HERE = Path(__file__).resolve().parent


@pytest.mark.parametrize("testcase", ["dc_offset_1x", "dc_offset_1p5x", "carrier_at_dc", "carrier_at_dc_short",
                                      "carrier_drift_to_dc", "carrier_drift_to_dc_far", "decision_direction",
                                      "decision_direction_sparse", "carrier_on_burst_line"])
def test_path_dc(testcase):
    run("path", "bgl_demod_path", SOURCES, HERE / "path_dc_cocotb.py", testcase)
