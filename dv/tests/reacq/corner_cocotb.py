import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import reacq_bench
from reacq_bench import (CTRL, FCW_PER_RS, PSK8, QPSK, ROLLOFF_CODES, SEARCH, SEARCH_WARM, TARGET_SYMBOLS, WINDOW_FCW,
                         Gap, Layout, add_variant, burst_position, count_acquisitions, finish, first_burst_errors,
                         load_stream, open_run, pass_gap, payload_start, signed32, store_address, stream_checks)
from model.bglmodel import scoreboard as sb

SEED = cocotb.RANDOM_SEED
COLD_TARGET_SYMBOLS = 2048
PATH_SLIPS = 0x12C
ACQ_COLD = 1
WARM_UP = 2600  # symbols of BPSK and QPSK bursts for the cold acquisition


# PATH LAYOUT
LAYOUT = Layout()
SKEW_SYMBOLS = 48  # the rear antenna reaches the mast later


def build_stream(seed, modulation, rolloff, gaps, **args):
    """Corner stimulus: a dead input over each blockage and the held timing phase kept."""
    for gap in gaps:
        gap.skew = LAYOUT.skew
        gap.blocked_paths = LAYOUT.blocked
    return reacq_bench.build_stream(seed, modulation, rolloff, gaps, noise_blockage=False, phase_gap_ticks=None,
                                    paths=LAYOUT.paths, **args)


def blocked_paths(gap):
    return [path for path in range(LAYOUT.paths) if gap.blocks(path, LAYOUT.paths)]


def warm_errors(gap):
    """One warm and no cold acquisition over the return on every blocked path."""
    errors = []
    for path in blocked_paths(gap):
        warm, cold, _ = gap.path_counters[path]
        if warm != 1 or cold != 0:
            errors.append(f"path {path}: {warm} warm and {cold} cold acquisitions over the return, expected one warm")
    return errors


def kept_burst_errors(delivered, stream, gap):
    """With one path blocked alone the other path's copy carries the blocked burst, so its frame is
    decoded with no erasure."""
    if LAYOUT.paths == 1 or len(blocked_paths(gap)) == LAYOUT.paths:
        return []
    errors = []
    frame = stream.schedule.frames[gap.frame]
    if gap.frame not in delivered:
        return [f"frame {gap.frame}, blocked on path {blocked_paths(gap)} only, was not delivered"]
    for c, (cw, data) in enumerate(zip(delivered[gap.frame], frame.data)):
        if cw.failed or cw.erasures or cw.data != data:
            errors.append(f"frame {gap.frame} codeword {c}, blocked on one path only: {cw.describe()}, data "
                          f"{'right' if cw.data == data else 'wrong'}; expected no erasure")
    return errors


def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# The store writes an entry only after a whole update interval of trust, 1,024 ticks at reset, and
# these tests drive about 1,200 symbols of learning, 12 ticks at 100 Msym/s. They therefore update
# every 4 ticks unless they give their own STORE fields, with alpha 1 and beta 15, so that the
# frequency is anchored at once and the drift, a few thousandths of an FCW per tick at 100 Msym/s,
# takes no noise from intervals this short.
CORNER_STORE = (2, 1, 15)


async def start(dut, stream, seed, rolloff, warm_frames=True, setup=None, store=CORNER_STORE):
    bench, registers = await open_run(dut, seed, rolloff, paths=LAYOUT.paths, store=store, setup=setup)
    load_stream(bench, stream)
    if warm_frames:
        learn = stream.sample(payload_start(stream.schedule, stream.first_checked))
        await bench.wait_position(learn, 4 * learn + 100_000, "end of the warm-up")
        assert await registers.write(SEARCH, SEARCH_WARM) == 0
    return bench, registers


def lock_errors(gap, limit=TARGET_SYMBOLS, later_limit=None):
    """later_limit applies to path 1 when its blockage ends after path 0's."""
    errors = []
    for path, symbols in sorted(gap.lock_symbols.items()):
        if path == 1 and gap.skew and later_limit is not None:
            limit = later_limit
        if symbols is None or symbols > limit:
            errors.append(f"{gap.seconds} s gap, path {path}: both locks after {symbols} symbols, limit {limit}")
    return errors


async def single_gap(dut, seed, modulation, rolloff, seconds=0.01, esn0_db=12.0, **stream_args):
    """One blockage after the warm-up and learning; the bursts after the return must decode unerased."""
    gap = Gap(seconds)
    stream = build_stream(seed, modulation, rolloff, [gap], esn0_db=esn0_db, warm_up_symbols=WARM_UP, learn_symbols=1200,
                          after_symbols=1600, **stream_args)
    bench, registers = await start(dut, stream, seed, rolloff)
    errors = await pass_gap(dut, bench, registers, stream, gap)
    errors += lock_errors(gap)
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors + first_burst_errors(stream, delivered, gap, stream.tail_index)
    errors += warm_errors(gap)
    return errors


# BLOCKAGE INSIDE THE UNIQUE WORD
@cocotb.test()
async def blockage_in_unique_word(dut):
    """A 10 ms blockage starting 20 symbols into a UW: the burst is lost, the one before it is either
    decoded right or flagged failed, the return is warm within 256 symbols, the next bursts decode
    unerased and PATH_SLIPS does not move."""
    seed = SEED + 41
    gap = Gap(0.01)
    stream = build_stream(seed, QPSK, 0.20, [gap], esn0_db=12.0, warm_up_symbols=WARM_UP, learn_symbols=1200, after_symbols=1600)
    schedule = stream.schedule
    uw = schedule.burst_start[burst_position(schedule, gap.frame)]
    gap.block_symbol = uw + 20
    gap.pause_symbol = gap.block_symbol + 128
    gap.return_symbol = gap.pause_symbol + 8
    bench, registers = await start(dut, stream, seed, 0.20)
    slips_before, _ = await registers.read(PATH_SLIPS)
    errors = await pass_gap(dut, bench, registers, stream, gap)
    errors += lock_errors(gap)
    # The burst before the blocked UW gets its pending verdict at the restart, by the rule of the
    # framing specification (lock and flywheel). Either outcome of that rule is accepted here: the
    # burst decoded right, or every codeword of it flagged failed. Wrong bytes delivered unflagged
    # are not.
    previous = gap.frame - 1
    checks = stream_checks(stream)
    checks[previous] = sb.FrameCheck(strict=False)
    delivered, stream_errors = await finish(dut, bench, registers, stream, checks)
    if previous in delivered:
        for c, (cw, data) in enumerate(zip(delivered[previous], schedule.frames[previous].data)):
            if not cw.failed and cw.data != data:
                stream_errors.append(f"frame {previous} before the blocked UW, codeword {c}: wrong data not flagged "
                                     f"({cw.describe()})")
    dut._log.info("frame %d before the blocked UW: %s", previous,
                  [cw.describe() for cw in delivered[previous]] if previous in delivered else "not delivered")
    errors += stream_errors + first_burst_errors(stream, delivered, gap, stream.tail_index)
    errors += kept_burst_errors(delivered, stream, gap)
    slips_after, _ = await registers.read(PATH_SLIPS)
    if slips_after != slips_before:
        errors.append(f"PATH_SLIPS went from {slips_before} to {slips_after}; the channel has no slip")
    report(dut, errors)


# RETURN OUTSIDE THE STORED WINDOW
@cocotb.test()
async def return_outside_window(dut):
    """The carrier moves by three SEARCH_WINDOW widths over a 10 ms blockage, far more than the stored
    drift gives: the warm search finds nothing in its window, a cold search follows and locks within
    2,048 symbols of its start, and the bursts after the cold acquisition budget decode unerased."""
    seed = SEED + 42
    gap = Gap(0.01, frequency_step=3 * WINDOW_FCW / FCW_PER_RS)
    stream = build_stream(seed, QPSK, 0.20, [gap], esn0_db=12.0, warm_up_symbols=WARM_UP, learn_symbols=1200, after_symbols=4800,
                          drift_fcw=0.0)
    bench, registers = await start(dut, stream, seed, 0.20, warm_frames=False)
    return_sample = stream.sample(gap.return_symbol)
    cold_start = cocotb.start_soon(first_cold_search(bench, return_sample))
    errors = await pass_gap(dut, bench, registers, stream, gap, limit_symbols=3 * COLD_TARGET_SYMBOLS)
    await count_acquisitions(registers, gap)
    fails = gap.warm_fails
    if gap.cold != 1:
        errors.append(f"{gap.cold} cold acquisitions after the return, expected one")
    if fails != 1:
        errors.append(f"{fails} failed warm searches after the return, expected one")
    # the cold acquisition target counts from the start of the cold search
    started = cold_start.result() if cold_start.done() else None
    lock = gap.lock_symbols.get(0)
    if started is None or lock is None:
        errors.append(f"no cold search seen after the return (lock after {lock} symbols)")
    else:
        cold_symbols = lock - (started - return_sample) / 4
        dut._log.info("cold search %.0f symbols after the return, both locks %.0f symbols after its start",
                      (started - return_sample) / 4, cold_symbols)
        if cold_symbols > COLD_TARGET_SYMBOLS:
            errors.append(f"both locks {cold_symbols:.0f} symbols after the cold search started, target "
                          f"{COLD_TARGET_SYMBOLS}")
    # bursts that start 256 symbols after the lock or later are required
    schedule = stream.schedule
    ready = gap.return_symbol + (lock if lock is not None else 3 * COLD_TARGET_SYMBOLS) + 256
    late = [i for i in range(gap.frame + 1, stream.tail_index)
            if schedule.burst_start[burst_position(schedule, i)] >= ready]
    checks = stream_checks(stream)
    for index in range(gap.frame + 1, late[0] if late else stream.tail_index):
        checks[index] = sb.FrameCheck(strict=False)
    delivered, stream_errors = await finish(dut, bench, registers, stream, checks)
    errors += stream_errors
    if not late:
        errors.append("stimulus: no burst after the cold budget")
    else:
        errors += first_burst_errors(stream, delivered, gap, stream.tail_index, first=late[0])
    report(dut, errors)


async def first_cold_search(bench, from_sample):
    """Sample position at which the path status first shows ACQ_COLD after from_sample."""
    while True:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        if bench.position >= from_sample and bench.status_layout.unpack(
                int(bench.path(0).path_stat_status_o.value))["state"] == ACQ_COLD:
            return bench.position


# RETURN IN MID-PAYLOAD
@cocotb.test()
async def return_mid_payload(dut):
    """The signal returns 300 symbols before the next UW: both locks come before that UW, and the burst
    it opens decodes unerased."""
    seed = SEED + 43
    gap = Gap(0.1)
    stream = build_stream(seed, QPSK, 0.20, [gap], esn0_db=8.5, warm_up_symbols=WARM_UP, learn_symbols=1200, after_symbols=1600)
    schedule = stream.schedule
    next_uw = schedule.burst_start[burst_position(schedule, gap.frame) + 1]
    gap.return_symbol = next_uw - 300
    gap.pause_symbol = gap.return_symbol - 8
    gap.block_symbol = gap.pause_symbol - 128
    bench, registers = await start(dut, stream, seed, 0.20)
    errors = await pass_gap(dut, bench, registers, stream, gap)
    errors += lock_errors(gap, 300 - 16, 300 - 16 - gap.skew)
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors + first_burst_errors(stream, delivered, gap, stream.tail_index)
    errors += kept_burst_errors(delivered, stream, gap)
    report(dut, errors)


# WARM RETURN INTO 8PSK
@cocotb.test()
async def warm_return_8psk_stored_order(dut):
    """8PSK traffic at Es/N0 14 dB, M_acq = 4: the entry's order set holds 8PSK before the blockage, and
    the warm return with that order locks within 256 symbols."""
    seed = SEED + 44
    gap = Gap(0.1)
    stream = build_stream(seed, PSK8, 0.20, [gap], esn0_db=14.0, warm_up_symbols=WARM_UP, learn_symbols=1200, after_symbols=1600)
    bench, registers = await start(dut, stream, seed, 0.20)
    errors = []

    async def check_order(registers):
        for path in blocked_paths(gap):
            info, _ = await registers.read(store_address(path, 0, 3))
            if info & 1 != 1 or not info >> 3 & 1:
                errors.append(f"path {path}: STORE_INFO {info:#x} before the return, expected valid with 8PSK "
                              "in the order set (bit 3)")

    errors += await pass_gap(dut, bench, registers, stream, gap, before_return=check_order)
    errors += lock_errors(gap)
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors + first_burst_errors(stream, delivered, gap, stream.tail_index)
    errors += kept_burst_errors(delivered, stream, gap)
    errors += warm_errors(gap)
    report(dut, errors)


# RETURN ONTO ANOTHER CARRIER
@cocotb.test()
async def return_onto_selected_carrier(dut):
    """Software preloads entry 5 through the window with a carrier 0.06 Rs away and selects it during a
    10 ms blockage. The signal returns on that carrier: the warm search starts from entry 5 and
    locks within 256 symbols, entry 5 is confirmed and entry 0 is left alone."""
    seed = SEED + 45
    gap = Gap(0.01, frequency_step=0.06)
    stream = build_stream(seed, QPSK, 0.20, [gap], esn0_db=12.0, warm_up_symbols=WARM_UP, learn_symbols=1200, after_symbols=1600,
                          drift_fcw=0.0)
    bench, registers = await start(dut, stream, seed, 0.20)
    errors = []
    other = stream.base_frequency + gap.frequency_step
    state = {}

    async def select(registers):
        for path in range(LAYOUT.paths):
            for word, value in ((0, round(other * FCW_PER_RS)), (1, 0), (3, 1 | 1 << (1 + QPSK))):
                assert await registers.write(store_address(path, 5, word), value & 0xFFFFFFFF) == 0
        assert await registers.write(CTRL, 1 | 5 << 4 | ROLLOFF_CODES[0.20] << 8 | 2 << 12) == 0
        for path in range(LAYOUT.paths):
            state[path, "entry0"] = [(await registers.read(store_address(path, 0, w)))[0] for w in range(4)]
            state[path, "stamp5"] = (await registers.read(store_address(path, 5, 2)))[0]

    errors += await pass_gap(dut, bench, registers, stream, gap, before_return=select)
    errors += lock_errors(gap)
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors + first_burst_errors(stream, delivered, gap, stream.tail_index)
    errors += warm_errors(gap)
    for path in range(LAYOUT.paths):
        entry0 = [(await registers.read(store_address(path, 0, w)))[0] for w in range(4)]
        if entry0[:3] != state[path, "entry0"][:3]:
            errors.append(f"path {path}: entry 0 changed after entry 5 was selected: {state[path, 'entry0']} then "
                          f"{entry0}")
        stamp5 = (await registers.read(store_address(path, 5, 2)))[0]
        fcw5 = signed32((await registers.read(store_address(path, 5, 0)))[0])
        if stamp5 == state[path, "stamp5"]:
            errors.append(f"path {path}: entry 5 was never written after the return on its carrier")
        if abs(fcw5 / FCW_PER_RS - other) > 0.002:
            errors.append(f"path {path}: entry 5 holds {fcw5 / FCW_PER_RS:+.5f} Rs, the carrier is at {other:+.5f} Rs")
    report(dut, errors)


# DRIFT LEARNED OVER SEVERAL BLOCKAGES
@cocotb.test()
async def drift_learned_then_long_gap(dut):
    """Ticks at 1 Msym/s and a carrier drifting at 250 FCW per tick throughout, gaps included. Three
    10 ms blockages with traffic between them, then a 100 ms blockage over which the carrier moves
    three SEARCH_WINDOW half-widths: the learned drift must bring the prediction inside the window,
    so the return is warm and locks within 256 symbols. STORE updates every 128 ticks with beta 3,
    because at the reset gains the drift takes about 0.2 s of trusted tracking to learn, far more
    traffic than this test drives; the reset gains are run by the stress trust test. An update every
    16 ticks learns faster but leaves about 100 FCW per tick of noise on the drift, which over the
    100 ms gap is near the window's edge."""
    seed = SEED + 46
    drift = 250.0
    gaps = [Gap(0.01), Gap(0.01), Gap(0.01), Gap(0.1)]
    stream = build_stream(seed, QPSK, 0.20, gaps, esn0_db=12.0, warm_up_symbols=WARM_UP, learn_symbols=6000,
                          after_symbols=1200, rate_msym=1, drift_fcw=drift)
    bench, registers = await start(dut, stream, seed, 0.20, store=(7, 1, 3))
    errors = []
    for gap in gaps:
        errors += await pass_gap(dut, bench, registers, stream, gap)
    last = gaps[-1]
    learned = last.stored_drift / 2**16
    dut._log.info("learned drift before the 100 ms blockage %.1f FCW per tick, channel %.1f", learned, drift)
    errors += lock_errors(last)
    errors += warm_errors(last)
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors + first_burst_errors(stream, delivered, last, stream.tail_index)
    report(dut, errors)


# TIMING ACQUISITION AT LOW ROLL-OFF
async def rolloff_cold(dut, rolloff, seed):
    """Cold acquisition on QPSK at Es/N0 8.5 dB: both locks within 2,048 symbols of the first sample,
    and the learning bursts decode unerased."""
    stream = build_stream(seed, QPSK, rolloff, [], esn0_db=8.5, learn_symbols=1600, warm_up_symbols=2600)
    bench, registers = await open_run(dut, seed, rolloff, paths=LAYOUT.paths)
    load_stream(bench, stream)
    watcher = cocotb.start_soon(bench.lock_watch(0, 3 * COLD_TARGET_SYMBOLS))
    result, notes = await watcher
    errors = list(notes)
    symbols = result.get(0)
    dut._log.info("roll-off %.2f: both locks %s symbols after the first sample", rolloff, symbols)
    if symbols is None or symbols > COLD_TARGET_SYMBOLS:
        errors.append(f"both locks after {symbols} symbols, cold target {COLD_TARGET_SYMBOLS}")
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors
    report(dut, errors)


async def rolloff_warm(dut, rolloff, seed):
    errors = await single_gap(dut, seed, QPSK, rolloff, seconds=0.1, esn0_db=8.5)
    report(dut, errors)


@cocotb.test()
async def timing_cold_rolloff_005(dut):
    await rolloff_cold(dut, 0.05, SEED + 51)


@cocotb.test()
async def timing_cold_rolloff_010(dut):
    await rolloff_cold(dut, 0.10, SEED + 52)


@cocotb.test()
async def timing_warm_rolloff_005(dut):
    """A 100 ms blockage at roll-off 0.05, QPSK at 8.5 dB: both locks within 256 symbols of the return."""
    await rolloff_warm(dut, 0.05, SEED + 53)


@cocotb.test()
async def timing_warm_rolloff_010(dut):
    """As timing_warm_rolloff_005 at roll-off 0.10."""
    await rolloff_warm(dut, 0.10, SEED + 54)


# DIVERSITY BUILD
STAGGERED = ["blockage_in_unique_word", "return_outside_window", "return_mid_payload", "warm_return_8psk_stored_order",
             "return_onto_selected_carrier", "drift_learned_then_long_gap", "timing_warm_rolloff_005",
             "timing_warm_rolloff_010"]
BOTH_COLD = ["timing_cold_rolloff_005", "timing_cold_rolloff_010"]
# path 1 (rear) or path 0 (front) blocked while the other keeps the signal
ONE_PATH = {"blockage_in_unique_word": 1, "return_mid_payload": 0, "warm_return_8psk_stored_order": 1}


for _name in STAGGERED:
    add_variant(globals(), _name, Layout(2, SKEW_SYMBOLS), "staggered",
                f"path 1 blocked {SKEW_SYMBOLS} symbols after path 0")
for _name in BOTH_COLD:
    add_variant(globals(), _name, Layout(2), "both_paths", "both paths acquiring")
for _name, _path in ONE_PATH.items():
    add_variant(globals(), _name, Layout(2, 0, (_path,)), "one_path", f"path {_path} blocked alone")
