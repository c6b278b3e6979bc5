from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = (file_list("common.f") + file_list("timing.f") + file_list("dv/sva/timing.f")
           + [HERE.parents[1] / "sva" / "bgl_saturate_cover.sv", HERE / "bgl_timing_tb.sv"])
TESTS = ["acquire_r020", "acquire_r035", "acquire_r020_low_snr", "strobe_skip", "strobe_insert", "gap_return",
         "acquire_r005_cold_qpsk", "acquire_r005_cold_bpsk", "acquire_r010_cold_qpsk", "acquire_r010_cold_bpsk",
         "warm_r005_bpsk", "warm_r005_qpsk", "warm_r005_8psk", "warm_r010_bpsk", "warm_r010_qpsk",
         "warm_r010_8psk", "warm_r020_bpsk_no_prior", "warm_r005_shifted", "warm_r010_shifted",
         "first_estimate_after_reset", "rate_measured", "rate_clamped", "gap_limit", "squared_r005",
         "squared_at_restart", "warm_r005_squared", "warm_r010_squared"]
TARGETS = ["bandwidth_acquisition", "bandwidth_tracking", "warm_rate_r005", "warm_rate_r010", "rate_cold_6db"]


@pytest.mark.parametrize("testcase", TESTS)
def test_timing(testcase):
    run("timing/bench", "bgl_timing_tb", SOURCES, HERE / "timing_cocotb.py", testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGETS)
def test_timing_target(testcase):
    run("timing/bench", "bgl_timing_tb", SOURCES, HERE / "timing_cocotb.py", testcase)
