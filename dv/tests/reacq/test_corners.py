import sys
from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "diversity"))

from div_run import run_diversity_top  # noqa: E402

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

# the same corners on the shared diversity build (diversity/top::<test>): path 1 blocked later than
# path 0, both paths in a cold start, and one path blocked alone
DIVERSITY_TESTS = [
    "blockage_in_unique_word_staggered",
    "return_outside_window_staggered",
    "return_mid_payload_staggered",
    "warm_return_8psk_stored_order_staggered",
    "return_onto_selected_carrier_staggered",
    "drift_learned_then_long_gap_staggered",
    "timing_warm_rolloff_005_staggered",
    "timing_warm_rolloff_010_staggered",
    "timing_cold_rolloff_005_both_paths",
    "timing_cold_rolloff_010_both_paths",
    "blockage_in_unique_word_one_path",
    "return_mid_payload_one_path",
    "warm_return_8psk_stored_order_one_path",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_corner(testcase):
    run("top", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "corner_cocotb.py", testcase,
        parameters={"NUM_PATHS": 1})


@pytest.mark.parametrize("testcase", DIVERSITY_TESTS)
def test_corner_diversity(testcase):
    run_diversity_top(HERE / "corner_cocotb.py", testcase)
