from pathlib import Path

import pytest

from bgl_sim import file_list, run
from reacq_cases import DIVERSITY, SINGLE

HERE = Path(__file__).resolve().parent


def run_case(name, paths):
    # the top-level tests' builds of the same configuration; the results keep their own build labels
    build = "top" if paths == 1 else "diversity/top"
    label = "reacq" if paths == 1 else "reacq_div"
    run(build, "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "reacq_cocotb.py", name,
        parameters={"NUM_PATHS": paths}, extra_env={"REACQ_PATHS": str(paths), "REACQ_BUILD": label})


@pytest.mark.target
@pytest.mark.parametrize("name", [case.name for case in SINGLE])
def test_reacquisition(name):
    run_case(name, 1)


@pytest.mark.target
@pytest.mark.parametrize("name", [case.name for case in DIVERSITY])
def test_reacquisition_diversity(name):
    run_case(name, 2)
