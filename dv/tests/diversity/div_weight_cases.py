import cocotb
import numpy as np

from bdm_cases import CHANNEL, CODE_DEEP, CODE_SHORT, PSK8, QPSK, stream_checks, warm_up
from bdm_weight import (MARGIN_CODES, epoch_frames, model_byte_codes, payload_only_byte_codes, restart_samples,
                        restart_specs, write_restarts)
from div_bench import GAP, make_dual_stimulus
from div_top_cases import (BURST_OVERHEAD, PATH_WARM_ACQS, SEARCH, SEED, STORE, block_symbols, burst_position,
                           finish_dual, open_dual, payload_span, report, run_dual, skewed, touched)
from model.bglmodel import scoreboard as sb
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


@cocotb.test()
async def first_burst_weight_selection(dut):
    """Path 0 at 7 dB and path 1 at 12 dB (QPSK), from reset and after two COMMAND restarts, each followed by
    bursts of 64 payload symbols. The UW and header fill each path's estimate before the payload, so the
    bytes of the first burst after every restart are chosen by the paths' own weights. Every burst's
    selection report takes from path 0 the bytes that the model gives it, give or take the bytes whose two
    model codes are within four, both paths accept the first burst of each epoch, and every short
    frame decodes."""
    seed = SEED + 42
    stimulus = make_dual_stimulus(restart_specs(), seed, [dict(CHANNEL, esn0_db=7.0),
                                                          skewed(dict(CHANNEL, esn0_db=12.0, phase=-1.3))],
                                  tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    schedule = stimulus.schedule
    checks = {index: sb.FrameCheck(strict=False) for index in range(len(schedule.frames))}
    expected = {}
    for epoch, (_, first, frames) in enumerate(epoch_frames()):
        for index in frames:
            checks[index] = sb.FrameCheck(True)
            codes = [model_byte_codes(stimulus.path(path), index) for path in range(2)]
            lead = codes[0] - codes[1]
            sure = int(np.sum(lead > MARGIN_CODES))
            near = int(np.sum(np.abs(lead) <= MARGIN_CODES))
            expected[(schedule.frames[index].frame_count, 0)] = (index, sure, sure + near)
            if index == first:
                alternative = [payload_only_byte_codes(stimulus.path(path), index) for path in range(2)]
                dut._log.info("epoch %d, frame %d: model gives path 0 %d to %d of %d bytes; with estimates "
                              "started at the payload it would give %d", epoch, index, sure, sure + near, len(lead),
                              int(np.sum(alternative[0] >= alternative[1])))
    outcome = []

    def expect(position, selection):
        entry = expected.get((selection.frame_count, selection.b))
        if entry is None:
            return []
        index, low, high = entry
        outcome.append((index, selection.path0_bytes, low, high))
        if low <= selection.path0_bytes <= high:
            return []
        return [f"frame {index}: {selection.path0_bytes} bytes taken from path 0, the model gives {low} to {high}"]

    bench, registers = await open_dual(dut, CHANNEL["rolloff"], seed=seed)
    bench.load_paths([p.words for p in stimulus.paths])
    restarts = cocotb.start_soon(write_restarts(dut, bench, registers, restart_samples(stimulus.path(0))))
    result = await finish_dual(dut, bench, registers, stimulus, checks, len(schedule.frames) - 2,
                               quiet_cycles=2000, expect_selection=expect)
    errors = result["errors"]
    if not restarts.done():
        restarts.cancel()
        errors.append("the restarts were not all written before the samples ran out")
    dut._log.info("bytes from path 0 by frame (frame, taken, model low, model high): %s", outcome)
    report(dut, errors)
