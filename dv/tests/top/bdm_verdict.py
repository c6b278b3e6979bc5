import math

import cocotb
import numpy as np
from cocotb.utils import get_sim_time

from bdm_bench import Bench, RegisterAccess, Stimulus, decoder_counter_errors, log_status
from bdm_cases import CHANNEL, CODE_DEEP, CODE_SHORT, LOCK_SYMBOLS, PSK8, QPSK, configure, warm_up
from model.bglmodel import channel as chm
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

# REGISTERS (interface specification, Registers)
SEARCH = 0x018
GAP = 0x044
STORE = 0x058
VERDICT = 0x06C
PATH_UNVERIFIED = 0x118  # BGL_PATH(p) + 0x18
PATH_STRIDE = 0x40
SLVERR = 2

BURST_OVERHEAD = tx.UW_LENGTH + tx.HEADER_SYMBOLS
CLEAN = dict(CHANNEL, esn0_db=30.0)
BLOCK_DB = 30.0  # signal lost under a mast, the noise goes on

# The blocked stretch starts this far into the next unique word, past the detector's and the filters'
# widening of the blocked tag, so no symbol of the burst before it is erased.
UW_LEAD = 24
GAP_SYMBOLS = 480  # 30 ticks, far past GAP, so the return is a restart
SEARCH_WARM = 0x0200_0001


def quality_code(esn0_db):
    """Es/N0 in the Q4.4 log2 unit of BGL_VERDICT."""
    return round(16 * math.log2(10 ** (esn0_db / 10)))


def verdict_word(esn0_db):
    """BGL_VERDICT with one threshold in the BPSK, QPSK and 8PSK fields."""
    return quality_code(esn0_db) * 0x010101


# STIMULUS
def solo_codes(count, parity=16, base=64):
    """D = 1 codes with a different k each, so that even a failed frame is told apart at the output."""
    return [tx.Code(base + 2 * i, parity, 1, 1) for i in range(count)]


def burst_position(schedule, frame_index, b=0):
    return next(i for i, (f, burst) in enumerate(schedule.bursts) if f == frame_index and burst.header.b == b)


def payload_span(schedule, position):
    burst = schedule.bursts[position][1]
    start = schedule.burst_start[position] + BURST_OVERHEAD
    return start, start + tx.payload_symbol_count(len(burst.payload), burst.modulation)


def make_paths(specs, seed, paths, edit_channel, channel_args=CLEAN):
    """One schedule through one channel per path, each with its own noise; edit_channel(schedule,
    channel) adds the same blockage and fades to every path. Returns (path 0 stimulus, path 1 words)."""
    rng = np.random.default_rng(seed)
    schedule = tx.build_schedule(list(specs) + [(CODE_SHORT, [QPSK, QPSK])], rng)
    symbols = tx.k_to_complex(schedule.symbols_k())
    made = []
    for path in range(paths):
        channel = chm.Channel(seed=seed + 101 * path, **channel_args)
        edit_channel(schedule, channel)
        re, im, clipped = chm.quantize(channel.run(symbols))
        made.append(Stimulus(schedule, channel, chm.pack_samples(re, im), clipped))
    # the tail frame only closes the last frame; its samples after the first header are not needed
    tail = len(schedule.frames) - 1
    end = int(made[0].channel.sample_of_symbol(payload_span(schedule, burst_position(schedule, tail))[0] + 96))
    for stimulus in made:
        stimulus.words = stimulus.words[:end]
    return made[0], made[1].words if paths > 1 else None


def block_from(schedule, channel, symbol, length=GAP_SYMBOLS):
    first = int(channel.sample_of_symbol(symbol))
    back = int(channel.sample_of_symbol(symbol + length))
    channel.add_blockage(first, back - first, attenuation_db=BLOCK_DB)


# RUN
def build_paths(dut):
    return len(dut.s_axis_sample_tdata) // 32


def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def run_verdict(dut, stimulus, words_other, checks, last_index, return_symbol, threshold_db, seed):
    """Run the stream with GAP at 2 ticks, BGL_VERDICT at threshold_db and one warm search frame after the
    cold acquisition. Returns (bench, registers, delivered {frame: codewords}, sim time of the return,
    errors)."""
    paths = build_paths(dut)
    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, paths=paths)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    errors = []
    await configure(registers, stimulus.channel.rolloff)
    assert await registers.write(GAP, 2) == 0, "GAP write refused"
    # The store writes an entry one update interval after the first accepted UW, and the reset
    # interval of 1,024 ticks is longer than this bench's traffic before the gap, so U is 4 here.
    assert await registers.write(STORE, 0x314) == 0, "STORE write refused"
    if await registers.write(VERDICT, verdict_word(threshold_db)) != 0:
        errors.append(f"BGL_VERDICT ({VERDICT:#05x}) write of {verdict_word(threshold_db):#08x} answered an error")
    bench.load(stimulus.words, words_other=words_other)

    cold_done = int(stimulus.channel.sample_of_symbol(LOCK_SYMBOLS))
    while bench.position < cold_done:
        await bench.wait_cycles(256)
    assert await registers.write(SEARCH, SEARCH_WARM) == 0, "SEARCH write refused"

    return_sample = int(stimulus.channel.sample_of_symbol(return_symbol))
    while bench.position < return_sample:
        await bench.wait_cycles(8)
    returned = get_sim_time("step")

    await bench.drain(2000, int(len(stimulus.words) * 1.2) + 20000)
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(stimulus.schedule, checks)
    scoreboard.compare(codewords, last_index)
    errors += list(scoreboard.errors)
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    await log_status(dut, registers)
    return bench, registers, dict(scoreboard.matched), returned, errors


def lenient_except(schedule, strict):
    return {index: sb.FrameCheck(strict=False) for index in range(len(schedule.frames)) if index not in strict}


def unerased_errors(schedule, delivered, index, what):
    """The frame delivered with every codeword right, not failed and with no erasure."""
    if index not in delivered:
        return [f"frame {index} ({what}) was not delivered"]
    errors = []
    for c, (cw, data) in enumerate(zip(delivered[index], schedule.frames[index].data)):
        if cw.failed or cw.erasures or cw.data != data:
            errors.append(f"frame {index} ({what}) codeword {c}: {cw.describe()}, data "
                          f"{'right' if cw.data == data else 'wrong'}; expected decoded with no erasure")
    return errors


def before_return_errors(delivered, index, returned, what):
    """The frame left before the signal came back, so its verdict did not wait for the return."""
    if index not in delivered:
        return []
    last = max(cw.time for cw in delivered[index])
    if not 0 < last < returned:
        return [f"frame {index} ({what}) left at {last} steps, the signal returned at {returned} steps; "
                "its verdict is due at the blocked UW position"]
    return []


async def unverified_errors(registers, paths, expected):
    """BGL_PATH(p) + 0x18 of every path against the expected count (a set of allowed values)."""
    errors = []
    counts = []
    for path in range(paths):
        value, response = await registers.read(PATH_UNVERIFIED + PATH_STRIDE * path)
        counts.append(value)
        if response != 0 or value not in expected:
            errors.append(f"path {path} unverified bursts ({PATH_UNVERIFIED + PATH_STRIDE * path:#05x}): read {value} "
                          f"resp {response}, expected {' or '.join(str(v) for v in sorted(expected))}")
    return errors, counts


# TESTS
async def blocked_uw_after_target(dut, seed, paths, specs, target, unerased_what, return_what):
    """The UW after frame target blocked by 30 dB until a restart: the frame is decoded with no erasure,
    leaves before the signal returns, and one unverified verdict is counted per path."""
    state = {}

    def edit(schedule, channel):
        uw = schedule.burst_start[burst_position(schedule, target + 1)]
        state["return"] = uw + UW_LEAD + GAP_SYMBOLS
        block_from(schedule, channel, uw + UW_LEAD)

    stimulus, other = make_paths(specs, seed, paths, edit)
    schedule = stimulus.schedule
    checks = lenient_except(schedule, {target - 1})
    _, registers, delivered, returned, errors = await run_verdict(dut, stimulus, other, checks, target - 1,
                                                                  state["return"], 12.0, seed)
    errors += unerased_errors(schedule, delivered, target, unerased_what)
    errors += before_return_errors(delivered, target, returned, return_what)
    counted, counts = await unverified_errors(registers, paths, {1})
    errors += counted
    dut._log.info("frame %d: %s; unverified counts %s", target,
                  [cw.describe() for cw in delivered.get(target, [])], counts)
    report(dut, errors)


@cocotb.test()
async def blockage_after_burst_d1(dut):
    """D = 1 QPSK bursts at 30 dB. The signal drops by 30 dB, the noise going on, from 24 symbols into the
    UW after burst T until 480 symbols later (a restart). T is passed unverified at its blocked UW
    position: decoded with no erasure, counted once per path, and out before the signal returns."""
    seed = SEED + 61
    paths = build_paths(dut)
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    target = len(specs) + 3
    specs += [(code, [QPSK]) for code in solo_codes(6)]
    await blocked_uw_after_target(dut, seed, paths, specs, target, "its next UW blocked",
                                  "D = 1, next UW blocked")


@cocotb.test()
async def blockage_inside_burst(dut):
    """A D = 1 QPSK burst with p = 32 loses its last 84 payload symbols (21 bytes) and its next UW to a
    30 dB blockage that ends in a restart. The burst is passed unverified with only the blocked bytes
    erased (at most 24 symbols of tag widening before the gap), so RS repairs it."""
    seed = SEED + 62
    paths = build_paths(dut)
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    target = len(specs) + 3
    specs += [(code, [QPSK]) for code in solo_codes(6, parity=32, base=96)]
    state = {}

    def edit(schedule, channel):
        start, end = payload_span(schedule, burst_position(schedule, target))
        state["cut"] = end - 84 - start  # first blocked payload symbol
        state["return"] = end - 84 + GAP_SYMBOLS
        block_from(schedule, channel, end - 84)

    stimulus, other = make_paths(specs, seed, paths, edit)
    schedule = stimulus.schedule
    checks = lenient_except(schedule, {target - 1})
    bench, registers, delivered, returned, errors = await run_verdict(dut, stimulus, other, checks, target - 1,
                                                                      state["return"], 12.0, seed)
    # QPSK, four symbols a byte, D = 1 and m = 1: payload byte i is codeword byte i
    frame = schedule.frames[target]
    fewest = frame.code.n - math.ceil(state["cut"] / 4)
    most = frame.code.n - (state["cut"] - UW_LEAD) // 4
    if target not in delivered:
        errors.append(f"frame {target}, blocked from payload symbol {state['cut']}, was not delivered")
    else:
        cw = delivered[target][0]
        if cw.failed or cw.data != frame.data[0] or not fewest <= cw.erasures <= most:
            errors.append(f"frame {target}, blocked from payload symbol {state['cut']}: {cw.describe()}, data "
                          f"{'right' if cw.data == frame.data[0] else 'wrong'}; expected decoded with "
                          f"{fewest} to {most} erasures")
        errors += before_return_errors(delivered, target, returned, "D = 1, blocked to the end")
    counted, counts = await unverified_errors(registers, paths, {1})
    errors += counted
    dut._log.info("frame %d: %s; unverified counts %s", target,
                  [cw.describe() for cw in delivered.get(target, [])], counts)
    report(dut, errors)


@cocotb.test()
async def slip_before_blocked_uw(dut):
    """An 8PSK burst at 30 dB fades by 8 dB over its last 96 payload symbols, slips by pi/4 in the middle
    of the fade, and its next UW is blocked. BGL_VERDICT sits at 25 dB, between the clean and the faded
    Es/N0. Whatever the verdict, no codeword of the burst may leave wrong with failed clear (slipped
    and erased, repaired by RS, or flagged failed)."""
    seed = SEED + 63
    paths = build_paths(dut)
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    target = len(specs) + 3
    specs += [(code, [PSK8]) for code in solo_codes(6)]
    state = {}

    def edit(schedule, channel):
        _, end = payload_span(schedule, burst_position(schedule, target))
        fade = int(channel.sample_of_symbol(end - 96))
        uw = int(channel.sample_of_symbol(end + UW_LEAD))
        channel.add_blockage(fade, uw - fade, attenuation_db=8.0)
        channel.add_slip(channel.sample_of_symbol(end - 48), np.pi / 4)
        state["return"] = end + UW_LEAD + GAP_SYMBOLS
        block_from(schedule, channel, end + UW_LEAD)

    stimulus, other = make_paths(specs, seed, paths, edit)
    schedule = stimulus.schedule
    checks = lenient_except(schedule, {target - 1})
    bench, registers, delivered, returned, errors = await run_verdict(dut, stimulus, other, checks, target - 1,
                                                                      state["return"], 25.0, seed)
    if target not in delivered:
        errors.append(f"frame {target}, slipped before its blocked UW, was not delivered")
    else:
        for c, (cw, data) in enumerate(zip(delivered[target], schedule.frames[target].data)):
            if not cw.failed and cw.data != data:
                errors.append(f"frame {target} codeword {c}, slipped before its blocked UW: wrong data with failed "
                              f"clear ({cw.describe()})")
        errors += before_return_errors(delivered, target, returned, "D = 1, next UW blocked")
    counted, counts = await unverified_errors(registers, paths, {0, 1})
    errors += counted
    dut._log.info("frame %d after the slip: %s; unverified counts %s", target,
                  [cw.describe() for cw in delivered.get(target, [])], counts)
    report(dut, errors)


@cocotb.test()
async def blocked_uw_after_last_burst(dut):
    """A D = 4 frame of RS(48,32) in QPSK; the UW after its last burst (b = 3) is blocked by 30 dB until a
    restart. The last burst is passed unverified, so the whole frame is decoded with no erasure and
    leaves before the signal returns."""
    seed = SEED + 64
    paths = build_paths(dut)
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    specs += [(code, [QPSK]) for code in solo_codes(2)]
    target = len(specs)
    specs += [(CODE_DEEP, [QPSK] * CODE_DEEP.depth)]
    specs += [(code, [QPSK]) for code in solo_codes(3)]
    await blocked_uw_after_target(dut, seed, paths, specs, target, "D = 4, the UW after b = 3 blocked",
                                  "D = 4, the UW after b = 3 blocked")
