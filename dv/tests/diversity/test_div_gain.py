import fcntl
import json
from pathlib import Path

import pytest

from div_run import run_diversity_top

CASES = Path(__file__).with_name("div_gain_cases.py")
RESULTS = Path(__file__).resolve().parents[3] / "build" / "div_gain"

# the pairs of div_gain_cases.PAIRS in table order, the first qpsk_6_10 as it is the hardest
PAIRS = ["qpsk_6_10", "qpsk_11_8_fade", "qpsk_7_9_erase", "psk8_12_12_erase", "qpsk_7_7", "qpsk_7_9",
         "psk8_12_12", "psk8_11_14"]
SEEDS = 3
CASE_NAMES = [name if seed == 0 else f"{name}_s{seed}" for name in PAIRS for seed in range(SEEDS)]

RUN_LABELS = ("path 0 alone", "path 1 alone", "selected")


def records(name):
    found = []
    for seed in range(SEEDS):
        path = RESULTS / f"{name}_s{seed}.json"
        if path.exists():
            found.append(json.loads(path.read_text()))
    return found


def conditions(record):
    text = f"{record['modulation']} {record['esn0_db'][0]:g}, {record['esn0_db'][1]:g}"
    if record["erase_threshold"]:
        text += f", erasure below {record['erase_threshold']}"
    if record["fade_db"]:
        text += f", path 0 fades {record['fade_db']:g} dB"
    return text


def results_table():
    lines = [
        "| pair | conditions (Es/N0 path 0, path 1 in dB) | seeds | codewords per run | path 0 alone | path 1 alone "
        "| selected | per seed (path 0 / path 1 / selected) | failed codewords (path 0, path 1, selected) "
        "| bytes taken from path 0, path 1 | result |",
        "|---|---|---|---|---|---|---|---|---|---|---|",
    ]
    for name in PAIRS:
        found = records(name)
        if not found:
            lines.append(f"| {name} | | 0 | | | | | | | | no result (not run, or the run ended early) |")
            continue
        totals = {label: sum(r["runs"][label]["total"] for r in found) for label in RUN_LABELS}
        failed = {label: sum(r["runs"][label]["failed"] for r in found) for label in RUN_LABELS}
        codewords = sorted({r["runs"]["selected"]["codewords"] for r in found})
        per_seed = "; ".join(" / ".join(str(r["runs"][label]["total"]) for label in RUN_LABELS) for r in found)
        taken = [sum(r["taken"][p] for r in found) for p in range(2)]
        best = min(totals["path 0 alone"], totals["path 1 alone"])
        if any(r["bench_errors"] and r["gain"] for r in found):
            result = "FAIL: bench errors"
        elif totals["selected"] < best and all(r["gain"] for r in found):
            result = "met"
        elif totals["selected"] < best:
            result = "met over the seeds, not in every seed"
        else:
            result = "not met"
        if len(found) < SEEDS:
            result += f" ({len(found)} of {SEEDS} seeds)"
        lines.append(
            f"| {name} | {conditions(found[0])} | {len(found)} | {', '.join(map(str, codewords))} | "
            + " | ".join(str(totals[label]) for label in RUN_LABELS)
            + f" | {per_seed} | " + ", ".join(str(failed[label]) for label in RUN_LABELS)
            + f" | {taken[0]}, {taken[1]} | {result} |")
    note = ("Symbol errors summed over the seeds as corrected + erased + wrong data bytes of failed codewords, "
            f"over the traffic frames, {record_code()}.")
    return "\n".join(lines) + "\n\n" + note + "\n"


def record_code():
    for name in PAIRS:
        found = records(name)
        if found:
            return f"{found[0]['frames']} frames of {found[0]['code']} per run and seed"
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
@pytest.mark.parametrize("case", CASE_NAMES)
def test_div_gain(case):
    """Selection gain of the diversity build for one pair and seed. The requirements (Two builds) have the
    selector take the unerased copy of each byte, or the more reliable copy when both are there, so for every
    Es/N0 pair the selected stream must have fewer RS symbol errors than the better path alone over the same
    samples. Each seed is held to that on its own."""
    try:
        run_diversity_top(CASES, case)
    finally:
        write_table()
