import os
from pathlib import Path

import pytest

from bgl_sim import file_list, run
from reacq_cases import BUILDS, RUNS

HERE = Path(__file__).resolve().parent


def run_case(name, paths):
    # the top-level tests' builds of the same configuration; the results keep their own build labels
    build = "top" if paths == 1 else "diversity/top"
    run(build, "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "reacq_cocotb.py", name,
        parameters={"NUM_PATHS": paths}, extra_env={"REACQ_PATHS": str(paths), "REACQ_BUILD": BUILDS[paths]})


# both builds interleaved, so that a worker pool keeps both builds going
@pytest.mark.target
@pytest.mark.parametrize("paths,name", [(paths, case.name) for paths, case in RUNS],
                         ids=[f"{BUILDS[paths]}-{case.name}" for paths, case in RUNS])
def test_reacquisition(paths, name):
    run_case(name, paths)


# One return of one case (REACQ_TRACE_CASE, REACQ_TRACE_GAP, REACQ_TRACE_PATHS and REACQ_TRACE_PATH) with
# the path's internal signals logged per cycle from the end of the gap, on a build that makes them
# public and is kept apart from the shared one. By default the first return of qpsk_r020_100m_s1.
@pytest.mark.target
def test_reacquisition_trace():
    name = os.environ.get("REACQ_TRACE_CASE", "qpsk_r020_100m_s1")
    paths = int(os.environ.get("REACQ_TRACE_PATHS", "1"))
    build = "top_reacq_trace" if paths == 1 else "diversity/top_reacq_trace"
    run(build, "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "reacq_trace_cocotb.py",
        f"trace_{name}", parameters={"NUM_PATHS": paths}, extra_args=[str(HERE / "reacq_trace.vlt")])


# A whole stress-drift run (REACQ_TRACE_CASE, REACQ_TRACE_PATHS) with every offset store write, trust
# change, confirm and blockage edge of each path logged, on the trace build.
@pytest.mark.target
def test_store_trace():
    name = os.environ.get("REACQ_TRACE_CASE", "qpsk_r020_1m_s1_stress")
    paths = int(os.environ.get("REACQ_TRACE_PATHS", "2"))
    build = "top_reacq_trace" if paths == 1 else "diversity/top_reacq_trace"
    run(build, "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "reacq_trace_cocotb.py",
        f"trace_store_{name}", parameters={"NUM_PATHS": paths}, extra_args=[str(HERE / "reacq_trace.vlt")],
        extra_env={"REACQ_PATHS": str(paths), "REACQ_TRACE_PATHS": str(paths),
                   "REACQ_BUILD": f"store_trace_{BUILDS[paths]}"})
