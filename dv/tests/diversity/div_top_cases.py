from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from bdm_bench import RegisterAccess, decoder_counter_errors, log_status, log_summary
from bdm_cases import (BPSK, CHANNEL, CODE_DEEP, CODE_HALF, CODE_SHORT, CODE_SMALL, PSK8, QPSK,
                       configure, score_around_reset, stream_checks, traffic_specs, warm_up)
from div_bench import (COMMAND, DIVERSITY, DIVERSITY_RESET, GAP, SEL_ABSENT, SEL_COUNTERS, SEL_HEADER_MISMATCHES,
                       SEL_LATE_BYTES, SEL_OVERFLOWS, DualBench, check_path_reports, check_selection_reports,
                       log_selector_counters, make_dual_stimulus, read_selector_counters, split_reports)
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEARCH = 0x018
STORE = 0x058
PATH_STATE = 0x100
PATH_WARM_ACQS = 0x138

SEED = cocotb.RANDOM_SEED

CLEAN = dict(CHANNEL, esn0_db=30.0)


async def open_dual(dut, rolloff, seed=SEED, data_pause=0.0, report_pause=0.0, setup=None):
    bench = await DualBench.create(dut, seed=seed, data_pause=data_pause, report_pause=report_pause)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, rolloff)
    if setup is not None:
        await setup(registers)
    return bench, registers


async def finish_dual(dut, bench, registers, stimulus, checks, last, damaged=None, quiet_cycles=3000,
                      expect_selection=None, report_paths=(0, 1)):
    """Drain, then the scoreboard, both paths' reports, the selection reports and the decoder counters."""
    limit = int(len(bench.words) * 1.2) + 20000
    await bench.drain(quiet_cycles, limit)
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(stimulus.schedule, checks)
    scoreboard.compare(codewords, last)
    strict = {i for i in range(len(stimulus.schedule.frames)) if scoreboard.check_for(i).strict}
    errors = list(scoreboard.errors)
    per_path, selections, split_errors = split_reports(bench.reports())
    errors += split_errors
    errors += check_path_reports(per_path, stimulus, strict, damaged, codewords, report_paths)
    selection_errors, selected = check_selection_reports(selections, stimulus, strict, expect_selection)
    errors += selection_errors
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    log_summary(dut, scoreboard, stimulus.path(0), bench)
    await log_status(dut, registers)
    counters = await read_selector_counters(registers)
    log_selector_counters(dut, counters)
    copies = [0, 0, 0, 0]
    for report in selections:
        copies[report.copy] += 1
    dut._log.info("selection reports: %d (none %d, path 0 %d, path 1 %d, mixed %d)", len(selections), *copies)
    return dict(scoreboard=scoreboard, codewords=codewords, errors=errors, selections=selections,
                selected=selected, counters=counters, per_path=per_path)


def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# CLEAN PATHS
@cocotb.test()
async def both_clean(dut):
    """Both paths clean at 30 dB: every frame after lock decodes exactly as on one path, with no erasure
    and no correction, and every burst has a selection report."""
    rng = np.random.default_rng(SEED)
    specs = warm_up(rng, choices=(BPSK, QPSK, PSK8)) + traffic_specs(rng, CODE_SMALL, 4)
    stimulus = make_dual_stimulus(specs, SEED, [CLEAN, dict(CLEAN, phase=-1.1, timing=0.61)],
                                  tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    checks, last = stream_checks(stimulus.schedule, 1)
    for index in range(len(stimulus.schedule.frames)):
        if index not in checks:
            checks[index] = sb.FrameCheck(True, True)
    bench, registers = await open_dual(dut, CLEAN["rolloff"])
    bench.load_paths([p.words for p in stimulus.paths])
    result = await finish_dual(dut, bench, registers, stimulus, checks, last)
    report(dut, result["errors"])


# HELPERS
BURST_OVERHEAD = tx.UW_LENGTH + tx.HEADER_SYMBOLS

# path 1 sees the carrier this many symbols after path 0 (front and rear antenna, pipeline skew)
SKEW_SYMBOLS = 37.3


def skewed(channel, symbols=SKEW_SYMBOLS):
    return dict(channel, timing=channel.get("timing", 0.0) - symbols)


def burst_position(schedule, frame_index, b=0):
    return next(i for i, (f, burst) in enumerate(schedule.bursts) if f == frame_index and burst.header.b == b)


def burst_span(schedule, position):
    """First symbol and one past the last symbol of a burst."""
    burst = schedule.bursts[position][1]
    return schedule.burst_start[position], schedule.burst_start[position] + burst.symbol_count()


def payload_span(schedule, position):
    burst = schedule.bursts[position][1]
    start = schedule.burst_start[position] + BURST_OVERHEAD
    return start, start + tx.payload_symbol_count(len(burst.payload), burst.modulation)


def block_symbols(channel, first, last, **kwargs):
    """Blockage of a path's channel from symbol first to symbol last."""
    start = int(channel.sample_of_symbol(first))
    channel.add_blockage(start, int(channel.sample_of_symbol(last)) - start, **kwargs)


def touched(schedule, first, last, margin=48):
    """(frame, b) of bursts that overlap symbols first..last widened by margin."""
    out = []
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        start, end = burst_span(schedule, position)
        if start < last + margin and end > first - margin:
            out.append((frame_index, burst.header.b))
    return out


def exact_checks(schedule, checks):
    """Frames not already lenient must decode exactly as sent, with no erasure and no correction."""
    for index in range(len(schedule.frames)):
        if index not in checks:
            checks[index] = sb.FrameCheck(True, True)
    return checks


def strict_frames(scoreboard, schedule):
    return [i for i in range(len(schedule.frames)) if scoreboard.check_for(i).strict]


def symbol_errors(codewords):
    """RS symbol (byte) errors that reached the decoder: bytes it corrected plus bytes received erased."""
    decoded = [cw for cw in codewords if not cw.failed]
    return sum(cw.corrected for cw in decoded), sum(cw.erasures for cw in decoded), len(codewords) - len(decoded)


async def run_dual(dut, stimulus, checks, last, setup=None, damaged=None, expect_selection=None, data_pause=0.0,
                   quiet_cycles=3000, gap_mean=None, enabled=(True, True), seed=SEED):
    bench, registers = await open_dual(dut, stimulus.channel.rolloff, seed=seed, data_pause=data_pause,
                                       setup=setup)
    gap = bench.sparse_gap(gap_mean) if gap_mean else None
    bench.load_paths([p.words for p in stimulus.paths], gap, enabled)
    paths = tuple(p for p in range(2) if enabled[p])
    result = await finish_dual(dut, bench, registers, stimulus, checks, last, damaged=damaged,
                               quiet_cycles=quiet_cycles, expect_selection=expect_selection, report_paths=paths)
    return bench, registers, result


# BLOCKAGES
@cocotb.test()
async def mast_blockages(dut):
    """Front and rear antenna blocked at each mast, the rear 500 symbols after the front: the selected
    stream has no erasure, so every codeword decodes with none."""
    seed = SEED + 1
    rng = np.random.default_rng(seed)
    specs = warm_up(rng) + [(CODE_DEEP, [QPSK] * 4) for _ in range(4)]
    first = len(warm_up(np.random.default_rng(seed)))
    masts = []
    damaged = {0: [], 1: []}

    def block(schedule, channels):
        start = schedule.burst_start[burst_position(schedule, first)] + 150
        for mast in range(5):
            front = start + mast * 1300
            masts.append(front)
            for path, delay in ((0, 0), (1, 500)):
                block_symbols(channels[path], front + delay, front + delay + 120)
                damaged[path] += touched(schedule, front + delay, front + delay + 120)

    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=block)
    checks, last = stream_checks(stimulus.schedule, 1)
    exact_checks(stimulus.schedule, checks)
    dut._log.info("masts at symbols %s, 120 symbols each, path 1 500 symbols later", masts)
    bench, registers, result = await run_dual(dut, stimulus, checks, last, damaged=damaged)
    report(dut, result["errors"])


def path1_frame_blocked(seed, modulation):
    """Three frames of CODE_DEEP in one modulation after the warm-up, path 1 blocked from 20 symbols
    before the second frame to 10 symbols into the third, both paths clean otherwise. Returns the
    stimulus, exact checks, the last frame checked, the damaged bursts and the first frame's index."""
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first = len(warm)
    specs = warm + [(CODE_DEEP, [modulation] * 4) for _ in range(3)]
    blocked = first + 1
    damaged = {0: [], 1: []}

    def block(schedule, channels):
        start = schedule.burst_start[burst_position(schedule, blocked)] - 20
        end = schedule.burst_start[burst_position(schedule, blocked + 1)] + 10
        block_symbols(channels[1], start, end)
        damaged[1] += touched(schedule, start, end)

    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=block)
    schedule = stimulus.schedule
    checks, last = stream_checks(schedule, 1)
    exact_checks(schedule, checks)
    # path 1 may hunt after the blockage and take a while to relock
    for index in range(blocked + 1, len(schedule.frames)):
        damaged[1] += [(index, b) for b in range(schedule.frames[index].code.depth)]
    return stimulus, checks, last, damaged, first


@cocotb.test()
async def one_path_frame_blocked(dut):
    """Path 1 blocked for a whole interleaver frame: every codeword of it decodes from path 0 with no
    erasure, and every burst of it is reported as taken from path 0."""
    stimulus, checks, last, damaged, first = path1_frame_blocked(SEED + 2, QPSK)
    schedule = stimulus.schedule
    frame_count = schedule.frames[first + 1].frame_count

    def expect(position, selection):
        if selection.frame_count == frame_count and (selection.copy, selection.path1_bytes) != (1, 0):
            return [f"burst {selection.b} of the blocked frame: copy {selection.copy}, {selection.path1_bytes} "
                    "bytes from the blocked path"]
        return []

    bench, registers, result = await run_dual(dut, stimulus, checks, last, damaged=damaged, expect_selection=expect)
    report(dut, result["errors"])


@cocotb.test()
async def complementary_blockages(dut):
    """Path 0 loses bursts 0 and 1 of a frame and path 1 bursts 2 and 3: either path alone leaves 24
    erasures per codeword against p = 16, and the pair decodes every codeword with none."""
    seed = SEED + 3
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first = len(warm)
    specs = warm + [(CODE_DEEP, [QPSK] * 4) for _ in range(3)]
    target = first + 1
    damaged = {0: [], 1: []}

    def block(schedule, channels):
        for path, bursts in ((0, (0, 1)), (1, (2, 3))):
            start = payload_span(schedule, burst_position(schedule, target, bursts[0]))[0] + 4
            end = payload_span(schedule, burst_position(schedule, target, bursts[1]))[1] - 4
            block_symbols(channels[path], start, end)
            damaged[path] += touched(schedule, start, end)

    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=block)
    schedule = stimulus.schedule
    frame = schedule.frames[target]
    for lost in ((0, 1), (2, 3)):
        alone = tx.expected_frame(frame, missing_bursts=lost)
        assert all(result.failed for result in alone), "stimulus: one path alone would repair the frame"
    checks, last = stream_checks(schedule, 1)
    exact_checks(schedule, checks)
    bench, registers, result = await run_dual(dut, stimulus, checks, last, damaged=damaged)
    report(dut, result["errors"])


# NOISE
@cocotb.test()
async def unequal_esn0(dut):
    """Path 0 at 9.0 dB and path 1 at 10.5 dB (QPSK): the same samples decoded by each path alone and by
    the pair; the selected stream has fewer RS symbol errors than either path alone."""
    seed = SEED + 4
    rng = np.random.default_rng(seed)
    code = tx.Code(64, 16, 1, 4)  # up to 8 byte errors per codeword
    specs = warm_up(rng) + [(code, [QPSK] * 4) for _ in range(5)]
    channels = [dict(CHANNEL, esn0_db=9.0), skewed(dict(CHANNEL, esn0_db=10.5, phase=2.1, frequency=0.091))]
    stimulus = make_dual_stimulus(specs, seed, channels, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    schedule = stimulus.schedule
    figures = {}
    errors = []
    bench = None
    for name, enabled in (("path 0 alone", (True, False)), ("path 1 alone", (False, True)), ("both", (True, True))):
        checks, last = stream_checks(schedule, 1)
        if bench is None:
            bench, registers = await open_dual(dut, CHANNEL["rolloff"], seed=seed)
        else:
            await bench.reset()
            await configure(registers, CHANNEL["rolloff"])
        bench.load_paths([p.words for p in stimulus.paths], None, enabled)
        paths = tuple(p for p in range(2) if enabled[p])
        result = await finish_dual(dut, bench, registers, stimulus, checks, last, report_paths=paths)
        errors += [f"{name}: {text}" for text in result["errors"]]
        scoreboard = result["scoreboard"]
        kept = strict_frames(scoreboard, schedule)
        codewords = [cw for index, group in scoreboard.matched if index in kept for cw in group]
        figures[name] = symbol_errors(codewords) + (len(codewords),)
        dut._log.info("%s: %d byte errors corrected, %d erasures, %d failed codewords in %d codewords of "
                      "frames %s", name, *figures[name], kept)
    counts = {name: value[0] + value[1] for name, value in figures.items()}
    summary = (f"RS symbol errors (corrected plus erased bytes) over the same frames: path 0 alone (9.0 dB) "
               f"{counts['path 0 alone']}, path 1 alone (10.5 dB) {counts['path 1 alone']}, selected "
               f"{counts['both']}; per run (corrected, erased, failed, codewords): {figures}")
    dut._log.info("%s", summary)
    # the run folder keeps the figures, as a passing test's log is not shown
    Path("symbol_errors.txt").write_text(summary + "\n")
    if len({value[3] for value in figures.values()}) != 1:
        errors.append(f"the runs decoded different numbers of codewords: {figures}")
    if not counts["both"] < min(counts["path 0 alone"], counts["path 1 alone"]):
        errors.append(f"selected stream has {counts['both']} symbol errors, not fewer than either path alone {counts}")
    report(dut, errors)


# RETURN AND SLIP
@cocotb.test()
async def unconfirmed_return(dut):
    """Path 0 loses the carrier for 200 symbols into mid-payload and comes back half a quadrant off, so
    it is re-seeded and unconfirmed until the next UW, while path 1 stays locked: no wrong byte is
    selected, every codeword decodes with no correction (design review R5)."""
    seed = SEED + 5
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first = len(warm)
    codes = [tx.Code(64 + 2 * i, 16, 1, 1) for i in range(8)]
    specs = warm + [(code, [QPSK]) for code in codes]
    returned = first + 3
    state = {}
    damaged = {0: [], 1: []}

    def block(schedule, channels):
        start, end = payload_span(schedule, burst_position(schedule, returned))
        back = (start + end) // 2
        state["return"] = back
        block_symbols(channels[0], back - 200, back, zero_noise=True)
        # the carrier comes back pi/2 off, which a re-seed resolves only at the next UW
        channels[0].add_slip(channels[0].sample_of_symbol(back - 100), np.pi / 2)
        damaged[0] += touched(schedule, back - 200, back + 400)

    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=block)
    schedule = stimulus.schedule
    checks, last = stream_checks(schedule, 1)
    exact_checks(schedule, checks)

    async def setup(registers):
        assert await registers.write(GAP, 2) == 0
        assert await registers.write(SEARCH, 0x0200_0001) == 0
        # The store writes an entry one update interval after the first accepted UW, and the reset
        # interval of 1,024 ticks is longer than this bench's traffic before the gap, so U is 4 here.
        assert await registers.write(STORE, 0x314) == 0

    bench, registers, result = await run_dual(dut, stimulus, checks, last, setup=setup, damaged=damaged)
    state_0, _ = await registers.read(PATH_STATE)
    warm_acqs, _ = await registers.read(PATH_WARM_ACQS)
    dut._log.info("return at symbol %d; path 0 warm acquisitions %d, PATH_STATE %#x", state["return"], warm_acqs,
                  state_0)
    errors = result["errors"]
    if warm_acqs < 1:
        errors.append("path 0 made no warm acquisition: the blockage did not exercise the return")
    report(dut, errors)


@cocotb.test()
async def slip_8psk_one_path(dut):
    """An 8PSK slip of pi/4 in mid-payload on path 0, later one on path 1: the slipped copy supplied
    bytes, so the burst leaves slipped and is erased whole, and the frame is repaired (12 of 16)."""
    seed = SEED + 6
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first = len(warm)
    specs = warm + [(CODE_DEEP, [PSK8] * 4) for _ in range(3)]
    slips = [(0, first, 1), (1, first + 2, 2)]

    def inject(schedule, channels):
        for path, index, b in slips:
            start, end = payload_span(schedule, burst_position(schedule, index, b))
            channels[path].add_slip(channels[path].sample_of_symbol((start + end) // 2), np.pi / 4)

    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=inject)
    schedule = stimulus.schedule
    checks, last = stream_checks(schedule, 1)
    for path, index, b in slips:
        checks[index] = sb.FrameCheck(True, True, tx.expected_frame(schedule.frames[index], missing_bursts=[b]))
    exact_checks(schedule, checks)
    slipped = {(schedule.frames[index].frame_count, b): path for path, index, b in slips}

    def expect(position, selection):
        path = slipped.get((selection.frame_count, selection.b))
        if path is None:
            return []
        taken = (selection.path0_bytes, selection.path1_bytes)[path]
        return [] if taken else [f"slipped burst {selection.b}: the slipped path supplied no byte, so the "
                                 "erasure expected here does not follow from the rule"]

    bench, registers, result = await run_dual(dut, stimulus, checks, last, expect_selection=expect)
    errors = result["errors"]
    for path in range(2):
        value, _ = await registers.read(0x100 + 0x40 * path + 0x2C)
        if value != 1:
            errors.append(f"path {path} slips counter {value}, one slip sent")
    report(dut, errors)


# DRAIN AND RESET
@cocotb.test()
async def code_change_drain(dut):
    """The code changes at every frame while heavy backpressure keeps the deinterleaver draining, with the
    paths 37 symbols apart and random sample gaps."""
    seed = SEED + 7
    rng = np.random.default_rng(seed)
    codes = [tx.Code(33, 32, 2, 1), CODE_DEEP, tx.Code(100, 20, 1, 1), CODE_HALF]
    specs = warm_up(rng) + traffic_specs(rng, codes, 4)
    stimulus = make_dual_stimulus(specs, seed, [CHANNEL, skewed(dict(CHANNEL, phase=-0.4))],
                                  tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    checks, last = stream_checks(stimulus.schedule, 1)
    bench, registers, result = await run_dual(dut, stimulus, checks, last, data_pause=0.9, quiet_cycles=8000,
                                              gap_mean=0.3)
    report(dut, result["errors"])


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-frame with both paths locked: ports idle in reset, DIVERSITY read in the first cycle
    after it returns its reset value, and the frames after relock decode."""
    seed = SEED + 8
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first_traffic = len(warm)
    after_warm = warm_up(rng)
    specs = warm + [(CODE_HALF, [QPSK, BPSK])] * 2 + after_warm + traffic_specs(rng, [CODE_HALF], 2)
    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    schedule = stimulus.schedule
    position = burst_position(schedule, first_traffic + 1, 1)
    reset_symbol = schedule.burst_start[position] + 100

    bench, registers = await open_dual(dut, CLEAN["rolloff"], seed=seed)
    assert await registers.write(DIVERSITY, 0x40) == 0, "DIVERSITY write refused"
    bench.load_paths([p.words for p in stimulus.paths])
    reset_sample = int(stimulus.channel.sample_of_symbol(reset_symbol))
    await bench.run_until(lambda: bench.position >= reset_sample, 2 * reset_sample, "reset point")
    before = bench.codewords()
    errors = []
    value, _ = await registers.read(DIVERSITY)
    if value != 0x40:
        errors.append(f"DIVERSITY reads {value:#x} before the reset, 0x40 written")

    await FallingEdge(dut.clk_i)
    bench.in_reset = True
    dut.rst_ni.value = 0
    for _ in range(29):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.in_reset = False
    release_cycle = bench.cycle
    read = cocotb.start_soon(registers.read(DIVERSITY))
    arvalid_cycle = None
    for _ in range(8):
        await RisingEdge(dut.clk_i)
        if arvalid_cycle is None and int(dut.s_axil_arvalid.value):
            arvalid_cycle = bench.cycle
    value, response = await read
    if arvalid_cycle is None or arvalid_cycle - release_cycle > 2:
        errors.append("read not issued in the first cycle after reset")
    if (value, response) != (DIVERSITY_RESET, 0):
        errors.append(f"DIVERSITY read after reset: {value:#x} resp {response}, expected {DIVERSITY_RESET:#x}")
    for address in SEL_COUNTERS:
        value, response = await registers.read(address)
        if (value, response) != (0, 0):
            errors.append(f"selector counter {address:#05x} after reset: {value} resp {response}")
    await configure(registers, CLEAN["rolloff"])

    limit = int(len(bench.words) * 1.2) + 20000
    await bench.drain(4000, limit)
    after = bench.codewords()

    score_errors, strict_after, scoreboard_after = score_around_reset(schedule, before, after, first_traffic,
                                                                      reset_symbol)
    errors += score_errors + bench.reset_errors
    per_path, selections, split_errors = split_reports(bench.reports())
    errors += split_errors
    errors += check_path_reports(per_path, stimulus, strict_after)
    errors += check_selection_reports(selections, stimulus, strict_after)[0]
    errors += await decoder_counter_errors(registers, after)
    log_summary(dut, scoreboard_after, stimulus.path(0), bench)
    report(dut, errors)


# SELECTOR REGISTERS
def with_modulation(schedule, frame_index, b, modulation):
    """A copy of the schedule in which one burst is sent with another modulation and its own header."""
    copy = tx.Schedule(frames=schedule.frames)
    position = 0
    for index, (f, burst) in enumerate(schedule.bursts):
        if f == frame_index and burst.header.b == b:
            header = tx.Header(modulation, burst.header.n, burst.header.p, burst.header.m, burst.header.depth,
                               burst.header.b, burst.header.frame_count)
            burst = tx.Burst(header, burst.payload, header.pack())
        copy.bursts.append((f, burst))
        copy.burst_start.append(position)
        position += burst.symbol_count()
    return copy


@cocotb.test()
async def selector_registers(dut):
    """DIVERSITY read-write with strobes and the selector counters read-only; a header that path 1 sees with
    another modulation is dropped on both paths and counted; a timeout of 4 bytes then makes path 1,
    37 symbols behind, absent for every burst, and SEL_ABSENT and SEL_LATE_BYTES agree with the
    selection reports; COMMAND[1] clears the counters."""
    seed = SEED + 9
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    first = len(warm)
    specs = warm + [(CODE_DEEP, [QPSK] * 4) for _ in range(6)]
    mismatch = (first, 2)
    switch_frame = first + 2
    stimulus = make_dual_stimulus(
        specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
        path_schedules=lambda schedule: [schedule, with_modulation(schedule, *mismatch, BPSK)])
    schedule = stimulus.schedule
    checks, last = stream_checks(schedule, 1)
    checks[first] = sb.FrameCheck(True, True, tx.expected_frame(schedule.frames[first],
                                                                 missing_bursts=[mismatch[1]]))
    exact_checks(schedule, checks)
    errors = []

    bench, registers = await open_dual(dut, CLEAN["rolloff"], seed=seed)
    # registers at rest
    value, response = await registers.read(DIVERSITY)
    if (value, response) != (DIVERSITY_RESET, 0):
        errors.append(f"DIVERSITY reset value {value:#x} resp {response}")
    for written, strobe, expected in ((0x1FF, 0xF, 0x1FF), (0xFFFFFFFF, 0xF, 0x1FF), (0x0AB, 0x1, 0x1AB),
                                      (0x000, 0x2, 0x0AB), (DIVERSITY_RESET, 0xF, DIVERSITY_RESET)):
        response = await registers.write_strobed(DIVERSITY, written, strobe)
        value, _ = await registers.read(DIVERSITY)
        if response != 0 or value != expected:
            errors.append(f"DIVERSITY write {written:#x} strobe {strobe:#x}: resp {response}, reads {value:#x}, "
                          f"expected {expected:#x}")
    build, _ = await registers.read(0x004)
    if build != 0x22:
        errors.append(f"BUILD reads {build:#x} in the diversity build")
    for address in SEL_COUNTERS:
        response = await registers.write_strobed(address, 0xFFFFFFFF, 0xF)
        value, read_response = await registers.read(address)
        if response != 2 or (value, read_response) != (0, 0):
            errors.append(f"selector counter {address:#05x}: write answered {response}, then reads {value} resp "
                          f"{read_response}")

    bench.load_paths([p.words for p in stimulus.paths])
    switch_symbol = schedule.burst_start[burst_position(schedule, switch_frame)] - 40
    switch_sample = int(stimulus.channel.sample_of_symbol(switch_symbol))
    await bench.run_until(lambda: bench.position >= switch_sample, 2 * switch_sample, "timeout change")
    mismatches, _ = await registers.read(SEL_HEADER_MISMATCHES)
    absent_before, _ = await registers.read(SEL_ABSENT)
    assert await registers.write(DIVERSITY, 4) == 0
    dut._log.info("DIVERSITY timeout 4 from symbol %d; header mismatches so far %d, absent %d", switch_symbol,
                  mismatches, absent_before)
    frame_counts = {schedule.frames[i].frame_count for i in range(switch_frame, len(schedule.frames))}

    def expect(position, selection):
        if selection.frame_count in frame_counts and selection.copy != 1:
            return [f"burst {selection.b} of frame {selection.frame_count} after the timeout change: copy "
                    f"{selection.copy}, expected path 0 alone"]
        return []

    result = await finish_dual(dut, bench, registers, stimulus, checks, last,
                               damaged={1: [mismatch]}, expect_selection=expect)
    errors += result["errors"]
    counters = {address: value for address, (value, _) in result["counters"].items()}
    selections = result["selections"]
    late_reported = sum(s.late_bytes for s in selections)
    absent_bursts = sum(1 for s in result["selected"].values() if s.frame_count in frame_counts)
    if mismatches != 1 or counters[SEL_HEADER_MISMATCHES] != 1:
        errors.append(f"SEL_HEADER_MISMATCHES {mismatches} before the change and "
                      f"{counters[SEL_HEADER_MISMATCHES]} at the end, one burst sent with two headers")
    if counters[SEL_ABSENT] - absent_before < absent_bursts:
        errors.append(f"SEL_ABSENT rose by {counters[SEL_ABSENT] - absent_before} over {absent_bursts} bursts "
                      "with path 1 absent")
    largest = max(code.payload_bytes for code, _ in specs)
    if not late_reported <= counters[SEL_LATE_BYTES] <= late_reported + largest or not late_reported:
        errors.append(f"SEL_LATE_BYTES {counters[SEL_LATE_BYTES]}, selection reports carry {late_reported} (one "
                      f"copy of up to {largest} bytes may still be pending)")
    if counters[SEL_OVERFLOWS]:
        errors.append(f"SEL_OVERFLOWS {counters[SEL_OVERFLOWS]} with the paths 37 symbols apart")
    assert await registers.write(COMMAND, 0x2) == 0
    for address in SEL_COUNTERS:
        value, _ = await registers.read(address)
        if value:
            errors.append(f"selector counter {address:#05x} reads {value} after COMMAND[1]")
    report(dut, errors)
