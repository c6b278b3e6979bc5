from pathlib import Path

import pytest

from top_run import run_top
from warm_cases import WARM_CASES

WARM = Path(__file__).with_name("bdm_warm_quality.py")


def cases():
    for case, fields in WARM_CASES.items():
        for seed in fields["seeds"]:
            name = f"{case}_s{seed}"
            yield name if seed in fields["ci_seeds"] else pytest.param(name, marks=pytest.mark.target)


@pytest.mark.parametrize("testcase", list(cases()))
def test_warm_quality(testcase):
    run_top(WARM, testcase)
