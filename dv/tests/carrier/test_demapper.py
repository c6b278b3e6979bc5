from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
SOURCES = (file_list("common.f") + file_list("carrier.f") + file_list("dv/sva/carrier.f")
           + [ROOT / "dv" / "sva" / "bgl_saturate_cover.sv"])
TESTS = ["demap_decision_edges", "demap_esn0_limits"]


@pytest.mark.parametrize("testcase", TESTS)
def test_demapper(testcase):
    run("carrier/demapper", "bgl_demapper", SOURCES, HERE / "demap_cocotb.py", testcase)
