from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent

# the shared top build, so the ids are top::<test>
TESTS = ["warm_return_drifting_qpsk", "warm_return_dead_gap_qpsk", "warm_return_prediction_high",
         "warm_return_prediction_low"] + [f"warm_return_pull_in_s{seed}" for seed in range(4)]
PULL_IN_SEEDS = 12


@pytest.mark.parametrize("testcase", TESTS)
def test_gear(testcase):
    run("top", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "gear_cocotb.py", testcase,
        parameters={"NUM_PATHS": 1})


# The same cases on a build that makes the carrier loop, its lock windows and its gear public, to log
# the frequency left when the tracking gear is taken. Public signals keep Verilator from optimizing
# them, so the build is kept apart from the shared one.
@pytest.mark.target
@pytest.mark.parametrize("testcase", TESTS[:4] + [f"warm_return_pull_in_s{seed}" for seed in range(PULL_IN_SEEDS)])
def test_gear_trace(testcase):
    run("top_gear_trace", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "gear_cocotb.py",
        testcase, parameters={"NUM_PATHS": 1}, extra_args=[str(HERE / "gear_trace.vlt")])
