from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("div.f") + file_list("dv/sva/div.f")

TESTS = [
    "timer_boundary_symbols",
    "timer_boundary_end_pulse",
    "timer_boundary_cycles",
    "verdict_held_other_clean",
    "verdict_held_other_slipped",
    "held_verdict_of_non_supplier",
    "verdicts_none_in",
    "force_level_verdicts",
    "timer_counts_symbols",
    "timer_holds_without_symbols",
    "wait_with_other_path_ahead",
    "stand_in_symbols",
    "stand_in_after_reset",
    "stand_in_drives_timer",
    "reset_with_timer_running",
    "random_blockage",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_select_timer(testcase):
    run("diversity/select", "bgl_div_select", SOURCES, HERE / "sel_timer_tests.py", testcase)
