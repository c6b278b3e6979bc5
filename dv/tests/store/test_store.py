from pathlib import Path

import pytest

from cocotb_tools.runner import get_results

from bgl_sim import COVERAGE, COVERAGE_ARGS, ROOT, build, file_list, run

HERE = Path(__file__).resolve().parent
DESIGN = ROOT / "rtl" / "path" / "bgl_offset_store.sv"
UNITS = [ROOT / "rtl" / "path" / name for name in ("bgl_seq_divider.sv", "bgl_store_limit.sv")]
CHECKER = ROOT / "dv" / "sva" / "bgl_offset_store_sva.sv"
COVER = ROOT / "dv" / "sva" / "bgl_store_cover.sv"

TESTS = [
    "store_reset_values",
    "store_learning",
    "store_default_interval",
    "store_extrapolation",
    "store_stale_boundary",
    "store_stale_wrap",
    "store_error_bound",
    "store_error_change",
    "store_order_set",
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
    "store_drift_hold",
    "store_anchor_after_register_write",
    "store_drift_saturation",
    "store_dense_ticks",
    "store_lock_at_interval_tick",
    "store_skipped_interval",
]


def sources():
    if not DESIGN.exists():
        pytest.fail(f"{DESIGN.relative_to(ROOT)} is missing")
    return file_list("common.f") + UNITS + [DESIGN] + ([CHECKER] if CHECKER.exists() else []) + [COVER]


@pytest.mark.parametrize("testcase", TESTS)
def test_store(testcase):
    run("store", "bgl_offset_store", sources(), HERE / "store_cocotb.py", testcase)


def cover_count(data, point):
    counts = [int(line.rsplit(" ", 1)[1]) for line in data.read_text(errors="replace").splitlines()
              if line.startswith("C '") and f"\x01o\x02{point}\x01" in line]
    if len(counts) != 1:
        pytest.fail(f"{data.name}: {len(counts)} points named {point}")
    return counts[0]


def test_store_cover_from_reset():
    """A saturate_o left set by the random initial state must not hit the drift saturation point.
    The run has a coverage build of its own, instrumented test run or not, and its data stay out of
    the merged report."""
    testcase = "store_cover_before_reset"
    runner, build_dir = build("store_cover", "bgl_offset_store", sources(),
                              extra_args=() if COVERAGE else COVERAGE_ARGS)
    data = build_dir / f"{testcase}.dat"
    results = build_dir / f"results_{testcase}.xml"
    data.unlink(missing_ok=True)
    results.unlink(missing_ok=True)
    try:
        runner.test(test_module="store_cocotb", hdl_toplevel="bgl_offset_store", testcase=testcase, seed=1,
                    build_dir=build_dir, test_dir=build_dir / f"run_{testcase}",
                    plusargs=["+verilator+rand+reset+2", "+verilator+seed+1", f"+verilator+coverage+file+{data}"],
                    test_args=["--coverage-per-instance"],
                    extra_env={"PYTHONPATH": f"{ROOT / 'dv'}:{HERE}",
                               "COCOTB_REWRITE_ASSERTION_FILES": "store_cocotb.py"},
                    results_xml=str(results))
    except SystemExit:
        # the runner exits on a failed test under pytest; the results file says which
        pass
    if not results.exists():
        pytest.fail(f"{testcase}: the simulation left no results")
    total, failed = get_results(results)
    if failed or total == 0:
        pytest.fail(f"{testcase}: {failed} of {total} cocotb tests failed")
    if not data.exists():
        pytest.fail(f"{testcase}: the simulation wrote no coverage data")
    hits = cover_count(data, "drift_saturated")
    assert hits == 0, f"drift_saturated hit {hits} times by a flag set before the first reset"
