"""Ingest, derotator and matched-filter benches (make test; the spur target by make targets)."""

from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
RTL = file_list("common.f") + file_list("frontend.f")
SVA_DIR = Path(__file__).resolve().parents[2] / "sva"
SVA = {unit: [SVA_DIR / f"bgl_{unit}_sva.sv"] for unit in ("derotator", "matched_filter")}
SVA["ingest"] = [SVA_DIR / "bgl_ingest_blockage_sva.sv", SVA_DIR / "bgl_ingest_sva.sv"]
for checkers in SVA.values():
    checkers.append(SVA_DIR / "bgl_saturate_cover.sv")

DEROTATOR_TESTS = ["derot_exact", "derot_ingest_outputs", "derot_latency", "derot_spurs"]
MF_TESTS = ["mf_rolloff_005", "mf_rolloff_010", "mf_rolloff_020", "mf_rolloff_035", "mf_switch", "mf_scaling"]
INGEST_TESTS = ["ingest_model_match", "ingest_hysteresis", "ingest_reload", "ingest_trial", "ingest_hold",
                "ingest_alignment", "ingest_agc", "ingest_dc", "ingest_dc_startup", "ingest_dc_decisions",
                "ingest_dc_gear_once"]


# The cocotb runner refuses a relative results file under pytest, so each
# test hides the variable that tells it so.
@pytest.mark.parametrize("testcase", INGEST_TESTS)
def test_ingest(testcase):
    run("frontend/ingest", "bgl_ingest", RTL + SVA["ingest"], HERE / "tb_ingest.py", testcase)


@pytest.mark.parametrize("testcase", DEROTATOR_TESTS)
def test_derotator(testcase):
    run("frontend/derotator", "bgl_derotator", RTL + SVA["derotator"], HERE / "tb_derotator.py", testcase)


@pytest.mark.target
def test_derotator_spurs_long():
    """make targets: worst NCO spur over eight FCWs of 65536 samples."""
    run("frontend/derotator", "bgl_derotator", RTL + SVA["derotator"], HERE / "tb_derotator.py",
        "derot_spurs_long")


@pytest.mark.parametrize("testcase", MF_TESTS)
def test_matched_filter(testcase):
    run("frontend/matched_filter", "bgl_matched_filter", RTL + SVA["matched_filter"],
        HERE / "tb_matched_filter.py", testcase)
