from pathlib import Path

import pytest

from bgl_sim import run
from test_path import SOURCES

HERE = Path(__file__).resolve().parent

TESTS = ["rolloff_005_cold", "rolloff_010_cold", "rolloff_005_warm", "rolloff_010_warm"]


@pytest.mark.parametrize("testcase", TESTS)
def test_path_rolloff(testcase):
    run("path", "bgl_demod_path", SOURCES, HERE / "path_rolloff_cocotb.py", testcase)


# run by make acquisition
@pytest.mark.target
def test_acquisition_8psk_sweep():
    run("path", "bgl_demod_path", SOURCES, HERE / "path_rolloff_cocotb.py", "acquisition_8psk_sweep")
