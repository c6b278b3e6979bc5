from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("div.f") + file_list("dv/sva/div.f")

TESTS = [
    "random_matched",
    "random_events",
    "random_unverified",
    "random_skew_limit",
    "random_absent_late",
    "random_heavy_loss",
    "header_mismatch",
    "missing_and_aborts",
    "slip_of_copy_without_bytes",
    "abort_after_slip",
    "late_keys",
    "key_order",
    "timeout_boundary",
    "timeout_clamp",
    "timeout_zero",
    "forced_cut",
    "missing_releases_head",
    "control_force",
    "byte_fifo_cut",
    "byte_fifo_cut_matched",
    "cut_burst_verdict_dropped",
    "control_fifo_start_drop",
    "control_fifo_missing_drop",
    "both_paths_cut",
    "verdict_late_at_force_level",
    "verdict_received_at_force_level",
    "verdict_given_up_after_copy",
    "reset_mid_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_select(testcase):
    run("diversity/select", "bgl_div_select", SOURCES, HERE / "sel_tests.py", testcase)
