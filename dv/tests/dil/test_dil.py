from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("dil.f") + file_list("dv/sva/dil.f")

# directed tests drive a symbol pulse every 400 cycles (1 Msym/s) unless their name gives the rate
DIRECTED = [
    "basic_frames",
    "throughput_bank_swap",
    "burst_events",
    "last_burst_verdict",
    "code_change_first_burst_lost",
    "code_change_while_draining",
    "overflow_drops_whole_frame",
    "backstop_closes_silent_frame",
    "backstop_silent_frame_10msym",
    "backstop_silent_frame_100msym",
    "backstop_burst_without_verdict",
    "backstop_opened_by_missing",
    "backstop_meets_next_start",
    "backstop_meets_next_missing",
    "missing_closes_and_completes",
    "reset_mid_traffic",
]

# random tests drive symbols three to five cycles apart (100 Msym/s), so gaps can outlast the backstop
RANDOM = [
    "random_events",
    "random_tiny_frames",
    "random_long_stalls",
    "random_backstop",
    "random_backstop_meets_token",
    "random_ready_high",
]


def run_dil(testcase):
    run("dil/bench", "bgl_deinterleaver", SOURCES, HERE / "dil_tests.py", testcase)


@pytest.mark.parametrize("testcase", DIRECTED)
def test_dil_directed(testcase):
    run_dil(testcase)


@pytest.mark.parametrize("testcase", RANDOM)
def test_dil_random(testcase):
    run_dil(testcase)
