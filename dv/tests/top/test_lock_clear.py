import sys
from pathlib import Path

import pytest

from top_run import run_top

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "diversity"))

from div_run import run_diversity_top  # noqa: E402

CASES = Path(__file__).with_name("lock_clear_cocotb.py")


@pytest.mark.parametrize("testcase", ["lock_clear_single", "lock_clear_single_sparse"])
def test_lock_clear(testcase):
    run_top(CASES, testcase)


def test_lock_clear_diversity():
    run_diversity_top(CASES, "lock_clear_diversity")


# about a minute and a half of sparse samples, run with the targets
@pytest.mark.target
def test_lock_clear_diversity_sparse():
    run_diversity_top(CASES, "lock_clear_diversity_sparse")
