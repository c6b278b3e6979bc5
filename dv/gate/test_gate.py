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
# The cocotb runner hands this process's sys.path to the simulator as its PYTHONPATH, so the folder of
# the test module must be on it.
sys.path.insert(0, str(CASES.parent))
TESTCASE = os.environ.get("BGL_GATE_TEST", "stream_dense")
CELL_LIBS = ["AO_RVT_SS_nldm_211120.lib.gz", "INVBUF_RVT_SS_nldm_220122.lib.gz", "OA_RVT_SS_nldm_211120.lib.gz",
             "SEQ_RVT_SS_nldm_220123.lib", "SIMPLE_RVT_SS_nldm_211120.lib.gz"]
MACROS = ["fakeram7_2048x39", "fakeregfile_128x64"]

# The model of half a million cells is cut into files and functions of bounded size for the two make
# jobs of the C++ compile. The stats file gives Verilator's peak memory by stage.
GATE_ARGS = ["--output-split", "10000", "--output-split-cfuncs", "1000", "--stats"]


def cell_libraries():
    """The RVT cell libraries that make synth maps to."""
    if "FLOW_HOME" not in os.environ:
        pytest.fail("FLOW_HOME must point to OpenROAD-flow-scripts")
    platform = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lib" / "NLDM"
    cells = [platform / f"asap7sc7p5t_{name}" for name in CELL_LIBS]
    missing = [str(path) for path in cells if not path.exists()]
    if missing:
        pytest.fail(f"Liberty files missing: {missing}")
    return cells


def inline_cells(out):
    """The netlist with every cell replaced by its Liberty function, which Verilator reads far
    more cheaply than half a million cell instances.

    The bench makes every signal of bgl_bdm public, which in a flat netlist is every net. The
    netlist module is therefore renamed and held in a bgl_bdm of ports alone.
    """
    command = [sys.executable, str(GATE / "inline_cells.py"), "--netlist", str(NETLIST), "--out", str(out),
               "--top", "bgl_bdm"]
    for macro in MACROS:
        command += ["--provided", macro]
    command += [str(path) for path in cell_libraries()]
    log = out.with_suffix(".log")
    with open(log, "w") as text:
        result = subprocess.run(command, stdout=text, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        pytest.fail(f"the cells of {NETLIST} could not be inlined, see {log}")


def test_gate_top():
    if not NETLIST.exists():
        pytest.fail(f"netlist {NETLIST} missing, run make synth first")
    out = BUILD / "gate" / "bgl_bdm_cells.v"
    out.parent.mkdir(parents=True, exist_ok=True)
    inline_cells(out)
    sources = [out] + [GATE / f"{macro}.sv" for macro in MACROS]
    run("gate/top", "bgl_bdm", sources, CASES, TESTCASE, extra_env={"BGL_NUM_PATHS": "1"}, extra_args=GATE_ARGS)
