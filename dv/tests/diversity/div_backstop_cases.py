import cocotb
import numpy as np

from bdm_bench import Stimulus, decoder_counter_errors, log_status, log_summary
from bdm_cases import BPSK, CODE_DEEP, CODE_SHORT, QPSK, stream_checks, warm_up
from bdm_directed import expect_lost
from div_bench import (DualBench, DualStimulus, check_path_reports, check_selection_reports, make_dual_stimulus,
                       split_reports)
from div_top_cases import (BURST_OVERHEAD, CLEAN, block_symbols, burst_position, exact_checks, open_dual,
                           path1_frame_blocked, payload_span, report, run_dual, skewed, touched)
from model.bglmodel import channel as chm
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

# 100 Msym/s in the top bench: one sample a cycle, four samples a symbol
CYCLES_PER_SYMBOL = 4
# path 1's pulses stand in for path 0's after 1,024 cycles without a pulse of path 0
STAND_IN_SYMBOLS = 1024 // CYCLES_PER_SYMBOL
CODE_TRIPLE = tx.Code(30, 10, 1, 3)
VERDICT = 0x06C  # register: quality threshold of an unverified verdict


@cocotb.test()
async def blocked_after_last_bpsk_burst(dut):
    """All-BPSK frames, whose backstop is their own length: path 1 is blocked from 20 symbols before
    the unique word after a frame's last burst, for a whole frame. Path 1's verdict of that burst
    never comes, so path 0's verdict decides it 104 symbols after its end, before the backstop; every
    codeword decodes from path 0 with no erasure."""
    stimulus, checks, last, damaged, first = path1_frame_blocked(SEED + 60, BPSK)
    schedule = stimulus.schedule
    before = schedule.frames[first].frame_count

    def expect(position, selection):
        if (selection.frame_count, selection.b) == (before, 3) and selection.copy == 0:
            return [f"last burst before the blockage left with no byte taken ({selection})"]
        return []

    bench, registers, result = await run_dual(dut, stimulus, checks, last, damaged=damaged, expect_selection=expect)
    report(dut, result["errors"])


@cocotb.test()
async def both_paths_lose_uw_after_last_burst(dut):
    """All-BPSK frames, both paths blocked over the unique word after a frame's last burst: each path
    gives that burst its verdict at the blocked UW position by the quality rule. Every field of VERDICT
    is set to 0xFF, which the short-window Es/N0 of this run does not reach, so both verdicts are
    SLIPPED and the burst is erased (12 erasures a codeword against p = 16); burst 0 of the next frame
    is lost. The unverified branch of the rule is the subject of the verdict tests."""
    seed = SEED + 61
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first = len(warm)
    specs = warm + [(CODE_DEEP, [BPSK] * 4) for _ in range(3)]
    target = first + 1
    damaged = {0: [], 1: []}

    def block(schedule, channels):
        uw = schedule.burst_start[burst_position(schedule, target + 1)]
        for path in range(2):
            block_symbols(channels[path], uw - 8, uw + tx.UW_LENGTH + 24)
            damaged[path] += touched(schedule, uw - 8, uw + tx.UW_LENGTH + 24, margin=0)

    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=block)
    schedule = stimulus.schedule
    checks, last = stream_checks(schedule, 1)
    exact_checks(schedule, checks)
    checks[target] = expect_lost(schedule, target, [3])
    checks[target + 1] = expect_lost(schedule, target + 1, [0])
    frame_count = schedule.frames[target].frame_count

    def expect(position, selection):
        if (selection.frame_count, selection.b) == (frame_count, 3) and selection.copy == 0:
            return [f"burst 3 of frame {target} left with no byte taken ({selection})"]
        return []

    async def setup(registers):
        assert await registers.write(VERDICT, 0xFFFFFF) == 0

    bench, registers, result = await run_dual(dut, stimulus, checks, last, setup=setup, damaged=damaged,
                                              expect_selection=expect)
    report(dut, result["errors"])


@cocotb.test()
async def path0_samples_stop(dut):
    """Path 0's samples stop in mid-payload of burst 1 of a D = 3 frame, and path 1 goes on receiving
    symbols with no unique word. The backstop, D (160 + 8 m n) = 1,200 symbols, goes on counting path
    1's symbols, so the frame comes out with bursts 1 and 2 erased no earlier than the backstop and no
    later than the stand-in delay of 256 symbols plus 100 symbols after it."""
    seed = SEED + 62
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_TRIPLE, [QPSK] * 3)] * 2
    silent = first + 1
    backstop = CODE_TRIPLE.depth * (BURST_OVERHEAD + 8 * CODE_TRIPLE.m * CODE_TRIPLE.n)

    schedule = tx.build_schedule(specs, rng)
    start, end = payload_span(schedule, burst_position(schedule, silent, 1))
    cut_symbol = (start + end) // 2
    start_token = schedule.burst_start[burst_position(schedule, silent, 0)] + BURST_OVERHEAD
    end_symbol = start_token + backstop + STAND_IN_SYMBOLS + 600
    # after the cut the signal goes on with random 8PSK symbols and no unique word
    symbols = np.concatenate([schedule.symbols_k()[:cut_symbol],
                              rng.integers(0, 8, end_symbol + 64 - cut_symbol)])
    paths = []
    for path in range(2):
        channel = chm.Channel(seed=seed + 101 * path, **CLEAN)
        x = channel.run(tx.k_to_complex(symbols), count=channel.sample_count(end_symbol))
        re, im, clipped = chm.quantize(x)
        words = chm.pack_samples(re, im)
        if path == 0:
            words = words[:int(channel.sample_of_symbol(cut_symbol))]
        paths.append(Stimulus(schedule, channel, words, clipped))
    stimulus = DualStimulus(schedule, paths)

    checks = {index: sb.FrameCheck(strict=False) for index in range(len(schedule.frames))}
    checks[first] = sb.FrameCheck(True, True)
    checks[silent] = expect_lost(schedule, silent, [1, 2])
    damaged = {0: [(silent, 1), (silent, 2)], 1: [(silent, 1), (silent, 2)]}

    bench, registers = await open_dual(dut, CLEAN["rolloff"], seed=seed)
    bench.load_paths([p.words for p in paths])
    dut._log.info("path 0's samples stop at symbol %d; frame %d opened near symbol %d, backstop %d symbols",
                  cut_symbol, silent, start_token, backstop)

    arrivals = []

    async def watch_output():
        while True:
            while bench.data.count() > len(arrivals):
                arrivals.append(bench.position)
            await bench.wait_cycles(4)

    watcher = cocotb.start_soon(watch_output())
    await bench.drain(3000, int(len(paths[1].words) * 1.2) + 20000)
    watcher.cancel()
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(schedule, checks)
    scoreboard.compare(codewords, silent)
    errors = list(scoreboard.errors)
    strict = {first, silent}
    per_path, selections, split_errors = split_reports(bench.reports())
    errors += split_errors
    errors += check_path_reports(per_path, stimulus, strict, damaged, codewords)
    # the selector still waits for path 0's copy of burst 1, so only the bursts before it are reported
    selection_errors, _ = check_selection_reports(selections, stimulus, {first})
    errors += selection_errors
    errors += await decoder_counter_errors(registers, codewords)
    log_summary(dut, scoreboard, paths[0], bench)
    await log_status(dut, registers)

    offset = 0
    for index, group in scoreboard.matched:
        if index == silent:
            break
        offset += len(group)
    else:
        offset = None
    if offset is None or offset >= len(arrivals):
        errors.append(f"frame {silent} was not delivered: the backstop never closed it")
    else:
        symbol = float(paths[1].channel.symbol_time(arrivals[offset]))
        dut._log.info("first codeword of frame %d complete at symbol %.0f, %.0f symbols after the start token",
                      silent, symbol, symbol - start_token)
        low = start_token + backstop
        high = low + STAND_IN_SYMBOLS + 100
        if not low <= symbol <= high:
            errors.append(f"frame {silent} came out at symbol {symbol:.0f}, expected {low} to {high}")
    report(dut, errors)
