import os
from pathlib import Path

import pytest

from bgl_sim import file_list, run
from warm_return_cocotb import SEEDS

HERE = Path(__file__).resolve().parent


# Seed 3 runs in make test, where its second return found nothing with one frame. The other
# seeds make up the measurement of 96 returns and run with the targets. The shared top build, so
# the ids are top::<test>.
CI_SEED = 3


@pytest.mark.parametrize("seed", [seed if seed == CI_SEED else pytest.param(seed, marks=pytest.mark.target)
                                  for seed in SEEDS])
def test_warm_return(seed):
    run("top", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "warm_return_cocotb.py",
        f"warm_return_8psk_s{seed}", parameters={"NUM_PATHS": 1})


# The same runs on a build that makes the search bins and the carrier loop public, for a trace of
# one seed (WARM_RETURN_SEED). Public signals keep Verilator from optimizing them, so the build is
# kept apart from the shared one.
@pytest.mark.target
def test_warm_return_trace():
    seed = int(os.environ.get("WARM_RETURN_SEED", "3"))
    run("top_warm_trace", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "warm_return_cocotb.py",
        f"warm_return_8psk_s{seed}", parameters={"NUM_PATHS": 1}, extra_env={"WARM_RETURN_TRACE": "1"},
        extra_args=[str(HERE / "warm_return_trace.vlt")])
