"""Frame sync, UW correlator and Golay decoder benches (make test)."""

from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = file_list("common.f") + file_list("framing.f") + file_list("dv/sva/framing.f")

FRAME_SYNC_TESTS = ["lock_clean", "odd_ambiguity", "slip", "header_errors",
                    "modulation_change_header_fail", "lost_header_high_seq_bpsk", "lost_header_high_seq_8psk", "invalid_fields", "code_change_lost_first",
                    "missing_bursts", "flywheel_behind", "flywheel_longest", "flywheel_shortest",
                    "flywheel_coincide", "flywheel_limit", "restart_mid_burst", "restart_before_verdict", "long_latency",
                    "symbol_count_shift", "restart_at_last_byte", "restart_at_end", "long_hunt",
                    "crc_fail_after_hunt", "slip_before_missed_uw", "slip_before_missed_uw_hunt",
                    "missed_uw_then_restart", "blocked_uw_after_burst", "blocked_uw_inside_burst",
                    "blocked_uw_quality", "blocked_uw_threshold", "slip_before_blocked_uw",
                    "restart_after_blocked_verdict", "restart_before_verdict_low_quality",
                    "blocked_uw_depth_one", "hold_mid_payload", "hold_in_header", "hold_in_header_late",
                    "hold_before_verdict", "hold_after_missed_uw", "hold_to_end"]
UNIT_TESTS = [("bgl_golay_dec", "golay_cocotb", "golay_words"),
              ("bgl_uw_corr", "uw_corr_cocotb", "uw_hunt"),
              ("bgl_uw_corr", "uw_corr_cocotb", "uw_windows"),
              ("bgl_uw_corr", "uw_corr_cocotb", "uw_late_window"),
              ("bgl_frame_header", "header_cocotb", "header_late_start"),
              ("bgl_frame_payload", "payload_cocotb", "payload_late_start"),
              ("bgl_frame_payload", "payload_cocotb", "payload_walk")]


@pytest.mark.parametrize("testcase", FRAME_SYNC_TESTS)
def test_frame_sync(testcase):
    run("framing/frame_sync", "bgl_frame_sync", SOURCES, HERE / "framing_cocotb.py", testcase)


@pytest.mark.parametrize("toplevel,module,testcase", UNIT_TESTS)
def test_framing_unit(toplevel, module, testcase):
    run(f"framing/{toplevel}", toplevel, SOURCES, HERE / f"{module}.py", testcase)
