"""Target measurements on the path (make evm, make implementation-loss); not run in CI."""

from pathlib import Path

import cocotb_tools.runner
import pytest

from bgl_sim import ROOT, file_list, run

HERE = Path(__file__).resolve().parent
UNITS = ["frontend.f", "acq.f", "timing.f", "carrier.f", "framing.f"]
SOURCES = (file_list("common.f") + [s for name in UNITS for s in file_list(name)]
           + [ROOT / "rtl" / "path" / "bgl_demod_path.sv", ROOT / "dv" / "sva" / "bgl_fifo_sva.sv"]
           + [s for name in UNITS for s in file_list(f"dv/sva/{name}")] + [HERE / "bgl_perf_tb.sv"])


def run_perf(testcase):
    # the machine is shared, so the simulator build compiles with two jobs
    jobs = cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    try:
        run("perf", "bgl_perf_tb", SOURCES, HERE / "perf_cocotb.py", testcase)
    finally:
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs


@pytest.mark.target
@pytest.mark.parametrize("case", ["evm_30db", "evm_30db_carrier_at_dc"])
def test_evm(case):
    run_perf(case)


@pytest.mark.target
@pytest.mark.parametrize("modulation", ["qpsk", "8psk"])
def test_implementation_loss(modulation):
    run_perf(f"implementation_loss_{modulation}")


@pytest.mark.target
def test_wrong_line_retry():
    run_perf("wrong_line_retry_8psk")
