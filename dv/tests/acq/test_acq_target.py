"""Cold-acquisition time per modulation at Es/N0 6 dB (make targets)."""

from pathlib import Path

import pytest

from bgl_sim import ROOT, file_list, run

HERE = Path(__file__).parent


def checkers():
    sources = []
    for listing in sorted((ROOT / "dv" / "sva").glob("*.f")):
        for line in listing.read_text().splitlines():
            line = line.split("//")[0].strip()
            if line and not line.startswith("-f"):
                sources.append(ROOT / line)
    return sources


@pytest.mark.target
@pytest.mark.parametrize("testcase", ["cold_bpsk", "cold_qpsk", "cold_8psk"])
def test_cold_acquisition(testcase):
    run("acq_target", "bgl_bdm", file_list("bdm.f") + checkers(), HERE / "cocotb_target.py", testcase,
        parameters={"NUM_PATHS": 1})
