from pathlib import Path

import pytest

from bgl_sim import run
from test_path import SOURCES

HERE = Path(__file__).resolve().parent

# blocked-UW verdicts at the lowest Es/N0 of each modulation and 3 dB below it
CASES = ["verdict_bpsk_6db", "verdict_bpsk_3db", "verdict_qpsk_8p5db", "verdict_qpsk_5p5db", "verdict_8psk_14db",
         "verdict_8psk_11db"]


@pytest.mark.target
@pytest.mark.parametrize("testcase", CASES)
def test_path_verdict(testcase):
    run("path", "bgl_demod_path", SOURCES, HERE / "verdict_cocotb.py", testcase)


@pytest.mark.parametrize("testcase", ["lock_blocked_uw_bpsk_6db", "lock_blocked_uw_qpsk_8p5db"])
def test_path_lock_blocked_uw(testcase):
    run("path", "bgl_demod_path", SOURCES, HERE / "verdict_cocotb.py", testcase)
