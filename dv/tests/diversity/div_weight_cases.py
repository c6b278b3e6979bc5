import cocotb
import numpy as np

from bdm_cases import CHANNEL, CODE_DEEP, CODE_SHORT, PSK8, QPSK, stream_checks, warm_up
from div_bench import GAP, make_dual_stimulus
from div_top_cases import (BURST_OVERHEAD, PATH_WARM_ACQS, SEARCH, SEED, STORE, block_symbols, burst_position,
                           payload_span, report, run_dual, skewed, touched)
from model.bglmodel import transaction as tx

PATH_BLOCKAGES = (0x130, 0x170)  # 0x100 + 0x40 p + 0x30


def path1_shares(selections, schedule, frames):
    """Share of each burst's bytes taken from path 1, by (frame index, b), for the given frames."""
    counts = {schedule.frames[index].frame_count: index for index in frames}
    shares = {}
    for selection in selections:
        index = counts.get(selection.frame_count)
        total = selection.path0_bytes + selection.path1_bytes
        if index is not None and total:
            shares[(index, selection.b)] = selection.path1_bytes / total
    return shares


def mean(values):
    return float(np.mean(values)) if values else float("nan")


async def blockage_errors(registers, paths=(0, 1)):
    errors = []
    for path in paths:
        count, _ = await registers.read(PATH_BLOCKAGES[path])
        if count:
            errors.append(f"path {path} counted {count} blockages")
    return errors


@cocotb.test()
async def fade_code_change(dut):
    """Both paths at 15 dB. Path 0 fades by 6 dB over the middle half of every payload of the second and
    fourth traffic frame, with the noise going on and no blockage tag, and the traffic changes from QPSK to
    8PSK after two frames. Every frame decodes, no blockage is counted, and in the faded bursts of both
    modulations the share of bytes taken from path 1 is at least 0.15 above that of the other bursts."""
    seed = SEED + 40
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first = len(warm)
    specs = warm + [(CODE_DEEP, [QPSK] * 4)] * 2 + [(CODE_DEEP, [PSK8] * 4)] * 2
    faded = {first + 1, first + 3}

    def fade(schedule, channels):
        for position, (index, burst) in enumerate(schedule.bursts):
            if index not in faded:
                continue
            start, end = payload_span(schedule, position)
            quarter = (end - start) // 4
            sample = int(channels[0].sample_of_symbol(start + quarter))
            length = int(channels[0].sample_of_symbol(end - quarter)) - sample
            channels[0].add_blockage(sample, length, attenuation_db=6.0)

    stimulus = make_dual_stimulus(specs, seed, [CHANNEL, skewed(dict(CHANNEL, phase=-1.3))],
                                  tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channels=fade)
    schedule = stimulus.schedule
    checks, last = stream_checks(schedule, 1)
    bench, registers, result = await run_dual(dut, stimulus, checks, last)
    errors = result["errors"] + await blockage_errors(registers)
    shares = path1_shares(result["selections"], schedule, range(first, first + 4))
    for frames, name in (((first, first + 1), "QPSK"), ((first + 2, first + 3), "8PSK")):
        inside = mean([v for (index, _), v in shares.items() if index in frames and index in faded])
        outside = mean([v for (index, _), v in shares.items() if index in frames and index not in faded])
        dut._log.info("%s: share of bytes from path 1 %.2f in faded bursts, %.2f in the others", name, inside,
                      outside)
        if not inside >= outside + 0.15:
            errors.append(f"{name}: share from path 1 {inside:.2f} in faded bursts against {outside:.2f}")
    report(dut, errors)


@cocotb.test()
async def weaker_after_restart(dut):
    """Path 0 at 13 dB and path 1 at 11 dB (QPSK). Path 0 is blocked for 300 symbols and comes back
    2.5 dB weaker (10.5 dB), after a warm acquisition that restarts its estimate. Every frame decodes,
    and the share of bytes taken from path 1 is below 0.45 in the bursts before the blockage and at
    least 0.1 higher in the whole bursts after path 0's return. The return must keep at least half the
    window energy the blockage detector saw before the gap, or the path stays tagged blocked, which is
    why the drop is small."""
    seed = SEED + 41
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first = len(warm)
    specs = warm + [(CODE_DEEP, [QPSK] * 4)] * 4
    state = {}
    damaged = {0: [], 1: []}

    def block(schedule, channels):
        start = schedule.burst_start[burst_position(schedule, first + 1, 2)] + BURST_OVERHEAD + 40
        back = start + 300
        state["back"] = back
        block_symbols(channels[0], start, back, zero_noise=True)
        sample = int(channels[0].sample_of_symbol(back))
        channels[0].add_blockage(sample, 10 ** 9, attenuation_db=2.5)
        damaged[0] += touched(schedule, start, back + 400)

    stimulus = make_dual_stimulus(specs, seed, [dict(CHANNEL, esn0_db=13.0),
                                                skewed(dict(CHANNEL, esn0_db=11.0, phase=2.1))],
                                  tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channels=block)
    schedule = stimulus.schedule
    checks, last = stream_checks(schedule, 1)

    async def setup(registers):
        assert await registers.write(GAP, 2) == 0
        assert await registers.write(SEARCH, 0x0200_0001) == 0
        # The store writes an entry one update interval after the first accepted UW, and the reset
        # interval of 1,024 ticks is longer than this bench's traffic before the gap, so U is 4 here.
        assert await registers.write(STORE, 0x314) == 0

    bench, registers, result = await run_dual(dut, stimulus, checks, last, setup=setup, damaged=damaged)
    errors = result["errors"]
    warm_acqs, _ = await registers.read(PATH_WARM_ACQS)
    if warm_acqs < 1:
        errors.append("path 0 made no warm acquisition: the blockage did not restart it")
    shares = path1_shares(result["selections"], schedule, range(first, first + 4))
    starts = {(index, burst.header.b): schedule.burst_start[position]
              for position, (index, burst) in enumerate(schedule.bursts)}
    before = mean([v for key, v in shares.items() if starts[key] + 400 < state["back"] - 300])
    after = mean([v for key, v in shares.items() if starts[key] > state["back"] + 400])
    dut._log.info("return at symbol %d, warm acquisitions %d; share from path 1 %.2f before, %.2f after",
                  state["back"], warm_acqs, before, after)
    if not before < 0.45:
        errors.append(f"share from path 1 before the blockage {before:.2f}, path 0 is 2 dB stronger")
    if not after >= before + 0.1:
        errors.append(f"share from path 1 after the return {after:.2f} against {before:.2f} before")
    report(dut, errors)
