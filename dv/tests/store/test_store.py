from pathlib import Path

import pytest

from bgl_sim import ROOT, file_list, run

HERE = Path(__file__).resolve().parent
DESIGN = ROOT / "rtl" / "path" / "bgl_offset_store.sv"
CHECKER = ROOT / "dv" / "sva" / "bgl_offset_store_sva.sv"
COVER = ROOT / "dv" / "sva" / "bgl_store_cover.sv"

TESTS = [
    "store_reset_values",
    "store_learning",
    "store_default_interval",
    "store_extrapolation",
    "store_age_saturation",
    "store_confirm_rules",
    "store_register_access",
    "store_register_meets_confirm",
    "store_register_meets_update",
    "store_random_1",
    "store_random_2",
    "store_random_3",
    "store_timing_rate",
    "store_trust_interval",
    "store_trust_withdrawal",
    "store_gap_reanchor",
    "store_anchor_after_register_write",
    "store_drift_saturation",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_store(testcase):
    if not DESIGN.exists():
        pytest.fail(f"{DESIGN.relative_to(ROOT)} is missing")
    sources = file_list("common.f") + [DESIGN] + ([CHECKER] if CHECKER.exists() else []) + [COVER]
    run("store", "bgl_offset_store", sources, HERE / "store_cocotb.py", testcase)
