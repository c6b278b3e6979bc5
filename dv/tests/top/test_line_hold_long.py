import sys
from pathlib import Path

import pytest

from top_run import run_top

HERE = Path(__file__).resolve().parent
CASES = HERE / "bdm_line_hold_long.py"

sys.path.insert(0, str(HERE.parent / "diversity"))
from div_run import run_diversity_top  # noqa: E402

ORDER = ["long_qpsk_reset_s21", "long_8psk_reset_s22", "order_in_frame_bpsk_8psk_s23", "order_in_frame_8psk_bpsk_s24",
         "order_in_frame_qpsk_bpsk_s25", "order_in_frame_bpsk_qpsk_s26"]
ACROSS = ["across_restart_bpsk_qpsk_s27", "across_restart_qpsk_8psk_s28", "across_enable_qpsk_8psk_s29",
          "across_enable_8psk_bpsk_s30", "across_warm_qpsk_8psk_s31", "across_warm_bpsk_qpsk_s32"]
LOW = [f"long_low_{label}_s{seed}" for label in ("bpsk_6db", "qpsk_8db5", "8psk_14db") for seed in range(41, 47)]
ENABLE = [f"enable_6787_{form}_s{seed}" for form in ("alternate", "then_bpsk") for seed in range(1, 7)]
ENABLE += [f"restart_6787_then_bpsk_s{seed}" for seed in (1, 2)]
ENABLE += [f"enable_6787_from_idle_{form}_s{seed}" for form in ("alternate", "then_bpsk") for seed in range(1, 4)]
RESUME = ["resume_bpsk_timing_reset_s81", "resume_bpsk_phase_reset_s82", "resume_qpsk_timing_reset_s83",
          "resume_bpsk_timing_framed_s84", "resume_bpsk_short_timing_reset_s85", "resume_qpsk_timing_late_reset_s86",
          "resume_bpsk_timing_late_reset_s87"]
NEAR_DC = ["near_dc_p0003_s71", "near_dc_m0006_s72"]
HEADER = ["header_bpsk_s61", "header_qpsk_s62", "header_8psk_s63"]
FADE = [f"fade_qpsk_framed_s{seed}" for seed in (51, 52, 53)]
FADE += [f"fade_bpsk_framed_s{seed}" for seed in (51, 52, 53, 57, 58, 59, 60)]
FADE += [f"fade_{label}_reset_s{seed}" for label in ("qpsk", "bpsk") for seed in (54, 55, 56)]


@pytest.mark.parametrize("testcase", ORDER + ACROSS + LOW + ENABLE + FADE + HEADER + NEAR_DC + RESUME)
def test_line_hold_long(testcase):
    run_top(CASES, testcase)


@pytest.mark.parametrize("testcase", ORDER + ACROSS + LOW + ENABLE + FADE + HEADER + NEAR_DC + RESUME)
def test_line_hold_long_diversity(testcase):
    run_diversity_top(CASES, testcase, extra_env={"BGL_NUM_PATHS": "2"})
