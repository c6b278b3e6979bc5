from pathlib import Path

import pytest

from top_run import run_top

REGISTERS = Path(__file__).with_name("bdm_registers.py")

TESTS = [
    "write_data_before_address",
    "status_after_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_registers(testcase):
    run_top(REGISTERS, testcase)
