from pathlib import Path

import pytest

from bgl_sim import ROOT, file_list, run

CASES = Path(__file__).with_name("bdm_cases.py")

# about five minutes of simulation together at the present speed of the build
TESTS = [
    "register_reset_values",
    "register_access",
    "stream_dense",
    "stream_sparse",
    "missing_burst",
    "code_change_drain",
    "invalid_header_fields",
    "header_fail_on_modulation_change",
    "reset_mid_traffic",
]

# longer streams, the blockage path and further framing cases, run with pytest -m target
TARGET_TESTS = [
    "stream_dense_long",
    "stream_sparse_long",
    "blocked_burst",
    "lost_burst_zero_at_code_change",
]


def checker_sources(listing=ROOT / "dv" / "sva" / "all.f"):
    """Checkers and bind files of every unit (paths from the repository root, -f nests)."""
    sources = []
    for line in listing.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            sources += checker_sources(ROOT / line[3:].strip())
        elif line:
            sources.append(ROOT / line)
    return sources


def run_top(testcase):
    run("top", "bgl_bdm", file_list("bdm.f") + checker_sources(), CASES, testcase,
        parameters={"NUM_PATHS": 1})


@pytest.mark.parametrize("testcase", TESTS)
def test_top(testcase):
    run_top(testcase)


@pytest.mark.target
@pytest.mark.parametrize("testcase", TARGET_TESTS)
def test_top_long(testcase):
    run_top(testcase)
