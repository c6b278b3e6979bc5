import json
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
from top_run import run_top  # noqa: E402

TESTCASE = os.environ.get("BGL_GATE_TEST", "stream_dense")
CELL_LIBS = ["AO_RVT_SS_nldm_211120.lib.gz", "INVBUF_RVT_SS_nldm_220122.lib.gz", "OA_RVT_SS_nldm_211120.lib.gz",
             "SEQ_RVT_SS_nldm_220123.lib", "SIMPLE_RVT_SS_nldm_211120.lib.gz"]
MACROS = ["fakeram7_2048x39", "fakeregfile_128x64"]

# The model of half a million cells is cut into files and functions of bounded size for the two make
# jobs of the C++ compile. The stats file gives Verilator's peak memory by stage.
GATE_ARGS = ["--output-split", "10000", "--output-split-cfuncs", "1000", "--stats"]

# The runner lets the caller's environment override the variables it is given, so a BGL_BEAT_RECORD
# set outside would send both runs to one file. It is removed here.
os.environ.pop("BGL_BEAT_RECORD", None)
GATE_BUILD = BUILD / "gate"
STREAMS = ("data", "report")
FIELDS = ("tdata", "tuser", "tlast")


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


def record_path(side):
    return GATE_BUILD / f"beats_{TESTCASE}_{side}.jsonl"


def run_rtl(record):
    """The test on the ordinary top-level build, its output beats written to record."""
    record.unlink(missing_ok=True)
    run_top(CASES, TESTCASE, extra_env={"BGL_BEAT_RECORD": str(record)})


def run_netlist(record):
    """The test on the netlist with its cells inlined, its output beats written to record."""
    record.unlink(missing_ok=True)
    out = GATE_BUILD / "bgl_bdm_cells.v"
    inline_cells(out)
    sources = [out] + [GATE / f"{macro}.sv" for macro in MACROS]
    run("gate/top", "bgl_bdm", sources, CASES, TESTCASE,
        extra_env={"BGL_NUM_PATHS": "1", "BGL_BEAT_RECORD": str(record)}, extra_args=GATE_ARGS)


def read_record(path, side):
    """The beats of each stream of one run as (tdata, tuser, tlast, time_ns) lists.

    A missing or unreadable record, or a stream with no beat, fails.
    """
    if not path.exists():
        pytest.fail(f"the {side} run left no beat record {path}")
    beats = {stream: [] for stream in STREAMS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        try:
            beat = json.loads(line)
            beats[beat["stream"]].append(tuple(beat[field] for field in FIELDS + ("time_ns",)))
        except (ValueError, KeyError, TypeError) as error:
            pytest.fail(f"{side} beat record {path} line {number} unreadable ({error!r}): {line[:120]}")
    empty = [stream for stream in STREAMS if not beats[stream]]
    if empty:
        pytest.fail(f"{side} beat record {path} has no beat of the {' and '.join(empty)} stream")
    return beats


def describe(beat):
    if beat is None:
        return "no beat"
    tdata, tuser, tlast, time_ns = beat
    text = f"tdata {tdata:#x}" if isinstance(tdata, int) else f"tdata {tdata}"
    if tuser is not None:
        text += f" tuser {tuser:#08x}" if isinstance(tuser, int) else f" tuser {tuser}"
    return text + f" tlast {tlast} at {time_ns:.1f} ns"


def record_differences(reference, candidate, names=("RTL", "netlist")):
    """Per stream, the first beat whose TDATA, TUSER or TLAST differ, then any difference in length."""
    differences = []
    for stream in STREAMS:
        first, second = reference[stream], candidate[stream]
        for index in range(max(len(first), len(second))):
            one = first[index] if index < len(first) else None
            other = second[index] if index < len(second) else None
            if one is None or other is None or one[:3] != other[:3]:
                differences.append(f"{stream} beat {index}: {names[0]} {describe(one)}, {names[1]} {describe(other)}")
                break
        if len(first) != len(second):
            differences.append(f"{stream} stream: {names[0]} {len(first)} beats, {names[1]} {len(second)} beats")
    return differences


def compare_records(reference_path, candidate_path, names=("RTL", "netlist")):
    reference = read_record(reference_path, names[0])
    candidate = read_record(candidate_path, names[1])
    differences = record_differences(reference, candidate, names)
    if differences:
        pytest.fail("; ".join(differences))
    return {stream: len(reference[stream]) for stream in STREAMS}


def test_gate_top():
    if not NETLIST.exists():
        pytest.fail(f"netlist {NETLIST} missing, run make synth first")
    cell_libraries()
    GATE_BUILD.mkdir(parents=True, exist_ok=True)
    rtl = record_path("rtl")
    netlist = record_path("netlist")
    run_rtl(rtl)
    read_record(rtl, "RTL")

    # A netlist run that fails its scoreboard is still compared, because the first differing
    # beat is the quickest lead to the cause.
    try:
        run_netlist(netlist)
    except pytest.fail.Exception as failure:
        try:
            compare_records(rtl, netlist)
        except pytest.fail.Exception as difference:
            pytest.fail(f"{failure}\n{difference}")
        raise
    counts = compare_records(rtl, netlist)
    print(f"netlist and RTL agree on {counts['data']} data beats and {counts['report']} report beats")
