"""Path bench: bgl_demod_path from samples to tokens (make test; make targets for the acquisition times)."""

from pathlib import Path

import pytest

from bgl_sim import ROOT, file_list, run

HERE = Path(__file__).resolve().parent
UNITS = ["frontend.f", "acq.f", "timing.f", "carrier.f", "framing.f"]
SOURCES = (file_list("common.f") + [s for name in UNITS for s in file_list(name)]
           + [ROOT / "rtl" / "path" / "bgl_demod_path.sv", ROOT / "dv" / "sva" / "bgl_fifo_sva.sv"]
           + [s for name in UNITS for s in file_list(f"dv/sva/{name}")])

TESTS = ["cold_bpsk", "cold_qpsk", "cold_8psk", "cold_mixed_sparse", "mixed_20db", "weak_return_trial",
         "warm_step_tracking", "short_gap_settling", "cold_wrong_line_8psk",
         "cold_onset_late_8psk", "cold_onset_long_search_8psk"]
TARGETS = ["acquisition_bpsk_6db", "acquisition_qpsk_6db", "acquisition_8psk_6db"]


@pytest.mark.parametrize("testcase", TESTS)
def test_path(testcase):
    run("path", "bgl_demod_path", SOURCES, HERE / "path_cocotb.py", testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGETS)
def test_path_acquisition(testcase):
    run("path", "bgl_demod_path", SOURCES, HERE / "path_cocotb.py", testcase)
