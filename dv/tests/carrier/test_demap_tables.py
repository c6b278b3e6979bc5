from pathlib import Path

import pytest

from bgl_sim import run

HERE = Path(__file__).resolve().parent
RTL = HERE.parents[2] / "rtl" / "path"

TABLES = [("bgl_demap_log2_rom", "log2_table"), ("bgl_demap_logsin_rom", "log_sine_table")]


@pytest.mark.parametrize("toplevel,testcase", TABLES)
def test_demap_table(toplevel, testcase):
    run(f"carrier/{toplevel}", toplevel, [RTL / f"{toplevel}.sv"], HERE / "demap_tables_cocotb.py", testcase)
