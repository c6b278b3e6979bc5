import dataclasses
import json
from pathlib import Path

import cocotb
import numpy as np

from bdm_cases import CHANNEL, CODE_SHORT, PSK8, QPSK, configure, stream_checks, warm_up
from div_bench import make_dual_stimulus
from div_top_cases import BURST_OVERHEAD, finish_dual, open_dual, report, skewed
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

RESULTS = Path(__file__).resolve().parents[3] / "build" / "div_gain"

CODE = tx.Code(64, 32, 2, 4)  # up to 16 byte errors per codeword
TRAFFIC_FRAMES = 6
SEEDS = 3  # seed k of a pair runs as the test named pair, pair_s1, pair_s2
DEMAP = 0x038
PATH_BLOCKAGES = (0x130, 0x170)  # 0x100 + 0x40 p + 0x30


@dataclasses.dataclass(frozen=True)
class Pair:
    modulation: int
    esn0_db: tuple
    erase_threshold: int = 0  # DEMAP register, the reliability code below which a symbol is erased
    fade_db: float = 0.0  # path 0 fades by this much over the second quarter of every traffic payload


# Es/N0 of path 0 and path 1 in dB. The first five were fixed before any run from the theoretical SER
# and the measured implementation loss, for about 20 to 560 symbol errors per path over the traffic.
# Reliability code 136 is a log-likelihood ratio of 2, which erases some 20 % of the bytes at
# 7 dB. The fade leaves path 0 at 5 dB for a quarter of each payload, with the noise going on, so
# the ingest does not flag it.
PAIRS = {
    "qpsk_7_7": Pair(QPSK, (7.0, 7.0)),
    "qpsk_7_9": Pair(QPSK, (7.0, 9.0)),
    "qpsk_6_10": Pair(QPSK, (6.0, 10.0)),
    "psk8_12_12": Pair(PSK8, (12.0, 12.0)),
    "psk8_11_14": Pair(PSK8, (11.0, 14.0)),
    "qpsk_7_9_erase": Pair(QPSK, (7.0, 9.0), erase_threshold=136),
    "psk8_12_12_erase": Pair(PSK8, (12.0, 12.0), erase_threshold=136),
    "qpsk_11_8_fade": Pair(QPSK, (11.0, 8.0), fade_db=6.0),
}


def fade_payloads(schedule, channel, frames, depth_db):
    """A fade of depth_db over the second quarter of the payload of every burst of the given frames.

    The channel's attenuation keeps the noise at its level, as a fade of the wanted signal does.
    """
    spans = []
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        if frame_index not in frames:
            continue
        start = schedule.burst_start[position] + BURST_OVERHEAD
        length = tx.payload_symbol_count(len(burst.payload), burst.modulation)
        first, last = start + length // 4, start + length // 2
        sample = int(channel.sample_of_symbol(first))
        channel.add_blockage(sample, int(channel.sample_of_symbol(last)) - sample, attenuation_db=depth_db)
        spans.append((first, last))
    return spans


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


async def measure_pair(dut, name, seed_index):
    """The same samples through path 0 alone, path 1 alone and both paths, on the diversity build.

    The requirements (Two builds) ask for a byte-level selector ahead of the
    deinterleaver that takes the unerased copy of a byte, or the more reliable
    copy when both are there. With both paths receiving, the selected stream
    must therefore carry fewer RS symbol errors than the better path alone.

    A path alone is the same build with the other path's input held invalid, so
    the chain, deinterleaver and decoder are those of the selected run.
    """
    pair = PAIRS[name]
    modulation = pair.modulation
    esn0_path0, esn0_path1 = pair.esn0_db
    seed = SEED + 20 + list(PAIRS).index(name) + 1000 * seed_index
    rng = np.random.default_rng(seed)
    specs = warm_up(rng) + [(CODE, [modulation] * CODE.depth) for _ in range(TRAFFIC_FRAMES)]
    traffic = set(range(len(specs) - TRAFFIC_FRAMES, len(specs)))
    channels = [dict(CHANNEL, esn0_db=esn0_path0),
                skewed(dict(CHANNEL, esn0_db=esn0_path1, phase=2.1, frequency=0.091))]
    fades = []

    def fade(schedule, made):
        if pair.fade_db:
            fades.extend(fade_payloads(schedule, made[0], traffic, pair.fade_db))

    stimulus = make_dual_stimulus(specs, seed, channels, tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=fade)
    schedule = stimulus.schedule
    traffic_counts = {schedule.frames[index].frame_count for index in traffic}
    if fades:
        dut._log.info("path 0 fades by %g dB over symbols %s", pair.fade_db, fades[:4])

    async def setup(registers):
        if pair.erase_threshold:
            assert await registers.write(DEMAP, pair.erase_threshold) == 0, "DEMAP write refused"

    figures = {}
    delivered = {}
    taken = [0, 0]
    errors = []
    bench = None
    for label, enabled in RUNS:
        checks, last = stream_checks(schedule, 1)
        if bench is None:
            bench, registers = await open_dual(dut, CHANNEL["rolloff"], seed=seed, setup=setup)
        else:
            await bench.reset()
            await configure(registers, CHANNEL["rolloff"])
            await setup(registers)
        bench.load_paths([p.words for p in stimulus.paths], None, enabled)
        paths = tuple(p for p in range(2) if enabled[p])
        result = await finish_dual(dut, bench, registers, stimulus, checks, last, report_paths=paths)

        # the scoreboard's own errors lead the list; they are scored again with failed codewords allowed
        others = result["errors"][len(result["scoreboard"].errors):]
        scoreboard = CountingScoreboard(schedule, checks)
        scoreboard.compare(result["codewords"], last)
        errors += [f"{label}: {text}" for text in scoreboard.errors + others]

        # a fade must reach the selection through the weight, never through the blockage tag
        for path in paths:
            blockages, _ = await registers.read(PATH_BLOCKAGES[path])
            if blockages:
                errors.append(f"{label}: path {path} counted {blockages} blockages")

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
    record = dict(pair=name, seed_index=seed_index, modulation=tx.MOD_NAMES[modulation],
                  esn0_db=[esn0_path0, esn0_path1], erase_threshold=pair.erase_threshold, fade_db=pair.fade_db,
                  code=str(CODE), frames=TRAFFIC_FRAMES, seed=seed, runs=figures, taken=taken, gain=gain,
                  bench_errors=len(errors))
    (RESULTS / f"{name}_s{seed_index}.json").write_text(json.dumps(record, indent=1) + "\n")

    if not gain:
        errors.append(f"selected stream has {figures['selected']['total']} symbol errors, the better path alone "
                      f"{best}")
    report(dut, errors)


# MEASUREMENTS
def measurement(name, seed_index):
    async def measure(dut):
        await measure_pair(dut, name, seed_index)

    test_name = name if seed_index == 0 else f"{name}_s{seed_index}"
    measure.__name__ = test_name
    measure.__qualname__ = test_name
    pair = PAIRS[name]
    measure.__doc__ = (f"{tx.MOD_NAMES[pair.modulation]}, path 0 at {pair.esn0_db[0]:g} dB and path 1 at "
                       f"{pair.esn0_db[1]:g} dB, seed {seed_index}.")
    return test_name, cocotb.test()(measure)


for _name in PAIRS:
    for _index in range(SEEDS):
        _test_name, _test = measurement(_name, _index)
        globals()[_test_name] = _test
