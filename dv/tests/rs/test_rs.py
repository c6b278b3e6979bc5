"""RS decoder bench (make test)."""

from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("rs.f") + file_list("dv/sva/rs.f")
TESTS = [
    "random_codes",
    "small_codes",
    "back_to_back",
    "backpressure",
    "erasure_limits",
    "throughput_33_32",
    "throughput_255",
    "throughput_short",
    "latency",
    "reset_mid_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_rs(testcase):
    run("rs/decoder", "bgl_rs_decoder", SOURCES, HERE / "rs_decoder_tb.py", testcase)
