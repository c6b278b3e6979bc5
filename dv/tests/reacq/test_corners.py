from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent

# each about a minute or less; the shared top build, so the ids are top::<test>
TESTS = [
    "blockage_in_unique_word",
    "return_outside_window",
    "return_mid_payload",
    "warm_return_8psk_stored_order",
    "return_onto_selected_carrier",
    "drift_learned_then_long_gap",
    "timing_cold_rolloff_005",
    "timing_cold_rolloff_010",
    "timing_warm_rolloff_005",
    "timing_warm_rolloff_010",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_corner(testcase):
    run("top", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "corner_cocotb.py", testcase,
        parameters={"NUM_PATHS": 1})
