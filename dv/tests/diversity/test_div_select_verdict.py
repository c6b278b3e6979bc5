from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("div.f") + file_list("dv/sva/div.f")

TESTS = [
    "verdict_given_up_witness_clean",
    "verdict_given_up_witness_without_bytes",
    "verdict_waits_without_witness",
    "verdict_alone_waits",
    "verdict_timer_boundary",
    "symbol_stand_in",
    "verdict_combinations",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_select_verdict(testcase):
    run("diversity/select", "bgl_div_select", SOURCES, HERE / "sel_verdict_tests.py", testcase)
