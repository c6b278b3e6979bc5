from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("dil.f") + file_list("dv/sva/dil.f")

TESTS = [
    "next_frame_closes_unchecked_burst",
    "verdict_after_backstop_ignored",
    "verdict_before_backstop_kept",
    "unverified_read_as_received",
    "unverified_depth_one",
    "unverified_last_burst",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_dil_verdict(testcase):
    run("dil/bench", "bgl_deinterleaver", SOURCES, HERE / "dil_verdict_tests.py", testcase)
