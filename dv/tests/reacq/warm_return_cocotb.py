import json
import os

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

import reacq_bench
from reacq_bench import (ACQ_WARM, FCW_PER_RS, PATH_FCW, PATH_STATE, PSK8, SEARCH, SEARCH_WARM, TARGET_SYMBOLS,
                         WINDOW_FCW, Gap, acquisition_counters, finish, first_burst_errors, load_stream, open_run,
                         pass_gap, payload_start, signed32, store_address, stream_checks)

RESULTS = reacq_bench.ROOT_RESULTS.parent / "warm_return_results"
PATH_INTEGRATOR = 0x108
PATH_SLIPS = 0x12C
ESN0_DB = 14.0
ROLLOFF = 0.20
RETURNS = 4
GAP_SECONDS = 0.01  # past PHASE_GAP_TICKS, so the timing window restarts with no prior
AFTER_SYMBOLS = 1700  # the first whole burst after the return and the UW that gives its verdict
PREDICTION_ERROR_RS = 1e-3  # largest stored prediction error, an eighth of the window
BIN_FCW = 1 << 21  # one bin of the eighth-power spectrum
TRACE_PERIOD = 128  # samples between frequency readings after a return
TRACE_SYMBOLS = 1600
# the alpha gain of 1/2 anchors the frequency at the first write, and beta 15 keeps the noise of
# short intervals out of the drift
STORE_FIELDS = (2, 1, 15)
SEEDS = range(1, 25)
TRACE = os.environ.get("WARM_RETURN_TRACE", "0") == "1"


# STORED PREDICTION
def entry_writer(stream, gap, path, error_fcw):
    """Write the entry at the end of the gap so that the prediction is the channel's carrier at the
    return plus error_fcw. The write stamps the entry, so the age at the return is under a tick."""

    async def write(registers):
        return_sample = stream.sample(gap.return_symbol, path)
        fcw = round(stream.channel_fcw(return_sample, path)) + error_fcw
        drift = round(stream.drift_fcw * 2**16)
        assert await registers.write(store_address(path, 0, 0), fcw & 0xFFFFFFFF) == 0
        assert await registers.write(store_address(path, 0, 1), drift & 0xFFFFFFFF) == 0
        assert await registers.write(store_address(path, 0, 3), 1 | 1 << (1 + PSK8)) == 0
    return write


# SEARCH RESULTS
async def search_watch(bench, results, path=0):
    """(sample, found, offset, state) of every search done."""
    handle = bench.path(path)
    while True:
        await RisingEdge(handle.search_acq_done)
        state = bench.status_layout.unpack(int(handle.path_stat_status_o.value))["state"]
        results.append((bench.position, int(handle.search_acq_found.value),
                        signed32(int(handle.search_acq_offset.value)), state))


# INTERNAL TRACE
# Only the build with warm_return_trace.vlt makes these signals public.
async def search_bins(bench, return_sample, path=0):
    """Accumulated bins of the last frame, then the peak, mean and ratio of the first search done
    after the return."""
    accumulator = bench.path(path).u_freq_search.u_accumulator
    interp = accumulator.u_interp
    while bench.position < return_sample:
        await bench.wait_cycles(16)
    bins = {}
    while True:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        if int(accumulator.bin_valid_q.value) >> 3 & 1 and int(accumulator.last_s4_q.value):
            bins[signed8(int(accumulator.bin_s4_q.value))] = int(accumulator.total_q.value)
        if int(bench.path(path).search_acq_done.value):
            break
    return dict(bins=bins, peak=int(interp.peak_q.value), peak_bin=signed8(int(interp.bin_q.value)),
                mean=int(interp.mean_q.value), ratio=int(interp.ratio_q.value) / 256)


def signed8(value):
    return value - 256 if value & 0x80 else value


async def loop_trace(bench, return_sample, path=0, symbols=TRACE_SYMBOLS):
    """Per symbol of the carrier loop (sample, wrapped phase error, integrator), with the seeds
    (rate, correction) and the timing estimates (estimate, tracked phase, lock) among them."""
    carrier = bench.path(path).u_carrier_rec
    tracker = bench.path(path).u_timing_est.u_tracker
    while bench.position < return_sample:
        await bench.wait_cycles(16)
    trace = []
    while bench.position < return_sample + 4 * symbols:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        if int(carrier.u_seed.seed_apply_o.value):
            trace.append((bench.position, "seed", signed32(int(carrier.u_seed.rate_o.value)),
                          signed32(int(carrier.u_seed.correction_o.value))))
        if int(tracker.estimate_valid_i.value):
            trace.append((bench.position, "timing", int(tracker.estimate_i.value), int(tracker.phase_o.value),
                          int(tracker.lock_o.value)))
        if int(carrier.loop_symbol.value):
            error = int(carrier.loop_error.value)
            width = len(carrier.loop_error)
            error = error - (1 << width) if error >> (width - 1) else error
            trace.append((bench.position, error, signed32(int(carrier.integrator_q.value))))
    return trace


async def frequency_trace(bench, registers, stream, start_sample, path=0):
    """Total frequency (FCW plus integrator) less the channel's carrier, with the path state, every
    TRACE_PERIOD samples from the return."""
    trace = []
    end = start_sample + 4 * TRACE_SYMBOLS
    while bench.position < start_sample:
        await bench.wait_cycles(16)
    while bench.position < end:
        position = bench.position
        state, _ = await registers.read(PATH_STATE + 0x40 * path)
        fcw = signed32((await registers.read(PATH_FCW + 0x40 * path))[0])
        integrator = signed32((await registers.read(PATH_INTEGRATOR + 0x40 * path))[0])
        error = signed32(round(fcw + integrator - stream.channel_fcw(position, path)))
        trace.append(((position - start_sample) / 4, state, fcw, integrator, error / FCW_PER_RS))
        while bench.position < position + TRACE_PERIOD:
            await bench.wait_cycles(16)
    return trace


async def close_return(registers, gap, record):
    """Acquisitions and slips from the pause of a gap to the end of its trace, TRACE_SYMBOLS after
    the return."""
    now = await acquisition_counters(registers)
    record["counters"] = [(a - b) & 0xFFFFFFFF for a, b in zip(now, gap.counters[0])]
    slips, _ = await registers.read(PATH_SLIPS)
    record["slips"] = (slips - record.pop("slips_before")) & 0xFFFFFFFF


def classify(search, residual_fcw):
    """right: found within one bin of the line, wrong: another bin, none: nothing above the
    threshold, missing: no warm search result."""
    if search is None:
        return "missing"
    _, found, offset, _ = search
    if not found:
        return "none"
    return "right" if abs(offset - residual_fcw) <= BIN_FCW else "wrong"


# RUN
async def warm_returns(dut, seed):
    """RETURNS returns into 8PSK at Es/N0 14 dB, 100 Msym/s, each after a 10 ms gap with the stored
    prediction inside the warm window: every warm search must find the line, both locks must come
    within 256 symbols, and the first whole burst after each return must decode with no erasure and
    no slip."""
    gaps = [Gap(GAP_SECONDS) for _ in range(RETURNS)]
    stream = reacq_bench.build_stream(seed, PSK8, ROLLOFF, gaps, esn0_db=ESN0_DB, warm_up_symbols=2600,
                                      learn_symbols=1200, after_symbols=AFTER_SYMBOLS, rate_msym=100)
    rng = np.random.default_rng([seed, 8])
    errors_fcw = [round(float(rng.uniform(-1, 1)) * PREDICTION_ERROR_RS * FCW_PER_RS) for _ in gaps]
    bench, registers = await open_run(dut, seed, ROLLOFF, store=STORE_FIELDS, stream=stream)
    search_config = int(os.environ.get("WARM_RETURN_SEARCH", str(SEARCH_WARM)), 0)
    load_stream(bench, stream)
    learn = stream.sample(payload_start(stream.schedule, stream.first_checked))
    await bench.wait_position(learn, 4 * learn + 100_000, "end of the warm-up")
    assert await registers.write(SEARCH, search_config) == 0
    searches = []
    cocotb.start_soon(search_watch(bench, searches))
    errors = []
    records = []
    for index, (gap, error_fcw) in enumerate(zip(gaps, errors_fcw)):
        if index:
            await close_return(registers, gaps[index - 1], records[-1])
        slips_before, _ = await registers.read(PATH_SLIPS)
        return_sample = stream.sample(gap.return_symbol)
        tracer = cocotb.start_soon(frequency_trace(bench, registers, stream, return_sample))
        first_search = len(searches)
        if TRACE:
            bins_task = cocotb.start_soon(search_bins(bench, return_sample))
            loop_task = cocotb.start_soon(loop_trace(bench, return_sample))
        errors += await pass_gap(dut, bench, registers, stream, gap,
                                 before_return=entry_writer(stream, gap, 0, error_fcw))
        trace = await tracer
        warm = [s for s in searches[first_search:] if s[0] >= return_sample and s[3] == ACQ_WARM]
        search = warm[0] if warm else None
        residual = -error_fcw
        verdict = classify(search, residual)
        records.append(dict(return_sample=return_sample, return_symbol=gap.return_symbol,
                            prediction_error_rs=error_fcw / FCW_PER_RS,
                            timing_step=gap.timing_steps.get(0), lock=gap.lock_symbols.get(0), search=verdict,
                            search_symbols=None if search is None else (search[0] - return_sample) / 4,
                            search_offset_bins=None if search is None else search[2] / BIN_FCW,
                            residual_bins=residual / BIN_FCW,
                            slips_before=slips_before, trace=trace,
                            searches=[[(s[0] - return_sample) / 4, s[1], s[2] / BIN_FCW, s[3]]
                                      for s in searches[first_search:]]))
        if TRACE:
            records[-1]["search_trace"] = await bins_task
            records[-1]["loop_trace"] = await loop_task
        dut._log.info("return at symbol %d: prediction error %+.2e Rs, timing step %.3f, warm search %s "
                      "(%s symbols, offset %s bins, line at %+.2f bins), both locks after %s symbols",
                      gap.return_symbol, error_fcw / FCW_PER_RS, gap.timing_steps.get(0, 0.0), verdict,
                      records[-1]["search_symbols"], records[-1]["search_offset_bins"], residual / BIN_FCW,
                      gap.lock_symbols.get(0))
        for symbols, state, fcw, integrator, frequency_error in trace[::4]:
            dut._log.info("  %6.0f symbols: state %#05x FCW %d integrator %d, total less the carrier %+.2e Rs",
                          symbols, state, fcw, integrator, frequency_error)
    await close_return(registers, gaps[-1], records[-1])
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors
    for index, (gap, record) in enumerate(zip(gaps, records)):
        following = gaps[index + 1].frame if index + 1 < len(gaps) else stream.tail_index
        errors += first_burst_errors(stream, delivered, gap, following, stray_allowed=True)
        record["first_clean"] = gap.first_clean
        warm, cold, fails = record["counters"]
        if record["search"] != "right":
            errors.append(f"return at symbol {gap.return_symbol}: warm search {record['search']}, line at "
                          f"{record['residual_bins']:+.2f} bins, offset {record['search_offset_bins']} bins")
        if warm != 1 or cold or fails:
            errors.append(f"return at symbol {gap.return_symbol}: {warm} warm, {cold} cold acquisitions and {fails} "
                          "failed warm searches, expected one warm")
        lock = record["lock"]
        if lock is None or lock > TARGET_SYMBOLS:
            errors.append(f"return at symbol {gap.return_symbol}: both locks after {lock} symbols, target "
                          f"{TARGET_SYMBOLS}")
        if record["slips"]:
            errors.append(f"return at symbol {gap.return_symbol}: {record['slips']} slips counted before the next gap")
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / f"warm_return_8psk_s{seed}.json").write_text(json.dumps(dict(
        seed=seed, search_config=search_config, window_fcw=WINDOW_FCW, returns=records, errors=errors[:20]),
        indent=1))
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def _register(seed):
    async def test(dut):
        await warm_returns(dut, seed)
    test.__name__ = test.__qualname__ = f"warm_return_8psk_s{seed}"
    test.__doc__ = f"seed {seed}: {RETURNS} warm returns into 8PSK at Es/N0 14 dB"
    globals()[test.__name__] = cocotb.test()(test)


for _seed in SEEDS:
    _register(_seed)
