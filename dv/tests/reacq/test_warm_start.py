import sys
from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "diversity"))

from div_run import run_diversity_top  # noqa: E402

# the shared top builds, so the ids are top::<test> and diversity/top::<test>_staggered
SHORT = ["cold_after_warm_fail", "cold_after_warm_fail_one_frame", "warm_return_qpsk_on_8psk_entry",
         "warm_return_8psk_on_mixed_entry", "return_8psk_mod8_line", "qpsk_return_after_8psk_header",
         "psk8_return_after_8psk_header", "blockage_inside_relock", "gap_between_phase_gap_and_gap",
         "false_lock_inside_window"]
# two 1.5 s gaps, 3,000,000 cycles of ticks
LONG = ["two_long_gaps"]


def run_single(testcase):
    run("top", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "warm_start_cocotb.py", testcase,
        parameters={"NUM_PATHS": 1})


@pytest.mark.parametrize("testcase", SHORT)
def test_warm_start(testcase):
    run_single(testcase)


@pytest.mark.parametrize("testcase", SHORT)
def test_warm_start_diversity(testcase):
    run_diversity_top(HERE / "warm_start_cocotb.py", f"{testcase}_staggered")


@pytest.mark.target
@pytest.mark.parametrize("testcase", LONG)
def test_warm_start_long(testcase):
    run_single(testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", LONG)
def test_warm_start_long_diversity(testcase):
    run_diversity_top(HERE / "warm_start_cocotb.py", f"{testcase}_staggered")
