from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("dil.f") + file_list("dv/sva/dil.f")

# directed tests run with the backstop of the lowest symbol rate (400 cycles a symbol)
DIRECTED = [
    "basic_frames",
    "throughput_bank_swap",
    "burst_events",
    "last_burst_verdict",
    "code_change_first_burst_lost",
    "code_change_while_draining",
    "overflow_drops_whole_frame",
    "backstop_closes_silent_frame",
    "reset_mid_traffic",
]

# random tests count the backstop at one cycle a symbol, so gaps can outlast it
RANDOM = [
    "random_events",
    "random_tiny_frames",
    "random_long_stalls",
    "random_backstop",
    "random_ready_high",
]


def run_dil(name, testcase, symbol_cycles):
    run(
        name,
        "bgl_deinterleaver",
        SOURCES,
        HERE / "dil_tests.py",
        testcase,
        parameters={"SYMBOL_CYCLES": symbol_cycles},
        extra_env={"DIL_SYMBOL_CYCLES": str(symbol_cycles)},
    )


@pytest.mark.parametrize("testcase", DIRECTED)
def test_dil_directed(testcase):
    run_dil("dil/default", testcase, 400)


@pytest.mark.parametrize("testcase", RANDOM)
def test_dil_random(testcase):
    run_dil("dil/fast", testcase, 1)
