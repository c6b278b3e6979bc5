"""Unit benches of the FFT, the frequency search and the acquisition controller."""

from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).parent


def sources():
    return (file_list("common.f") + file_list("acq.f") + file_list("dv/sva/acq.f")
            + [HERE.resolve().parents[1] / "sva" / "bgl_saturate_cover.sv"])


FFT_TESTS = ["fft_noise_dense", "fft_noise_sparse", "fft_tones", "fft_overload"]


@pytest.mark.parametrize("testcase", FFT_TESTS)
def test_fft(testcase):
    run("acq_fft", "bgl_fft256", sources(), HERE / "cocotb_fft.py", testcase)


SEARCH_TESTS = ["search_bpsk", "search_qpsk", "search_bpsk_m2", "search_8psk_6db", "search_8psk_15db",
                "search_sparse", "search_noise", "search_warm", "search_restart", "search_in_range",
                "search_after_gap", "search_alternate_8psk", "search_alternate_qpsk", "search_alternate_outside",
                "search_alternate_wide", "search_alternate_wide_qpsk", "search_alternate_sparse", "search_not_alternating",
                "search_warm_second_frame"]


@pytest.mark.parametrize("testcase", SEARCH_TESTS)
def test_search(testcase):
    run("acq_search", "bgl_freq_search", sources(), HERE / "cocotb_search.py", testcase)


def test_search_level():
    run("acq_search", "bgl_freq_search", sources(), HERE / "cocotb_search_level.py", "search_level_step")


def test_seq_sqrt():
    run("acq_sqrt", "bgl_seq_sqrt", sources(), HERE / "cocotb_sqrt.py", "sqrt_values")


CTRL_TESTS = ["ctrl_cold", "ctrl_blockage", "ctrl_trials", "ctrl_retry_m8", "ctrl_retry_m4",
              "ctrl_restart_disable", "ctrl_step_delay", "ctrl_warm_order", "ctrl_store_confirm",
              "ctrl_carrier_select", "ctrl_retry_flapping", "ctrl_timing_rate", "ctrl_settle_run_out",
              "ctrl_trial_run_out", "ctrl_blocked_in_search", "ctrl_carrier_change", "ctrl_short_gap_settling",
              "ctrl_warm_window_lock", "ctrl_seed_form", "ctrl_seed_form_retry", "ctrl_warm_orders",
              "ctrl_cold_alternation", "ctrl_cold_order", "ctrl_warm_lock_wait",
              "ctrl_gap_from_lock", "ctrl_line_timer", "ctrl_line_timer_m8", "ctrl_line_confirmed",
              "ctrl_first_sample", "ctrl_disable_locks", "ctrl_line_held", "ctrl_line_held_lock_loss",
              "ctrl_line_check_off", "ctrl_header_busy", "ctrl_line_back", "ctrl_line_judged",
              "ctrl_line_off_twice", "ctrl_line_framed_lock_loss", "ctrl_line_back_restart",
              "ctrl_resume_judging", "ctrl_line_reseed_missed", "ctrl_search_reading", "ctrl_search_reading_m4"]
# cocotb_ctrl.py states the same delays
CTRL_PARAMETERS = {"STEP_DELAY_SAMPLES": 6, "STEP_DELAY_CYCLES": 3}


@pytest.mark.parametrize("testcase", CTRL_TESTS)
def test_ctrl(testcase):
    run("acq_ctrl", "bgl_acq_ctrl", sources(), HERE / "cocotb_ctrl.py", testcase, parameters=CTRL_PARAMETERS)


LINE_CHECK_TESTS = ["line_check_carrier", "line_check_alias", "line_check_threshold", "line_check_levels",
                    "line_check_gaps", "line_check_clear", "line_check_search", "line_check_search_short",
                    "line_check_search_startup"]
# verdict rates over a few blocks in CI and over 300 blocks in make regress
LINE_CHECK_RATES = [f"rate_{name}_{esn0}db" for name in ("bpsk_carrier", "qpsk_carrier", "qpsk_carrier_m8",
                                                        "8psk_carrier", "8psk_alias", "qpsk_alias_m8", "qpsk_alias")
                    for esn0 in (6, 22)]
LINE_CHECK_CI_RATES = ["rate_qpsk_carrier_6db", "rate_8psk_alias_22db"]
LINE_CHECK_REGRESS_BLOCKS = 300


@pytest.mark.parametrize("testcase", LINE_CHECK_TESTS + LINE_CHECK_CI_RATES)
def test_line_check(testcase):
    run("acq_line_check", "bgl_acq_line_check", sources(), HERE / "cocotb_line_check.py", testcase)


# in make regress only (dv/tests/conftest.py)
@pytest.mark.parametrize("testcase", LINE_CHECK_RATES)
def test_line_check_rate(testcase):
    run("acq_line_check", "bgl_acq_line_check", sources(), HERE / "cocotb_line_check.py", testcase,
        extra_env={"LINE_CHECK_BLOCKS": str(LINE_CHECK_REGRESS_BLOCKS)})
