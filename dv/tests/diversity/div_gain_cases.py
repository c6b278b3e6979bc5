import dataclasses
import json
from pathlib import Path

import cocotb
import numpy as np

from bdm_cases import CHANNEL, CODE_SHORT, PSK8, QPSK, configure, stream_checks, warm_up
from div_bench import make_dual_stimulus
from div_top_cases import finish_dual, open_dual, report, skewed
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

RESULTS = Path(__file__).resolve().parents[3] / "build" / "div_gain"

CODE = tx.Code(64, 32, 2, 4)  # up to 16 byte errors per codeword
TRAFFIC_FRAMES = 6

# Es/N0 of path 0 and path 1 in dB. Fixed before any run from the theoretical SER and the
# measured implementation loss, for about 20 to 560 symbol errors per path over the traffic.
PAIRS = {
    "qpsk_7_7": (QPSK, 7.0, 7.0),
    "qpsk_7_9": (QPSK, 7.0, 9.0),
    "qpsk_6_10": (QPSK, 6.0, 10.0),
    "psk8_12_12": (PSK8, 12.0, 12.0),
    "psk8_11_14": (PSK8, 11.0, 14.0),
}

RUNS = (("path 0 alone", (True, False)), ("path 1 alone", (False, True)), ("selected", (True, True)))


class CountingScoreboard(sb.Scoreboard):
    """The stream tests' scoreboard, except that a codeword flagged failed is accepted.

    Past the code's capacity a failed codeword is the right output, and here it
    is a figure of the run, counted by damage() rather than reported.
    """

    def check_frame(self, index, group):
        check = self.check_for(index)
        results = [dataclasses.replace(expected, failed=True) if c < len(group) and group[c].failed else expected
                   for c, expected in enumerate(check.results)]
        self.checks[index] = sb.FrameCheck(check.strict, check.exact, results)
        super().check_frame(index, group)
        self.checks[index] = check


def damage(scoreboard, schedule, frames):
    """Byte damage seen at the output over the given frames.

    A decoded codeword shows its corrected and erased bytes in TUSER. A failed
    codeword shows its data bytes as received, so only its wrong data bytes are
    counted, a lower bound because its parity bytes are not seen.
    """
    figures = dict(corrected=0, erased=0, failed=0, failed_wrong=0, codewords=0)
    for index, group in scoreboard.matched:
        if index not in frames:
            continue
        sent = schedule.frames[index].data
        for cw, data in zip(group, sent):
            figures["codewords"] += 1
            if cw.failed:
                figures["failed"] += 1
                figures["failed_wrong"] += sum(a != b for a, b in zip(cw.data, data))
            else:
                figures["corrected"] += cw.corrected
                figures["erased"] += cw.erasures
    figures["total"] = figures["corrected"] + figures["erased"] + figures["failed_wrong"]
    return figures


async def measure_pair(dut, name):
    """The same samples through path 0 alone, path 1 alone and both paths, on the diversity build.

    The requirements (Two builds) ask for a byte-level selector ahead of the
    deinterleaver that takes the unerased copy of a byte, or the more reliable
    copy when both are there. With both paths receiving, the selected stream
    must therefore carry fewer RS symbol errors than the better path alone.

    A path alone is the same build with the other path's input held invalid, so
    the chain, deinterleaver and decoder are those of the selected run.
    """
    modulation, esn0_path0, esn0_path1 = PAIRS[name]
    seed = SEED + 20 + list(PAIRS).index(name)
    rng = np.random.default_rng(seed)
    specs = warm_up(rng) + [(CODE, [modulation] * CODE.depth) for _ in range(TRAFFIC_FRAMES)]
    channels = [dict(CHANNEL, esn0_db=esn0_path0),
                skewed(dict(CHANNEL, esn0_db=esn0_path1, phase=2.1, frequency=0.091))]
    stimulus = make_dual_stimulus(specs, seed, channels, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    schedule = stimulus.schedule
    traffic = set(range(len(specs) - TRAFFIC_FRAMES, len(specs)))
    traffic_counts = {schedule.frames[index].frame_count for index in traffic}

    figures = {}
    delivered = {}
    taken = [0, 0]
    errors = []
    bench = None
    for label, enabled in RUNS:
        checks, last = stream_checks(schedule, 1)
        if bench is None:
            bench, registers = await open_dual(dut, CHANNEL["rolloff"], seed=seed)
        else:
            await bench.reset()
            await configure(registers, CHANNEL["rolloff"])
        bench.load_paths([p.words for p in stimulus.paths], None, enabled)
        paths = tuple(p for p in range(2) if enabled[p])
        result = await finish_dual(dut, bench, registers, stimulus, checks, last, report_paths=paths)

        # the scoreboard's own errors lead the list; they are scored again with failed codewords allowed
        others = result["errors"][len(result["scoreboard"].errors):]
        scoreboard = CountingScoreboard(schedule, checks)
        scoreboard.compare(result["codewords"], last)
        errors += [f"{label}: {text}" for text in scoreboard.errors + others]

        figures[label] = damage(scoreboard, schedule, traffic)
        delivered[label] = sorted(index for index, _ in scoreboard.matched if index in traffic)
        if label == "selected":
            for selection in result["selections"]:
                if selection.frame_count in traffic_counts:
                    taken[0] += selection.path0_bytes
                    taken[1] += selection.path1_bytes
        dut._log.info("%s: %s", label, figures[label])

    if len({tuple(frames) for frames in delivered.values()}) != 1 or len(delivered["selected"]) != len(traffic):
        errors.append(f"not every run delivered every traffic frame: {delivered}")
    best = min(figures["path 0 alone"]["total"], figures["path 1 alone"]["total"])
    gain = figures["selected"]["total"] < best

    RESULTS.mkdir(parents=True, exist_ok=True)
    record = dict(pair=name, modulation=tx.MOD_NAMES[modulation], esn0_db=[esn0_path0, esn0_path1],
                  code=str(CODE), frames=TRAFFIC_FRAMES, seed=seed, runs=figures, taken=taken, gain=gain,
                  bench_errors=len(errors))
    (RESULTS / f"{name}.json").write_text(json.dumps(record, indent=1) + "\n")

    if not gain:
        errors.append(f"selected stream has {figures['selected']['total']} symbol errors, the better path alone "
                      f"{best}")
    report(dut, errors)


# MEASUREMENTS
@cocotb.test()
async def qpsk_7_7(dut):
    """QPSK, both paths at 7 dB."""
    await measure_pair(dut, "qpsk_7_7")


@cocotb.test()
async def qpsk_7_9(dut):
    """QPSK, path 0 at 7 dB and path 1 at 9 dB."""
    await measure_pair(dut, "qpsk_7_9")


@cocotb.test()
async def qpsk_6_10(dut):
    """QPSK, path 0 at 6 dB and path 1 at 10 dB."""
    await measure_pair(dut, "qpsk_6_10")


@cocotb.test()
async def psk8_12_12(dut):
    """8PSK, both paths at 12 dB."""
    await measure_pair(dut, "psk8_12_12")


@cocotb.test()
async def psk8_11_14(dut):
    """8PSK, path 0 at 11 dB and path 1 at 14 dB."""
    await measure_pair(dut, "psk8_11_14")
