import fcntl
import json
from pathlib import Path

import pytest

from div_run import run_diversity_top

CASES = Path(__file__).with_name("div_gain_cases.py")
RESULTS = Path(__file__).resolve().parents[3] / "build" / "div_gain"

# the Es/N0 pairs of div_gain_cases.PAIRS, in table order
PAIRS = ["qpsk_7_7", "qpsk_7_9", "qpsk_6_10", "psk8_12_12", "psk8_11_14"]

RUN_LABELS = ("path 0 alone", "path 1 alone", "selected")


def cell(figures):
    return f"{figures['total']} ({figures['corrected']} + {figures['erased']} + {figures['failed_wrong']})"


def results_table():
    lines = [
        "| pair | Es/N0 path 0, path 1 (dB) | path 0 alone | path 1 alone | selected "
        "| failed codewords (path 0, path 1, selected) | codewords | bytes taken from path 0, path 1 | result |",
        "|---|---|---|---|---|---|---|---|---|",
    ]
    for name in PAIRS:
        path = RESULTS / f"{name}.json"
        if not path.exists():
            lines.append(f"| {name} | | | | | | | | no result (not run, or the run ended early) |")
            continue
        record = json.loads(path.read_text())
        runs = record["runs"]
        if record["gain"] and not record["bench_errors"]:
            result = "pass"
        elif record["gain"]:
            result = f"FAIL: {record['bench_errors']} bench errors"
        else:
            result = "FAIL: no gain"
        lines.append(
            f"| {name} | {record['modulation']} {record['esn0_db'][0]:g}, {record['esn0_db'][1]:g} | "
            + " | ".join(cell(runs[label]) for label in RUN_LABELS)
            + " | " + ", ".join(str(runs[label]["failed"]) for label in RUN_LABELS)
            + f" | {runs['selected']['codewords']} | {record['taken'][0]}, {record['taken'][1]} | {result} |")
    note = ("Symbol errors per run as total (corrected + erased + wrong data bytes of failed codewords), "
            f"over the traffic frames, {record_code()}.")
    return "\n".join(lines) + "\n\n" + note + "\n"


def record_code():
    for name in PAIRS:
        path = RESULTS / f"{name}.json"
        if path.exists():
            record = json.loads(path.read_text())
            return f"{record['frames']} frames of {record['code']} per run"
    return "no run recorded"


def write_table():
    RESULTS.mkdir(parents=True, exist_ok=True)
    with open(RESULTS / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        table = results_table()
        (RESULTS / "results.md").write_text(table)
    print()
    print(table)


@pytest.mark.target
@pytest.mark.parametrize("pair", PAIRS)
def test_div_gain(pair):
    """Selection gain of the diversity build. The requirements (Two builds) have the selector take the
    unerased copy of each byte, or the more reliable copy when both are there, so for every Es/N0 pair
    the selected stream must have fewer RS symbol errors than the better path alone over the same
    samples."""
    try:
        run_diversity_top(CASES, pair)
    finally:
        write_table()
