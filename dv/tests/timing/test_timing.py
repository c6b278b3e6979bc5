from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = (file_list("common.f") + file_list("timing.f") + file_list("dv/sva/timing.f")
           + [HERE / "bgl_timing_tb.sv"])
TESTS = ["acquire_r020", "acquire_r035", "acquire_r020_low_snr", "strobe_skip", "strobe_insert", "gap_return"]
TARGETS = ["bandwidth_acquisition", "bandwidth_tracking"]


@pytest.mark.parametrize("testcase", TESTS)
def test_timing(testcase):
    run("timing/bench", "bgl_timing_tb", SOURCES, HERE / "timing_cocotb.py", testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGETS)
def test_timing_target(testcase):
    run("timing/bench", "bgl_timing_tb", SOURCES, HERE / "timing_cocotb.py", testcase)
