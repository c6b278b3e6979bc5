import os
import subprocess
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))

from bgl_sim import BUILD, run  # noqa: E402

GATE = Path(__file__).resolve().parent
NETLIST = Path(os.environ.get("BGL_GATE_NETLIST", BUILD / "synth" / "bgl_bdm" / "bgl_bdm.v"))
CASES = DV / "tests" / "top" / "bdm_cases.py"
TESTCASE = os.environ.get("BGL_GATE_TEST", "stream_dense")
CELL_LIBS = ["AO_RVT_SS_nldm_211120.lib.gz", "INVBUF_RVT_SS_nldm_220122.lib.gz", "OA_RVT_SS_nldm_211120.lib.gz",
             "SEQ_RVT_SS_nldm_220123.lib", "SIMPLE_RVT_SS_nldm_211120.lib.gz"]
MACRO_LIBS = ["fakeram7_2048x39.lib", "fakeregfile_128x64.lib"]


def liberty_files():
    """The RVT cell libraries that make synth maps to, and the macro libraries."""
    if "FLOW_HOME" not in os.environ:
        pytest.fail("FLOW_HOME must point to OpenROAD-flow-scripts")
    platform = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lib" / "NLDM"
    cells = [platform / f"asap7sc7p5t_{name}" for name in CELL_LIBS]
    macros = [platform / name for name in MACRO_LIBS]
    missing = [str(path) for path in cells + macros if not path.exists()]
    if missing:
        pytest.fail(f"Liberty files missing: {missing}")
    return cells, macros


def flatten(out):
    cells, macros = liberty_files()
    env = dict(os.environ, BGL_GATE_TOP="bgl_bdm", BGL_GATE_NETLIST=str(NETLIST), BGL_GATE_OUT=str(out),
               BGL_CELL_LIBS=" ".join(map(str, cells)), BGL_MACRO_LIBS=" ".join(map(str, macros)))
    log = out.with_suffix(".log")
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-c", str(GATE / "flatten.tcl")], env=env)
    if result.returncode != 0 or not out.exists():
        pytest.fail(f"yosys could not flatten {NETLIST}, see {log}")


def test_gate_top():
    if not NETLIST.exists():
        pytest.fail(f"netlist {NETLIST} missing, run make synth first")
    out = BUILD / "gate" / "bgl_bdm_flat.v"
    out.parent.mkdir(parents=True, exist_ok=True)
    flatten(out)
    sources = [out, GATE / "fakeram7_2048x39.sv", GATE / "fakeregfile_128x64.sv"]
    run("gate/top", "bgl_bdm", sources, CASES, TESTCASE, extra_env={"BGL_NUM_PATHS": "1"})
