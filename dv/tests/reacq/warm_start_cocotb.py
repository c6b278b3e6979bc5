import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import reacq_bench
from reacq_bench import (ACQ_COLD, FCW_PER_RS, PHASE_GAP_TICKS, PSK8, QPSK, SEARCH, SEARCH_WARM, STORE, TARGET_SYMBOLS,
                         WINDOW_FCW, Gap, Layout, add_variant, burst_position, finish, first_burst_errors, load_stream,
                         open_run, pass_gap, payload_start, read_entry, store_address, stream_checks)
from reacq_cases import SPARSE_CYCLES
from model.bglmodel import scoreboard as sb

SEED = cocotb.RANDOM_SEED
COLD_TARGET_SYMBOLS = 2048
WARM_UP = 2600  # symbols of BPSK and QPSK bursts for the cold acquisition
CORNER_STORE = (2, 1, 15)  # as the corner tests: anchored at once, no drift noise from short intervals
WATCH_SYMBOLS = 4096  # per-cycle watch after a return
PHASE_GAP_RESET = 20  # ticks
HELD_PHASE_STEP = 0.5  # symbols, the timing phase at the return furthest from the held one


# PATH LAYOUT
LAYOUT = Layout()
SKEW_SYMBOLS = 48


def blocked_paths():
    return list(range(LAYOUT.paths))


def build_stream(seed, modulation, gaps, held_phase=True, **args):
    """Stimulus with a dead input over each blockage. With held_phase the timing phase is kept over
    every gap, otherwise the bench draws a new one at the return of every gap of PHASE_GAP_TICKS or
    more (set_timing_steps replaces the draw)."""
    for gap in gaps:
        gap.skew = LAYOUT.skew
    args.setdefault("warm_up_symbols", WARM_UP)
    args.setdefault("phase_gap_ticks", None if held_phase else PHASE_GAP_TICKS)
    return reacq_bench.build_stream(seed, modulation, 0.20, gaps, noise_blockage=False, paths=LAYOUT.paths, **args)


def set_timing_steps(stream, step):
    """Replace the drawn timing steps by one step, and count the samples again."""
    for gap in stream.gaps:
        for path in gap.timing_steps:
            gap.timing_steps[path] = step
    stream.count = stream.timebase(0).sample_count(len(stream.symbols))


async def start(dut, stream, seed, store=CORNER_STORE, sparse_cycles=1, setup=None, short_search=True):
    """Run to the end of the warm-up, then with short_search searches of one frame (a warm search with
    M = 8 takes eight), as in the reacquisition runs. Without it every search keeps the SEARCH
    reset value of 16 frames, so that a search over the wrong bins fails on the noise."""
    bench, registers = await open_run(dut, seed, 0.20, paths=LAYOUT.paths, sparse_cycles=sparse_cycles, store=store,
                                      stream=stream, setup=setup)
    load_stream(bench, stream)
    learn = stream.sample(payload_start(stream.schedule, stream.first_checked))
    await bench.wait_position(learn, 4 * learn + 100_000, "end of the warm-up")
    if short_search:
        assert await registers.write(SEARCH, SEARCH_WARM) == 0
    return bench, registers


def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ORDER SET OF AN ENTRY
# STORE_INFO[3:1] holds the set, one bit per modulation ([1] BPSK, [2] QPSK, [3] 8PSK), and bit 0
# sets valid. Every test writes the set here only.
def order_info(orders):
    info = 1
    for order in orders:
        info |= 1 << (1 + order)
    return info


async def write_orders(registers, path, orders, entry=0):
    assert await registers.write(store_address(path, entry, 3), order_info(orders)) == 0, "STORE_INFO write refused"


def predict(stream, gap, error_fcw, orders):
    """Entry writes at the end of the gap: the prediction is the channel's carrier at each path's
    return plus error_fcw, the drift the channel's, and the order set orders. The write stamps the
    entry, so its age at the return is under a tick."""

    async def write(registers):
        for path in blocked_paths():
            back = stream.sample(gap.block_symbols(path)[1], path)
            fcw = round(stream.channel_fcw(back, path)) + error_fcw
            assert await registers.write(store_address(path, 0, 0), fcw & 0xFFFFFFFF) == 0
            assert await registers.write(store_address(path, 0, 1), round(stream.drift_fcw * 2**16) & 0xFFFFFFFF) == 0
            await write_orders(registers, path, orders)
    return write


# RETURN MONITOR
class ReturnMonitor:
    """Per cycle from a path's return: state changes, search results, and the stretches in which the
    locks were high with the loop's total frequency (FCW plus integrator) away from the carrier.
    Stretches count only once both locks have been seen low after the return, because the locks
    may still show the state before the gap in the first cycles."""

    def __init__(self, bench, stream, path, back, tolerance_rs, carrier_only=False, symbols=WATCH_SYMBOLS):
        self.bench = bench
        self.path = path
        self.back = back
        self.end = back + 4 * symbols
        self.carrier = stream.channel_fcw(back, path)
        self.tolerance = tolerance_rs * FCW_PER_RS
        self.carrier_only = carrier_only
        self.states = []  # (symbols from the return, state)
        self.searches = []  # (symbols from the return, found, state)
        self.search_orders = []  # M of each search result, None where the model does not show it
        self.stretches = []  # [first symbol, symbols, largest error in Rs]
        offsets = {name: shift for name, shift, _, _ in bench.status_layout.offsets()}
        self.fcw_shift = offsets["fcw"]
        self.integrator_shift = offsets["integrator"]
        try:
            self.m_handle = bench.path(path).search_acq_m_log2
        except AttributeError:
            self.m_handle = None

    def symbol(self):
        return (self.bench.position - self.back) / 4

    def total_error(self, word):
        fcw = reacq_bench.signed32(word >> self.fcw_shift)
        integrator = reacq_bench.signed32(word >> self.integrator_shift)
        return reacq_bench.signed32(round(fcw + integrator - self.carrier))

    async def run(self):
        bench = self.bench
        while bench.position < self.back:
            await bench.wait_cycles(4)
        seen_low = False
        stretch = None
        last_state = None
        while bench.position < self.end:
            await RisingEdge(bench.dut.clk_i)
            await ReadOnly()
            state, timing, carrier = bench.status_fields(self.path)
            if state != last_state:
                self.states.append((self.symbol(), state))
                last_state = state
            if int(bench.done_handles[self.path].value):
                self.searches.append((self.symbol(), int(bench.found_handles[self.path].value), state))
                self.search_orders.append(None if self.m_handle is None else 1 << int(self.m_handle.value))
            locked = carrier if self.carrier_only else timing and carrier
            if not (timing and carrier):
                seen_low = True
            error = None
            if locked and seen_low:
                error = self.total_error(int(bench.status_handles[self.path].value))
                if abs(error) <= self.tolerance:
                    error = None
            if error is None:
                stretch = None
                continue
            if stretch is None:
                stretch = [self.symbol(), 0.0, 0.0]
                self.stretches.append(stretch)
            stretch[1] = self.symbol() - stretch[0]
            if abs(error) / FCW_PER_RS > abs(stretch[2]):
                stretch[2] = error / FCW_PER_RS

    def cold_starts(self):
        """Symbols from the return to every entry into cold search."""
        return [symbol for symbol, state in self.states if state == ACQ_COLD]

    def log(self, dut, what):
        names = ("idle", "cold", "warm", "settle", "track", "blocked")
        states = ", ".join(f"{symbol:.0f} {names[state] if state < len(names) else state}"
                           for symbol, state in self.states[:12])
        searches = ", ".join(f"{symbol:.0f} {'found' if found else 'none'} in {names[state]} with M {order or '?'}"
                             for (symbol, found, state), order in zip(self.searches[:8], self.search_orders))
        dut._log.info("%s, path %d: states (symbols from the return) %s; searches %s; locks off the carrier %s",
                      what, self.path, states or "none", searches or "none",
                      [(round(a), round(b), f"{c:+.2e}") for a, b, c in self.stretches[:6]] or "none")


def start_monitors(bench, stream, gap, tolerance_rs, carrier_only=False, symbols=WATCH_SYMBOLS):
    monitors = {}
    for path in blocked_paths():
        back = stream.sample(gap.block_symbols(path)[1], path)
        monitors[path] = ReturnMonitor(bench, stream, path, back, tolerance_rs, carrier_only, symbols)
        monitors[path].task = cocotb.start_soon(monitors[path].run())
    return monitors


async def stop_monitors(monitors):
    for monitor in monitors.values():
        if not monitor.task.done():
            await monitor.task


# CHECKS
def lock_errors(gap, limit, what="return"):
    errors = []
    for path in blocked_paths():
        symbols = gap.lock_symbols.get(path)
        if symbols is None or symbols > limit:
            errors.append(f"{gap.seconds} s gap, path {path}: both locks after {symbols} symbols of the {what}, "
                          f"limit {limit}")
    return errors


def off_carrier_errors(monitors, what, longest_symbols=0.0):
    errors = []
    for path, monitor in monitors.items():
        for first, symbols, error in monitor.stretches:
            if symbols >= longest_symbols:
                errors.append(f"path {path}: {what} from symbol {first:.0f} after the return for {symbols:.0f} "
                              f"symbols with the loop {error:+.2e} Rs from the carrier")
                break
    return errors


def unflagged_errors(stream, delivered, frames):
    """Delivered codewords of lenient frames must be right or flagged failed."""
    errors = []
    for index in frames:
        for c, (cw, data) in enumerate(zip(delivered.get(index, []), stream.schedule.frames[index].data)):
            if not cw.failed and cw.data != data:
                errors.append(f"frame {index} codeword {c}: wrong data not flagged ({cw.describe()})")
    return errors


async def settle_after_lock(dut, bench, registers, stream, gap, lock_symbols):
    """Frames whose burst starts 256 symbols after the lock or later must decode clean, and the frames
    of the relock before them may be lost or flagged but never wrong and unflagged."""
    schedule = stream.schedule
    ready = gap.return_symbol + (lock_symbols if lock_symbols is not None else 3 * COLD_TARGET_SYMBOLS) + 256
    late = [index for index in range(gap.frame + 1, stream.tail_index)
            if schedule.burst_start[burst_position(schedule, index)] >= ready]
    last_lenient = late[0] if late else stream.tail_index
    checks = stream_checks(stream)
    for index in range(gap.frame + 1, last_lenient):
        checks[index] = sb.FrameCheck(strict=False)
    delivered, errors = await finish(dut, bench, registers, stream, checks)
    errors += unflagged_errors(stream, delivered, range(stream.first_checked, last_lenient))
    if not late:
        errors.append("stimulus: no burst starts 256 symbols after the lock")
    else:
        errors += first_burst_errors(stream, delivered, gap, stream.tail_index, first=late[0])
    return errors


def latest_lock(gap):
    values = [gap.lock_symbols.get(path) for path in blocked_paths()]
    return None if any(value is None for value in values) else max(values)


# COLD SEARCH AFTER A FAILED WARM SEARCH
def cold_lock_errors(dut, monitors, gap, name, from_first):
    """One failed warm search and one cold acquisition on every path, and both locks within the cold
    budget of the start of the first cold search, or of the last one begun before the lock."""
    errors = []
    for path, monitor in monitors.items():
        monitor.log(dut, name)
        warm, cold, fails = gap.path_counters[path]
        if fails != 1 or cold != 1:
            errors.append(f"path {path}: {fails} failed warm searches and {cold} cold acquisitions after the return, "
                          "expected one of each")
        starts = monitor.cold_starts()
        lock = gap.lock_symbols.get(path)
        if not starts or lock is None:
            errors.append(f"path {path}: cold search starts {starts}, both locks after {lock} symbols")
            continue
        if from_first or min(starts) > lock:
            started, which = starts[0], "first cold search"
        else:
            started, which = max(symbol for symbol in starts if symbol <= lock), "cold search"
        dut._log.info("path %d: %s %.0f symbols after the return, both locks %.0f symbols after its start", path,
                      which, started, lock - started)
        if lock - started > COLD_TARGET_SYMBOLS:
            errors.append(f"path {path}: both locks {lock - started:.0f} symbols after the {which} started, "
                          f"target {COLD_TARGET_SYMBOLS}")
    return errors


async def warm_fail_then_cold(dut, short_search):
    seed = SEED + 71
    gap = Gap(0.01)
    stream = build_stream(seed, QPSK, [gap], esn0_db=8.5, learn_symbols=1200, after_symbols=6400, rate_msym=1)
    bench, registers = await start(dut, stream, seed, short_search=short_search)
    monitors = start_monitors(bench, stream, gap, 1 / 64)
    errors = await pass_gap(dut, bench, registers, stream, gap, limit_symbols=3 * COLD_TARGET_SYMBOLS,
                            before_return=predict(stream, gap, round(0.05 * FCW_PER_RS), {QPSK}))
    await stop_monitors(monitors)
    errors += cold_lock_errors(dut, monitors, gap, "cold_after_warm_fail", from_first=False)
    errors += off_carrier_errors(monitors, "both locks")
    errors += await settle_after_lock(dut, bench, registers, stream, gap, latest_lock(gap))
    report(dut, errors)


@cocotb.test()
async def cold_after_warm_fail(dut):
    """QPSK at Es/N0 8.5 dB and 1 Msym/s ticks, the return 0.05 Rs from the prediction, searches of 16
    frames: the warm search fails, one cold search follows, and both locks come within 2,048
    symbols of its start with the loop on the carrier. No lock is taken with the loop away from the
    carrier (at the failed prediction), and the bursts after the relock decode."""
    await warm_fail_then_cold(dut, short_search=False)


@cocotb.test()
async def cold_after_warm_fail_one_frame(dut):
    """As cold_after_warm_fail with the searches of one frame of the reacquisition runs, where the
    warm search over the window bins must not take a noise peak for the line."""
    await warm_fail_then_cold(dut, short_search=True)


# WARM RETURNS ON AN ENTRY OF SEVERAL ORDERS
async def warm_return_on_orders(dut, seed, modulation, esn0_db, orders, error_rs):
    """A 10 ms blockage at 100 Msym/s on an entry whose trusted headers carried orders, the prediction
    error_rs from the carrier: the return is one warm acquisition, both locks within 256 symbols,
    and the first whole burst after it decodes with no erasure."""
    gap = Gap(0.01, expect_warm=True)
    stream = build_stream(seed, modulation, [gap], esn0_db=esn0_db, learn_symbols=1200, after_symbols=1600)
    bench, registers = await start(dut, stream, seed)
    errors = await pass_gap(dut, bench, registers, stream, gap,
                            before_return=predict(stream, gap, round(error_rs * FCW_PER_RS), orders))
    errors += lock_errors(gap, TARGET_SYMBOLS)
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors + first_burst_errors(stream, delivered, gap, stream.tail_index)
    return errors


@cocotb.test()
async def warm_return_qpsk_on_8psk_entry(dut):
    """QPSK at Es/N0 8.5 dB returning onto an entry that carried QPSK and 8PSK: the warm search must
    find the line with the fourth power."""
    report(dut, await warm_return_on_orders(dut, SEED + 72, QPSK, 8.5, {QPSK, PSK8}, 1e-3))


@cocotb.test()
async def warm_return_8psk_on_mixed_entry(dut):
    """8PSK at Es/N0 14 dB returning onto an entry that carried QPSK and 8PSK: the warm search must
    find the line with the eighth power."""
    report(dut, await warm_return_on_orders(dut, SEED + 73, PSK8, 14.0, {QPSK, PSK8}, 1e-3))


# 8PSK LINE FOUND WITH M = 8 ONLY
@cocotb.test()
async def return_8psk_mod8_line(dut):
    """8PSK at Es/N0 14 dB with M_acq = 4, on an entry that carried QPSK and 8PSK, the prediction three
    window half-widths from the carrier: the warm search fails. Bursts of eight codewords (5,440
    payload symbols) keep the BPSK unique words and headers, whose fourth power holds a line, out of
    the cold searches that follow, so only a search with M = 8 finds the line. The cold searches
    alternate M_acq and M = 8, beginning with M = 8 after the 8PSK headers before the gap, so the
    second finds it at the latest. Both locks come within 2,048 symbols of the start of that search
    with the loop on the carrier, and the bursts after the relock decode."""
    seed = SEED + 74
    gap = Gap(0.01)
    stream = build_stream(seed, PSK8, [gap], esn0_db=14.0, learn_symbols=1200, after_symbols=12_000, codewords=8)
    bench, registers = await start(dut, stream, seed, short_search=False)
    monitors = start_monitors(bench, stream, gap, 1 / 64, symbols=3 * COLD_TARGET_SYMBOLS)
    errors = await pass_gap(dut, bench, registers, stream, gap, limit_symbols=3 * COLD_TARGET_SYMBOLS,
                            before_return=predict(stream, gap, 3 * WINDOW_FCW, {QPSK, PSK8}))
    await stop_monitors(monitors)
    for path, monitor in monitors.items():
        monitor.log(dut, "return_8psk_mod8_line")
        lock = gap.lock_symbols.get(path)
        if lock is None:
            errors.append(f"path {path}: no lock within {3 * COLD_TARGET_SYMBOLS} symbols of the return")
            continue
        colds = [symbol for symbol, found, state in monitor.searches if state == ACQ_COLD and symbol <= lock]
        found = [symbol for symbol, hit, state in monitor.searches if state == ACQ_COLD and hit and symbol <= lock]
        if not found or len(colds) > 2:
            errors.append(f"path {path}: cold search results before the lock at {colds} symbols, lines found at "
                          f"{found}; expected the line within two cold searches")
        starts = [symbol for symbol in monitor.cold_starts() if symbol <= lock]
        if starts and lock - starts[-1] > COLD_TARGET_SYMBOLS:
            errors.append(f"path {path}: both locks {lock - starts[-1]:.0f} symbols after the last cold search "
                          f"started, target {COLD_TARGET_SYMBOLS}")
    errors += off_carrier_errors(monitors, "both locks")
    errors += await settle_after_lock(dut, bench, registers, stream, gap, latest_lock(gap))
    report(dut, errors)


# COLD SEARCH ORDER AFTER AN 8PSK HEADER
HEADER_ESN0_DB = 14.0  # 8PSK traffic before the gap


def move_return_to_next_burst(stream, gap):
    """Return at the same payload offset one burst later, so that the blockage cuts the gap's burst
    after its header and also takes the unique word and header of the next one."""
    schedule = stream.schedule
    offset = gap.return_symbol - payload_start(schedule, gap.frame)
    post = gap.return_symbol - gap.pause_symbol
    gap.return_symbol = payload_start(schedule, gap.frame + 1) + offset
    gap.pause_symbol = gap.return_symbol - post


async def cold_order_case(dut, name, seed, stream, gap):
    """Entry {QPSK, 8PSK} three window half-widths from the carrier, searches of 16 frames: one failed
    warm search, one cold acquisition, both locks within 2,048 symbols of the start of the first cold
    search with the loop on the carrier, and the bursts after the relock decoded."""
    bench, registers = await start(dut, stream, seed, short_search=False)
    monitors = start_monitors(bench, stream, gap, 1 / 64, symbols=3 * COLD_TARGET_SYMBOLS)
    errors = await pass_gap(dut, bench, registers, stream, gap, limit_symbols=3 * COLD_TARGET_SYMBOLS,
                            before_return=predict(stream, gap, 3 * WINDOW_FCW, {QPSK, PSK8}))
    await stop_monitors(monitors)
    errors += cold_lock_errors(dut, monitors, gap, name, from_first=True)
    errors += off_carrier_errors(monitors, "both locks")
    errors += await settle_after_lock(dut, bench, registers, stream, gap, latest_lock(gap))
    report(dut, errors)


@cocotb.test()
async def qpsk_return_after_8psk_header(dut):
    """8PSK bursts at Es/N0 14 dB up to a 10 ms blockage at 1 Msym/s that starts after the header of
    the last one, then QPSK at 8.5 dB from the return on. The blockage also takes the unique word and
    header of the first QPSK burst, so the last header before it is 8PSK and the cold searches after
    the failed warm search begin with M = 8. The QPSK line needs M_acq, yet both locks must come
    within 2,048 symbols of the first cold search's start."""
    seed = SEED + 79
    gap = Gap(0.01)
    stream = build_stream(seed, PSK8, [gap], esn0_db=8.5, learn_symbols=1200, after_symbols=8000, rate_msym=1,
                          after_modulation=QPSK)
    move_return_to_next_burst(stream, gap)
    stream.stretches.append((0, gap.block_symbol + gap.skew,
                             dict(attenuation_db=0.0, noise_db=8.5 - HEADER_ESN0_DB)))
    await cold_order_case(dut, "qpsk_return_after_8psk_header", seed, stream, gap)


@cocotb.test()
async def psk8_return_after_8psk_header(dut):
    """8PSK at Es/N0 14 dB and 1 Msym/s before and after a 10 ms blockage that starts after an 8PSK
    header. Bursts of eight codewords keep the BPSK unique words and headers out of the cold
    searches, so only a search with M = 8 finds the line, and the first cold search must be that
    one."""
    seed = SEED + 80
    gap = Gap(0.01)
    stream = build_stream(seed, PSK8, [gap], esn0_db=14.0, learn_symbols=1200, after_symbols=12_000, rate_msym=1,
                          codewords=8)
    await cold_order_case(dut, "psk8_return_after_8psk_header", seed, stream, gap)


# SHORT BLOCKAGE INSIDE THE RELOCK
@cocotb.test()
async def blockage_inside_relock(dut):
    """100 Msym/s QPSK at 12 dB: a 500 ms blockage, then 40 symbols after its return a 20 us one. The
    gap limits count from the last cycle with both loops locked in their tracking gears, before the
    500 ms gap, so the second return is a long-gap return that restarts the timing window, although
    20 us is under GAP. The timing phase moves by half a symbol over the 500 ms gap. Both locks come
    within 256 symbols of the second return, one warm acquisition, and the first whole burst after
    it decodes with no erasure."""
    seed = SEED + 75
    first, second = Gap(0.5), Gap(20e-6, expect_warm=True)
    stream = build_stream(seed, QPSK, [first, second], held_phase=False, esn0_db=12.0, learn_symbols=1200,
                          after_symbols=[0, 1600])
    second.block_symbol = first.return_symbol + 40
    second.pause_symbol = second.block_symbol + 128
    second.return_symbol = second.pause_symbol + 8
    set_timing_steps(stream, HELD_PHASE_STEP)
    bench, registers = await start(dut, stream, seed)

    # first gap: its ticks, then the samples run on to the second pause
    pause = stream.pause_sample(first)
    bench.hold_at = pause
    await bench.wait_position(pause, 40 * (pause - bench.position) + 100_000, "first pause")
    await bench.wait_cycles(64)
    first.burst = stream.burst(first)
    await bench.tick_burst(first.burst)
    bench.hold_at = stream.pause_sample(second)
    bench.resume.set()

    errors = await pass_gap(dut, bench, registers, stream, second)
    errors += lock_errors(second, TARGET_SYMBOLS, "second return")
    checks = stream_checks(stream)
    checks.pop(second.frame, None)
    delivered, stream_errors = await finish(dut, bench, registers, stream, checks)
    errors += stream_errors + first_burst_errors(stream, delivered, second, stream.tail_index, first=first.frame + 1)
    report(dut, errors)


# GAP BETWEEN PHASE_GAP AND GAP
@cocotb.test()
async def gap_between_phase_gap_and_gap(dut):
    """100 Msym/s QPSK at 12 dB with a 50 ppm symbol clock: a 60 us blockage, past PHASE_GAP (20 ticks)
    and within GAP (100 ticks), resumes in the tracking gear but restarts the timing window, because
    the held phase is not trusted. The timing phase moves by half a symbol over the gap. Both locks
    come within 256 symbols of the return with no search, and the first whole burst after it
    decodes with no erasure."""
    seed = SEED + 76
    gap = Gap(60e-6)
    stream = build_stream(seed, QPSK, [gap], esn0_db=12.0, learn_symbols=1200, after_symbols=1600,
                          phase_gap_ticks=PHASE_GAP_RESET)
    set_timing_steps(stream, HELD_PHASE_STEP)
    bench, registers = await start(dut, stream, seed)
    errors = await pass_gap(dut, bench, registers, stream, gap)
    errors += lock_errors(gap, TARGET_SYMBOLS)
    for path in blocked_paths():
        warm, cold, fails = gap.path_counters[path]
        if cold:
            errors.append(f"path {path}: {cold} cold acquisitions over a gap within GAP")
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors + first_burst_errors(stream, delivered, gap, stream.tail_index)
    report(dut, errors)


# TWO LONG GAPS CLOSE TOGETHER
LONG_GAP_STORE = 15 | 1 << 4 | 15 << 8  # U = 15, one update per 32,768 ticks


@cocotb.test()
async def two_long_gaps(dut):
    """QPSK at 8.5 dB, 1 Msym/s ticks, samples 100 cycles apart around each return: two 1.5 s
    blockages 20 ms apart. STORE is set to one update per 32,768 ticks in the first gap, so that no
    trusted update lands between the two, as when the wait for trust outlasts the traffic between
    two tunnels. The entry is then more than 3 s old at the second return, past the STALE reset
    value, while its prediction is still well inside the window. Both returns are one warm
    acquisition with both locks within 256 symbols."""
    seed = SEED + 77
    spacing = 20_000
    gaps = [Gap(1.5, expect_warm=True), Gap(1.5, expect_warm=True)]
    for gap in gaps:
        gap.skew = LAYOUT.skew
    stream = reacq_bench.build_stream(seed, QPSK, 0.20, gaps, warm_up_symbols=WARM_UP, learn_symbols=1600,
                                      after_symbols=[spacing + 2000, 1600], rate_msym=1, paths=LAYOUT.paths)
    first, second = gaps
    second.block_symbol = first.return_symbol + spacing
    second.pause_symbol = second.block_symbol + 128
    second.return_symbol = second.pause_symbol + 8
    stream.count = stream.timebase(0).sample_count(len(stream.symbols))
    bench, registers = await start(dut, stream, seed, sparse_cycles=SPARSE_CYCLES[1])

    async def slow_store(registers):
        assert await registers.write(STORE, LONG_GAP_STORE) == 0

    errors = await pass_gap(dut, bench, registers, stream, first, before_return=slow_store)
    stamp_after_first = [(await read_entry(registers, path))[2] for path in blocked_paths()]
    errors += await pass_gap(dut, bench, registers, stream, second)
    for path in blocked_paths():
        stamp = second.stored[path][2]
        dut._log.info("path %d: entry stamp %d after the first return, %d in the second gap, tick count at the "
                      "pause %s", path, stamp_after_first[path], stamp, bench.ticks)
        if stamp != first.stored[path][2]:
            errors.append(f"path {path}: the entry was written between the gaps (stamp {first.stored[path][2]} then "
                          f"{stamp}), so the case does not test the age rule")
    for gap in gaps:
        errors += lock_errors(gap, TARGET_SYMBOLS)
    report(dut, errors)


# FALSE LOCK INSIDE THE WINDOW
@cocotb.test()
async def false_lock_inside_window(dut):
    """8PSK at Es/N0 14 dB and 100 Msym/s, the prediction 0.75 of the window half-width from the
    carrier, where the seed's rate can alias: the carrier lock is never high for a lock window of
    32 symbols while the loop is more than Rs/1024 from the carrier, the path takes the line or
    falls back cold and locks within a warm and two cold searches of 16 frames, and no burst is
    passed with wrong data unflagged."""
    seed = SEED + 78
    gap = Gap(0.01)
    stream = build_stream(seed, PSK8, [gap], esn0_db=14.0, learn_symbols=1200, after_symbols=8000)
    bench, registers = await start(dut, stream, seed, short_search=False)
    monitors = start_monitors(bench, stream, gap, 1 / 1024, carrier_only=True, symbols=3 * COLD_TARGET_SYMBOLS)
    errors = await pass_gap(dut, bench, registers, stream, gap, limit_symbols=3 * COLD_TARGET_SYMBOLS,
                            before_return=predict(stream, gap, round(0.75 * WINDOW_FCW), {PSK8}))
    await stop_monitors(monitors)
    for monitor in monitors.values():
        monitor.log(dut, "false_lock_inside_window")
    errors += off_carrier_errors(monitors, "carrier lock", longest_symbols=32)
    errors += lock_errors(gap, 2 * COLD_TARGET_SYMBOLS + 1024)
    errors += await settle_after_lock(dut, bench, registers, stream, gap, latest_lock(gap))
    report(dut, errors)


# DIVERSITY BUILD
# path 1 blocked SKEW_SYMBOLS after path 0, both paths through every gap
TESTS = ["cold_after_warm_fail", "cold_after_warm_fail_one_frame", "warm_return_qpsk_on_8psk_entry",
         "warm_return_8psk_on_mixed_entry", "return_8psk_mod8_line", "qpsk_return_after_8psk_header",
         "psk8_return_after_8psk_header", "blockage_inside_relock", "gap_between_phase_gap_and_gap",
         "two_long_gaps", "false_lock_inside_window"]


for _name in TESTS:
    add_variant(globals(), _name, Layout(2, SKEW_SYMBOLS), "staggered",
                f"path 1 blocked {SKEW_SYMBOLS} symbols after path 0")
