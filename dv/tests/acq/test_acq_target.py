"""Cold-acquisition time per modulation at Es/N0 6 dB (make targets)."""

from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).parent


@pytest.mark.target
@pytest.mark.parametrize("testcase", ["cold_bpsk", "cold_qpsk", "cold_8psk"])
def test_cold_acquisition(testcase):
    run("top", "bgl_bdm", file_list("bdm.f") + file_list("dv/sva/all.f"), HERE / "cocotb_target.py", testcase,
        parameters={"NUM_PATHS": 1})
