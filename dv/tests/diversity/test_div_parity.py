import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
TOP = HERE.parent / "top"
INTEGRITY = HERE.parent / "integrity"

# the runner hands this process's sys.path to the simulator, so the top and integrity cases are found there too
for folder in (TOP, INTEGRITY):
    if str(folder) not in sys.path:
        sys.path.append(str(folder))

from div_run import run_diversity_top  # noqa: E402
from top_run import run_top  # noqa: E402

CASES = HERE / "div_parity_cases.py"

TESTS = [
    "stream_dense_skewed",
    "stream_sparse_skewed",
    "missing_burst_one_path",
    "missing_burst_both_paths",
    "invalid_header_fields_one_path",
    "header_fail_on_modulation_change_one_path",
    "register_reset_values",
    "register_access",
    "write_data_before_address",
    "status_after_traffic",
    "report_fifo_full",
    "cycle_slips_both_paths",
    "first_burst_after_restart",
    "first_burst_after_cold_return_one_path",
    "blocked_burst_both_paths",
    "lost_burst_zero_at_code_change_both_paths",
]

# every code of the mix, over three minutes each, run with pytest -m target
TARGET_TESTS = [
    "stream_dense_long_skewed",
    "stream_sparse_long_skewed",
]

# single-path cases whose bench drives both paths with the same samples and checks each path
SHARED = [
    (TOP / "bdm_stats.py", "saturation_overdrive"),
    (TOP / "bdm_directed.py", "register_races"),
    (TOP / "bdm_directed.py", "write_effect_cycle"),
    (TOP / "bdm_directed.py", "strobe_insert_mid_codeword"),
    (TOP / "bdm_directed.py", "strobe_skip_mid_codeword"),
    (TOP / "bdm_write_order.py", "address_ahead_of_data"),
    (TOP / "bdm_write_order.py", "response_held"),
    (TOP / "bdm_write_order.py", "random_channel_timing"),
    (INTEGRITY / "integrity_cases.py", "silent_frame_backstop"),
]

# the same for the reacquisition and eighth-power search cases, run with pytest -m target
SHARED_TARGETS = [
    (TOP / "bdm_directed.py", "first_burst_after_blockage"),
    (TOP / "bdm_directed.py", "warm_return_into_8psk"),
    (TOP / "bdm_directed.py", "warm_return_timing_step_8psk"),
    (TOP / "bdm_directed.py", "weaker_return_after_blockage"),
    (TOP / "bdm_directed.py", "m_acq_8_two_lines"),
]


@pytest.mark.parametrize("testcase", TESTS)
def test_div_parity(testcase):
    run_diversity_top(CASES, testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGET_TESTS)
def test_div_parity_long(testcase):
    run_diversity_top(CASES, testcase)


@pytest.mark.parametrize("module, testcase", SHARED, ids=[case for _, case in SHARED])
def test_div_shared(module, testcase):
    run_top(module, testcase, num_paths=2)


@pytest.mark.target
@pytest.mark.parametrize("module, testcase", SHARED_TARGETS, ids=[case for _, case in SHARED_TARGETS])
def test_div_shared_long(module, testcase):
    run_top(module, testcase, num_paths=2)
