import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import reacq_bench
from reacq_bench import (FCW_PER_RS, QPSK, SEARCH, SEARCH_WARM, TARGET_SYMBOLS, Gap, burst_position, finish,
                         first_burst_errors, load_stream, open_run, pass_gap, payload_start, store_address,
                         stream_checks)

SEED = cocotb.RANDOM_SEED
PATH_SLIPS = 0x12C
DRIFT_STORE = (4, 1, 3)  # STORE 0x314
CORNER_STORE = (2, 1, 15)  # anchored at the first write, no drift noise
WATCH_SYMBOLS = 1200
# The loop must be this close to the carrier when the first unique word after the return arrives.
# The slipped bursts of these cases had their loop 5.7e-4 Rs off or more, the clean ones 5e-5 Rs.
UW_ERROR_RS = 2.5e-4
# Largest total error when the carrier loop takes its tracking gear, QPSK. The tracking gear holds a
# phase error of a quarter of 2*pi/M from about 2.3e-3 Rs on, and the cases that lost bursts took it
# 7.5e-4 Rs off or more.
GEAR_ERROR_RS = 5e-4
# The error at a gear change is read once the FCW has held this many cycles. A warm result moves the
# FCW up to 93 cycles before the loop takes the compensating step, and the sum read in between is off
# by the step.
FCW_SETTLE_CYCLES = 100


# LOOP MONITOR
class GearMonitor:
    """Per cycle from the return: both locks, and the total frequency (FCW plus integrator) less the
    carrier, which moves by the stream's drift after the return. On the build with gear_trace.vlt it
    also logs every carrier lock window and the gear the loop runs in."""

    def __init__(self, bench, stream, back, symbols=WATCH_SYMBOLS):
        self.bench = bench
        self.back = back
        self.end = back + 4 * symbols
        self.carrier = stream.channel_fcw(back)
        self.drift_per_sample = stream.drift_fcw / stream.tick_samples
        offsets = {name: shift for name, shift, _, _ in bench.status_layout.offsets()}
        self.fcw_shift = offsets["fcw"]
        self.integrator_shift = offsets["integrator"]
        self.windows = []  # (symbol, window mean of cos(M e), lock after it, total error Rs, gear)
        self.settle_windows = []  # (symbol, window sum of M e in 16-bit phase units, total error Rs, gear)
        self.gears = []  # [symbol, requested, taken, total error Rs once the FCW has held FCW_SETTLE_CYCLES]
        self.locks = []  # (symbol, timing, carrier, total error Rs)
        self.errors_at = {}  # sample -> total error Rs
        # the shared top build makes none of these public
        try:
            carrier_rec = bench.path(0).u_carrier_rec
            self.lock = carrier_rec.u_seed.u_lock
            self.requested = carrier_rec.acq_crec_gear_i
            self.lock.window_done.value
            self.requested.value
        except AttributeError:
            self.lock = self.requested = None
        try:
            self.taken = None if self.lock is None else carrier_rec.track_gear_q
            self.taken.value
        except AttributeError:
            self.taken = None
        try:
            self.settle_done = None if self.lock is None else carrier_rec.settle_window_done
            self.settle_sum = None if self.lock is None else carrier_rec.settle_sum_next
            self.settle_done.value
        except AttributeError:
            self.settle_done = self.settle_sum = None

    def total_error(self, word):
        fcw = (word >> self.fcw_shift) & 0xFFFFFFFF
        integrator = (word >> self.integrator_shift) & 0xFFFFFFFF
        total = (fcw + integrator) & 0xFFFFFFFF
        total -= (1 << 32) if total >> 31 else 0
        carrier = self.carrier + self.drift_per_sample * (self.bench.position - self.back)
        return (total - carrier) / FCW_PER_RS

    def gear(self):
        if self.requested is None:
            return None
        requested = int(self.requested.value)
        return requested, requested if self.taken is None else requested & int(self.taken.value)

    async def run(self, marks=()):
        bench = self.bench
        status = bench.status_handles[0]
        marks = sorted(marks)
        while bench.position < self.back:
            await bench.wait_cycles(8)
        last_locks = None
        last_gear = None
        last_fcw = None
        fcw_held = 0
        while bench.position < self.end:
            await RisingEdge(bench.dut.clk_i)
            await ReadOnly()
            word = int(status.value)
            symbol = (bench.position - self.back) / 4
            _, timing, carrier = bench.status_fields(0)
            error = self.total_error(word)
            while marks and bench.position >= marks[0]:
                self.errors_at[marks.pop(0)] = error
            if (timing, carrier) != last_locks:
                self.locks.append((symbol, timing, carrier, error))
                last_locks = (timing, carrier)
            fcw = (word >> self.fcw_shift) & 0xFFFFFFFF
            fcw_held = fcw_held + 1 if fcw == last_fcw else 0
            last_fcw = fcw
            gear = self.gear()
            if gear is not None and gear != last_gear:
                self.gears.append([symbol, *gear, None])
                last_gear = gear
            if self.gears and self.gears[-1][3] is None and fcw_held >= FCW_SETTLE_CYCLES:
                self.gears[-1][3] = error
            if self.lock is not None and int(self.lock.window_done.value):
                value = int(self.lock.sum_next.value)
                width = len(self.lock.sum_next)
                value -= (1 << width) if value >> (width - 1) else 0
                self.windows.append((symbol, value / 32 / 32768, int(self.lock.lock_q.value), error,
                                     None if gear is None else gear[1]))
            if self.settle_done is not None and int(self.settle_done.value):
                value = int(self.settle_sum.value)
                width = len(self.settle_sum)
                value -= (1 << width) if value >> (width - 1) else 0
                self.settle_windows.append((symbol, value, error, None if gear is None else gear[1]))

    def carrier_gear_error(self):
        """The first (symbol, asked, taken, total error) with the tracking gear taken after the carrier
        lock has been seen low, None without the trace build or without such a gear."""
        dropped = next((symbol for symbol, _, carrier, _ in self.locks if not carrier), None)
        if dropped is None:
            return None
        taken = [g for g in self.gears if g[2] and g[0] >= dropped and g[3] is not None]
        return taken[0] if taken else None

    def log(self, dut, windows=12):
        for symbol, timing, carrier, error in self.locks:
            dut._log.info("  %7.2f symbols: timing lock %d, carrier lock %d, total less the carrier %+.2e Rs", symbol,
                          timing, carrier, error)
        for symbol, requested, taken, error in self.gears:
            dut._log.info("  %7.2f symbols: carrier gear asked %d, taken %d, total less the carrier %s Rs", symbol,
                          requested, taken, "unread" if error is None else f"{error:+.2e}")
        for symbol, mean, lock, error, gear in self.windows[:windows]:
            dut._log.info("  %7.2f symbols: lock window mean %.3f, lock %d, gear %s, total less the carrier %+.2e Rs",
                          symbol, mean, lock, gear, error)
        for symbol, value, error, gear in self.settle_windows[:windows]:
            dut._log.info("  %7.2f symbols: settle window sum of M e %+d, gear %s, total less the carrier %+.2e Rs",
                          symbol, value, gear, error)


# RUN
def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def uw_after(stream, gap):
    """Sample of the first unique word after the return."""
    schedule = stream.schedule
    return stream.sample(schedule.burst_start[burst_position(schedule, gap.frame + 1)])


async def gear_return(dut, stream, gap, seed, store, search=SEARCH_WARM, before_return=None):
    """One return through the reacquisition bench with the loop monitor: both locks within 256
    symbols, the loop within UW_ERROR_RS of the carrier at the next unique word, no slip counted, and
    the first whole burst after the return decoded with no erasure."""
    bench, registers = await open_run(dut, seed, 0.20, store=store, stream=stream)
    load_stream(bench, stream)
    learn = stream.sample(payload_start(stream.schedule, stream.first_checked))
    await bench.wait_position(learn, 4 * learn + 100_000, "end of the warm-up")
    assert await registers.write(SEARCH, search) == 0
    back = stream.sample(gap.return_symbol)
    uw = uw_after(stream, gap)
    monitor = GearMonitor(bench, stream, back, symbols=max(WATCH_SYMBOLS, (uw - back) // 4 + 64))
    watch = cocotb.start_soon(monitor.run(marks=[uw]))
    slips_before, _ = await registers.read(PATH_SLIPS)
    errors = await pass_gap(dut, bench, registers, stream, gap, before_return=before_return)
    await watch
    slips_after, _ = await registers.read(PATH_SLIPS)
    dut._log.info("return at symbol %d, next UW %.0f symbols after it; warm %s, cold %s, warm fails %s",
                  gap.return_symbol, (uw - back) / 4, gap.warm, gap.cold, gap.warm_fails)
    monitor.log(dut)
    lock = gap.lock_symbols.get(0)
    if lock is None or lock > TARGET_SYMBOLS:
        errors.append(f"both locks {lock} symbols after the return, target {TARGET_SYMBOLS}")
    if monitor.lock is not None:
        taken = monitor.carrier_gear_error()
        if taken is None:
            errors.append("the carrier loop took no tracking gear after the return")
        else:
            dut._log.info("carrier tracking gear taken %.2f symbols after the return, %+.2e Rs off the carrier",
                          taken[0], taken[3])
            if abs(taken[3]) > GEAR_ERROR_RS:
                errors.append(f"carrier tracking gear taken {taken[0]:.2f} symbols after the return with the loop "
                              f"{taken[3]:+.2e} Rs off the carrier, limit {GEAR_ERROR_RS:.1e}")
    error = monitor.errors_at.get(uw)
    if error is None or abs(error) > UW_ERROR_RS:
        errors.append(f"total frequency {error} Rs off the carrier at the first UW after the return, limit "
                      f"{UW_ERROR_RS:.1e}")
    if slips_after != slips_before:
        errors.append(f"PATH_SLIPS went from {slips_before} to {slips_after} over the return")
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    following = stream.tail_index
    errors += stream_errors + first_burst_errors(stream, delivered, gap, following)
    report(dut, errors)


def predict(stream, gap, error_fcw, orders=(QPSK,)):
    """Entry written at the end of the gap: the channel's carrier at the return plus error_fcw, the
    channel's drift, and the orders. The write stamps the entry, so the error bound is the fresh
    one and the warm seed keeps the loop at the prediction."""

    async def write(registers):
        back = stream.sample(gap.return_symbol)
        fcw = round(stream.channel_fcw(back)) + error_fcw
        info = 1
        for order in orders:
            info |= 1 << (1 + order)
        assert await registers.write(store_address(0, 0, 0), fcw & 0xFFFFFFFF) == 0
        assert await registers.write(store_address(0, 0, 1), round(stream.drift_fcw * 2**16) & 0xFFFFFFFF) == 0
        assert await registers.write(store_address(0, 0, 3), info) == 0
    return write


# CASES
@cocotb.test()
async def warm_return_drifting_qpsk(dut):
    """QPSK at Es/N0 20 dB, carrier -0.03 Rs drifting +1,200 FCW per tick, a tick every 20 samples,
    STORE 0x314, and a blockage that takes 30 dB off the signal and leaves the noise, 10 ms of ticks
    in all: the return is warm and the loop is on the carrier at the next UW."""
    seed = SEED + 301
    gap = Gap(0.010296, expect_warm=True)
    stream = reacq_bench.build_stream(seed, QPSK, 0.20, [gap], esn0_db=20.0, rate_msym=5, drift_fcw=1200.0,
                                      frequency=-0.03, learn_symbols=1200, after_symbols=1600)
    await gear_return(dut, stream, gap, seed, DRIFT_STORE)


@cocotb.test()
async def warm_return_dead_gap_qpsk(dut):
    """QPSK at Es/N0 8.5 dB, carrier +0.0515 Rs, 16 ppm, eight-frame searches, STORE 0x314, and a dead
    input of 589 ticks: the return is warm and the loop is on the carrier at the next UW."""
    seed = SEED + 302
    gap = Gap(589e-6, expect_warm=True)
    stream = reacq_bench.build_stream(seed, QPSK, 0.20, [gap], esn0_db=8.5, rate_msym=5, drift_fcw=0.0,
                                      frequency=0.0515, learn_symbols=1200, after_symbols=1600,
                                      noise_blockage=False)
    stream.channel_args["clock_ppm"] = 16.0
    stream.count = stream.timebase(0).sample_count(len(stream.symbols))
    await gear_return(dut, stream, gap, seed, DRIFT_STORE, search=0x0200_0008)


async def prediction_off(dut, seed, error_rs, esn0_db=20.0):
    gap = Gap(0.01, expect_warm=True)
    stream = reacq_bench.build_stream(seed, QPSK, 0.20, [gap], esn0_db=esn0_db, rate_msym=5, drift_fcw=0.0,
                                      frequency=-0.03, learn_symbols=1200, after_symbols=1600, noise_blockage=False,
                                      phase_gap_ticks=None)
    await gear_return(dut, stream, gap, seed, CORNER_STORE,
                      before_return=predict(stream, gap, round(error_rs * FCW_PER_RS)))


@cocotb.test()
async def warm_return_prediction_high(dut):
    """QPSK at Es/N0 20 dB with the prediction written 2.4e-3 Rs above the carrier, inside the warm
    window: the warm seed keeps the loop at the prediction, the acquisition gear pulls it in, and the
    loop is on the carrier at the next UW with no slip."""
    await prediction_off(dut, SEED + 303, 2.4e-3)


@cocotb.test()
async def warm_return_prediction_low(dut):
    """As warm_return_prediction_high with the prediction 1.6e-3 Rs below the carrier."""
    await prediction_off(dut, SEED + 304, -1.6e-3)


# PULL-IN
def pull_in_case(seed):
    async def test(dut):
        await prediction_off(dut, SEED + 400 + seed, 1.9e-3, esn0_db=8.5)
    test.__name__ = test.__qualname__ = f"warm_return_pull_in_s{seed}"
    test.__doc__ = ("QPSK at Es/N0 8.5 dB with the prediction written 1.9e-3 Rs above the carrier: the loop starts "
                    "there and pulls in through the acquisition gear, and the tracking gear waits until it has "
                    "settled, so the loop is on the carrier at the next UW with no slip.")
    return cocotb.test()(test)


for _seed in range(12):
    globals()[f"warm_return_pull_in_s{_seed}"] = pull_in_case(_seed)
