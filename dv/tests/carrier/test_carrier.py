"""Carrier recovery and demapper bench (make test; make targets for the bandwidths)."""

from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
SOURCES = (file_list("common.f") + file_list("carrier.f") + file_list("dv/sva/carrier.f")
           + [ROOT / "dv" / "sva" / "bgl_saturate_cover.sv", HERE / "bgl_carrier_tb.sv"])
TESTS = ["lock_bpsk", "lock_qpsk", "lock_8psk", "hunt_order", "warm_seed", "sections", "rotation_exact",
         "step_compensation", "hold_and_blocked", "slip_through_uw", "esn0_m2m4", "loop_response",
         "reset_midstream", "lock_hysteresis", "weight_restart", "weight_fill", "weight_code_change",
         "weight_fade", "lock_unknown_order", "warm_seed_rate", "lock_steady", "gear_take_settled",
         "gear_give_back", "gear_hold_lowest", "frame_sync_hold"]
TARGETS = ["bandwidth_acquisition", "bandwidth_tracking", "lock_missed_default", "lock_missed_leave8",
           "lock_false_rates"]
CORDIC_SOURCES = file_list("common.f") + [ROOT / "rtl" / "common" / "bgl_cordic.sv",
                                           ROOT / "dv" / "sva" / "bgl_cordic_sva.sv"]


@pytest.mark.parametrize("testcase", TESTS)
def test_carrier(testcase):
    run("carrier/bench", "bgl_carrier_tb", SOURCES, HERE / "carrier_cocotb.py", testcase)


def test_cordic():
    run("carrier/cordic", "bgl_cordic", CORDIC_SOURCES, HERE / "cordic_cocotb.py", "cordic_accuracy",
        parameters={"USER_WIDTH": 16})


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGETS)
def test_carrier_target(testcase):
    run("carrier/bench", "bgl_carrier_tb", SOURCES, HERE / "carrier_cocotb.py", testcase)
