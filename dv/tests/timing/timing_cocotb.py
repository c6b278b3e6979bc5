"""cocotb tests of bgl_timing_est and bgl_interpolator on matched-filtered QPSK."""

from dataclasses import dataclass, field
import cocotb
import numpy as np
from scipy.stats import norm, poisson
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import timing_model as tm
from model.bglmodel.channel import Channel
from model.bglmodel.receiver import MAGNITUDE_ROLLOFFS, matched_filter, timing_envelope

SPS = 4
MF_RMS = 4096  # matched-filter output level driven into the bench
MF_HALF_SPAN = 32  # samples, 65-tap matched filter
RAIL_LATENCY = 12  # cycles from the strobe sample to the symbol valid
SEGMENTS = 8
FARROW_TOLERANCE = 3.0  # LSB against the floating-point cubic
ACQUISITION_LIMIT = 256  # symbols from start or return to timing lock
COLD_LIMIT = 2048  # symbols from start to timing lock, cold acquisition at Es/N0 of 6 dB and more
# Relock with no held phase. The whole block takes its first estimate after a return 69 symbols later
# than this bench (blockage exit, prediction and the tagged matched-filter taps), which leaves 187 of
# the 256, the fourth estimate at L = 256.
NO_PRIOR_LIMIT = 187
ROLLOFF_CODES = {0.05: 0, 0.10: 1, 0.20: 2, 0.35: 3}
SETTLE = 64  # symbols after lock before symbols are scored
EVM_MARGIN_DB = 0.5  # against the genie receiver on the same samples
LOSS_DB = 0.5  # implementation loss allowed by the specification
PHASE_SCALE = 1 << 16
CLOCKS = []  # one clock per simulation, however many runs a test makes


@dataclass
class Scenario:
    rolloff: float
    esn0_db: float
    symbols: int
    block_log2: int = 2
    ppm: float = 50.0
    timing: float = 0.3  # transmitter time of sample 0, in symbols
    valid_probability: float = 1.0
    seed: int = 1
    gains: tm.Gains = field(default_factory=tm.Gains)
    gap: tuple | None = None  # (first symbol, symbols) blocked, dead input
    start_restart: bool = True  # restart the window with the first sample
    order: int = 4  # 2, 4 or 8 phase states
    shift: int = 0  # samples of the gap the receiver never sees, so its timing moves by them
    prior: bool = True  # a restart after the first may weight the held phase (gap within the limit)
    rate_clamp_ppm: int = 64
    rate_span_log2: int = 1  # cold slope over 512 << value symbols
    load_rate: float | None = None  # rate loaded at a return, samples per symbol (a stored carrier's)
    squared: bool = False  # TIMING.squared, the squared envelope at every roll-off


def make_samples(scenario):
    """Transmitted QPSK labels and 16-bit matched-filter samples."""
    rng = np.random.default_rng(scenario.seed)
    labels = rng.integers(0, scenario.order, scenario.symbols)
    symbols = np.exp(2j * np.pi / scenario.order * labels)
    channel = Channel(rolloff=scenario.rolloff, esn0_db=scenario.esn0_db, clock_ppm=scenario.ppm,
                      timing=scenario.timing, level=1.0, seed=scenario.seed + 1000)
    blocked = None
    count = channel.sample_count(scenario.symbols - 20)
    if scenario.gap is not None:
        first = int(channel.sample_of_symbol(scenario.gap[0]))
        length = int(scenario.gap[1] * SPS)
        channel.add_blockage(first, length)
        # the matched filter widens the tag by its half-span
        blocked = np.zeros(count, bool)
        blocked[max(first - MF_HALF_SPAN, 0):first + length + MF_HALF_SPAN] = True
    x = channel.run(symbols, count)
    y = matched_filter(x, scenario.rolloff)
    y = y / np.sqrt(np.mean(np.abs(y) ** 2)) * MF_RMS
    re = np.clip(np.round(y.real), -32768, 32767).astype(int)
    im = np.clip(np.round(y.imag), -32768, 32767).astype(int)
    if blocked is None:
        blocked = np.zeros(count, bool)
    if scenario.shift:
        # samples cut from the middle of the gap never reach the receiver
        cut = first + length // 2
        keep = np.r_[0:cut, cut + scenario.shift:count]
        channel = ShiftedChannel(channel, cut, scenario.shift)
        re, im, blocked = re[keep], im[keep], blocked[keep]
    return labels, channel, re, im, blocked


class ShiftedChannel:
    """Channel timing seen by a receiver that missed `shift` samples from sample `cut` on."""

    def __init__(self, channel, cut, shift):
        self.channel, self.cut, self.shift = channel, cut, shift

    def _received(self, n):
        n = np.asarray(n, dtype=float)
        return np.where(n >= self.cut, n + self.shift, n)

    def symbol_time(self, n):
        return self.channel.symbol_time(self._received(n))

    def sample_of_symbol(self, k):
        n = self.channel.sample_of_symbol(k)
        return np.where(n >= self.cut + self.shift, n - self.shift, n)


def gain_fields(dut, gains):
    for name in ("acq_kp", "acq_ki", "track_kp", "track_ki"):
        mantissa, shift = getattr(gains, name)
        getattr(dut, f"{name}_mantissa_i").value = mantissa
        getattr(dut, f"{name}_shift_i").value = shift


@dataclass
class Record:
    symbols: list = field(default_factory=list)  # (cycle, re, im, seq, blocked)
    strobes: dict = field(default_factory=dict)  # cycle -> (sample index, mu)
    lock_cycle: list = field(default_factory=list)
    lock_symbol: list = field(default_factory=list)
    restarts: list = field(default_factory=list)
    phase: list = field(default_factory=list)
    saturations: int = 0
    sample_cycles: list = field(default_factory=list)
    rate: list = field(default_factory=list)  # (sample, tracked rate in samples per symbol)


async def run_bench(dut, scenario, re, im, blocked, restart_at=(), hold=None, track_from=None, observe=None):
    """Drive samples, act as the acquisition controller, record outputs.

    The bench restarts the window at the start and at every entry of
    restart_at (sample indices), selects the acquisition gear after a
    restart and the tracking gear from timing lock on, and holds the
    estimator while `hold` is set for the sample. With track_from the gear
    is forced instead: acquisition before that sample, tracking from it.
    observe(cycle, sample) is called once per cycle at the falling edge.
    """
    rng = np.random.default_rng(scenario.seed + 7)
    if not CLOCKS:
        CLOCKS.append(cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start()))
    dut.rst_ni.value = 0
    dut.sample_valid_i.value = 0
    dut.sample_re_i.value = 0
    dut.sample_im_i.value = 0
    dut.sample_blocked_i.value = 0
    dut.block_log2_i.value = scenario.block_log2
    dut.squared_envelope_i.value = int(scenario.squared)
    dut.rolloff_i.value = ROLLOFF_CODES[scenario.rolloff]
    gain_fields(dut, scenario.gains)
    dut.restart_i.value = 0
    dut.gear_i.value = 0
    dut.hold_i.value = 0
    dut.prior_i.value = 0
    dut.measure_i.value = 0
    dut.rate_load_i.value = 0
    dut.rate_i.value = 0
    dut.rate_clamp_ppm_i.value = scenario.rate_clamp_ppm
    dut.rate_span_log2_i.value = scenario.rate_span_log2
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)

    interp = dut.u_interpolator
    record = Record()
    count = len(re)
    restart_at = set(restart_at)
    cycle_limit = int(count / scenario.valid_probability * 1.5) + 1000
    sample = 0
    cycle = 0
    gear = 0
    pending_restart = scenario.start_restart
    if not scenario.start_restart:
        record.restarts.append(0)
    armed = False  # lock seen low since the last restart
    while sample < count or cycle < record.sample_cycles[-1] + RAIL_LATENCY + 4:
        assert cycle < cycle_limit, "cycle watchdog"
        drive = sample < count and rng.random() < scenario.valid_probability
        if drive and sample in restart_at:
            pending_restart = True
            restart_at.discard(sample)
        dut.restart_i.value = int(pending_restart)
        # the first restart is a cold start, later ones are returns
        dut.measure_i.value = int(pending_restart and not record.restarts)
        dut.prior_i.value = int(pending_restart and bool(record.restarts) and scenario.prior)
        load = pending_restart and bool(record.restarts) and scenario.load_rate is not None
        dut.rate_load_i.value = int(load)
        dut.rate_i.value = round(scenario.load_rate * 2 ** 26) if load else 0
        if pending_restart:
            gear = 0
            armed = False
            record.restarts.append(sample)
        pending_restart = False
        dut.gear_i.value = gear
        dut.sample_valid_i.value = int(drive)
        if drive:
            dut.sample_re_i.value = int(re[sample])
            dut.sample_im_i.value = int(im[sample])
            dut.sample_blocked_i.value = int(blocked[sample])
            dut.hold_i.value = int(hold[sample]) if hold is not None else 0
            record.sample_cycles.append(cycle)
        # everything read at the falling edge belongs to this cycle
        await FallingEdge(dut.clk_i)
        if drive:
            if int(interp.emit.value):
                applied = int(interp.applied_q.value)
                record.strobes[cycle] = (sample, (applied % PHASE_SCALE) / PHASE_SCALE)
            sample += 1
        if int(dut.symbol_valid_o.value):
            record.symbols.append((cycle, dut.symbol_re_o.value.to_signed(), dut.symbol_im_o.value.to_signed(),
                                   int(dut.symbol_seq_o.value), int(dut.symbol_blocked_o.value)))
        lock = int(dut.timing_lock_o.value)
        armed = armed or not lock
        if lock and armed and len(record.lock_symbol) < len(record.restarts):
            record.lock_cycle.append(cycle)
            record.lock_symbol.append(sample / SPS)
        if track_from is None:
            gear = 1 if lock and armed else gear
        else:
            gear = int(sample >= track_from)
        if observe is not None:
            observe(cycle, sample)
        if int(dut.saturate_o.value):
            record.saturations += 1
        if cycle % 64 == 0:
            record.phase.append((sample, int(dut.timing_phase_o.value) / PHASE_SCALE))
            record.rate.append((sample, dut.timing_rate_o.value.to_signed() * 2.0 ** -26))
        cycle += 1
        await RisingEdge(dut.clk_i)
    dut.sample_valid_i.value = 0
    return record


def analyse(record, labels, channel, re, im, blocked, score_from):
    """Match every output symbol to its strobe and to a transmitted symbol.

    Returns per-symbol arrays for symbols whose strobe sample is at or after
    score_from.
    """
    y = re + 1j * im
    out = []
    for cycle, sre, sim, seq, sblocked in record.symbols:
        strobe_cycle = cycle - RAIL_LATENCY
        assert strobe_cycle in record.strobes, f"no strobe {RAIL_LATENCY} cycles before the symbol at {cycle}"
        sample, mu = record.strobes[strobe_cycle]
        out.append((sample, mu, complex(sre, sim), seq, sblocked))
    last_cycle = record.symbols[-1][0] if record.symbols else 0
    expected_count = sum(1 for c in record.strobes if c + RAIL_LATENCY <= last_cycle)
    assert len(out) == expected_count, f"{expected_count} strobes but {len(out)} symbols"
    samples = np.array([o[0] for o in out])
    mu = np.array([o[1] for o in out])
    values = np.array([o[2] for o in out])
    seqs = np.array([o[3] for o in out])
    sym_blocked = np.array([o[4] for o in out], bool)

    # Farrow against the floating-point cubic on the same four samples
    inside = samples >= 3
    taps = np.stack([y[samples[inside] - 3 + i] for i in range(4)])
    expected = tm.lagrange_cubic(taps, mu[inside])
    farrow_error = np.max(np.abs(np.concatenate([(values[inside] - expected).real,
                                                 (values[inside] - expected).imag])))
    # blocked tag widened over the four samples
    expected_blocked = np.array([blocked[max(s - 3, 0):s + 1].any() for s in samples])

    # transmitted symbol nearest to each strobe position
    position = samples - 2 + mu
    k = np.round(channel.symbol_time(position)).astype(int)
    timing_error = tm.wrap(position - channel.sample_of_symbol(k), SPS)
    scored = samples >= score_from
    return dict(samples=samples, mu=mu, values=values, seqs=seqs, blocked=sym_blocked,
                expected_blocked=expected_blocked, farrow_error=farrow_error, k=k,
                timing_error=timing_error, scored=scored)


def decisions(values, order=4):
    return np.round(np.angle(values) / (2 * np.pi / order)).astype(int) % order


def evm_db(values, labels, order=4):
    ideal = np.exp(2j * np.pi / order * labels)
    g = np.vdot(ideal, values) / np.vdot(ideal, ideal)
    return 10 * np.log10(np.mean(np.abs(values / g - ideal) ** 2))


def genie(re, im, channel, ks):
    """Cubic interpolation of the same samples at the transmitted instants."""
    y = re + 1j * im
    position = channel.sample_of_symbol(ks)
    base = np.floor(position).astype(int)
    taps = np.stack([y[base - 1 + i] for i in range(4)])
    return tm.lagrange_cubic(taps, position - base)


def error_limit(scenario, count):
    """Errors that theory allows at Es/N0 less the implementation loss, at the 99.9 % Poisson quantile."""
    gamma = 10 ** ((scenario.esn0_db - LOSS_DB) / 10)
    if scenario.order == 2:
        rate = norm.sf(np.sqrt(2 * gamma))
    else:
        rate = 2 * norm.sf(np.sqrt(2 * gamma) * np.sin(np.pi / scenario.order))
    return int(poisson.ppf(0.999, count * rate))


def check_common(dut, record, result, labels):
    log = dut._log
    log.info("farrow error %.2f LSB, saturation cycles %d", result["farrow_error"], record.saturations)
    assert result["farrow_error"] <= FARROW_TOLERANCE, f"Farrow off by {result['farrow_error']:.2f} LSB"
    assert record.saturations == 0, "saturation flagged"
    seqs = result["seqs"]
    assert seqs[0] == 0 and np.all(np.diff(seqs) % 65536 == 1), "sequence numbers not +1"
    assert np.array_equal(result["blocked"], result["expected_blocked"]), "blocked tag not widened over the span"


def check_symbols(dut, result, labels, score, genie_values=None, max_errors=0, order=4):
    """Contiguous transmitted indices and decisions over the scored symbols."""
    k = result["k"][score]
    values = result["values"][score]
    steps = np.diff(k)
    assert np.all(steps == 1), f"symbol lost or repeated: index steps {np.unique(steps)}"
    # from the ports alone: one fixed offset maps every output to the sequence
    offsets = k - np.arange(len(k))
    assert np.all(offsets == offsets[0])
    sent = labels[k]
    errors = int(np.sum(decisions(values, order) != sent))
    evm = evm_db(values, sent, order)
    dut._log.info("scored %d symbols: %d errors, EVM %.2f dB, timing error mean %+.4f std %.4f samples",
                  len(k), errors, evm, np.mean(result["timing_error"][score]),
                  np.std(result["timing_error"][score]))
    if genie_values is not None:
        genie_evm = evm_db(genie_values, sent, order)
        genie_errors = int(np.sum(decisions(genie_values, order) != sent))
        dut._log.info("genie: %d errors, EVM %.2f dB", genie_errors, genie_evm)
        assert evm <= genie_evm + EVM_MARGIN_DB, f"EVM {evm:.2f} dB against genie {genie_evm:.2f} dB"
        max_errors = max(max_errors, int(np.ceil(1.5 * genie_errors)) + 2)
    assert errors <= max_errors, f"{errors} symbol errors"
    return errors, evm


async def acquisition(dut, scenario, max_errors=0, limit=ACQUISITION_LIMIT, theory=False):
    labels, channel, re, im, blocked = make_samples(scenario)
    record = await run_bench(dut, scenario, re, im, blocked)
    assert record.lock_symbol, "no timing lock"
    lock_symbol = record.lock_symbol[0]
    dut._log.info("timing lock %.0f symbols after start", lock_symbol)
    assert lock_symbol <= limit, f"lock after {lock_symbol:.0f} symbols"
    result = analyse(record, labels, channel, re, im, blocked, (lock_symbol + SETTLE) * SPS)
    check_common(dut, record, result, labels)
    score = result["scored"]
    genie_values = genie(re, im, channel, result["k"][score])
    if theory:
        max_errors = error_limit(scenario, int(np.sum(score)))
    check_symbols(dut, result, labels, score, genie_values, max_errors, scenario.order)
    return record, result, channel


@cocotb.test()
async def acquire_r020(dut):
    """Roll-off 0.20, L = 256, 13 dB, +50 ppm, thinned sample valids."""
    await acquisition(dut, Scenario(rolloff=0.20, esn0_db=13.0, symbols=4000, block_log2=2, ppm=50.0,
                                    timing=0.3, valid_probability=0.7, seed=11))


@cocotb.test()
async def acquire_r035(dut):
    """Roll-off 0.35, L = 64, 13 dB, -50 ppm, one sample per cycle, no restart after reset."""
    await acquisition(dut, Scenario(rolloff=0.35, esn0_db=13.0, symbols=4000, block_log2=0, ppm=-50.0,
                                    timing=0.55, seed=12, start_restart=False))


@cocotb.test()
async def acquire_r020_low_snr(dut):
    """Roll-off 0.20, L = 512, 10 dB, +50 ppm: errors and EVM against the genie receiver."""
    await acquisition(dut, Scenario(rolloff=0.20, esn0_db=10.0, symbols=4000, block_log2=3, ppm=50.0,
                                    timing=0.8, seed=13))


async def wrap_test(dut, scenario, direction):
    """The timing phase wraps once after lock: one net skip (+1) or insert (-1)."""
    _, result, _ = await acquisition(dut, scenario)
    score = result["scored"]
    samples = result["samples"][score]
    intervals = np.diff(samples)
    skips = int(np.sum(intervals == 5))
    inserts = int(np.sum(intervals == 3))
    dut._log.info("strobe intervals after lock: %d skips, %d inserts", skips, inserts)
    assert np.all((intervals >= 3) & (intervals <= 5))
    assert skips - inserts == direction, "phase wrap not seen as one net skip or insert"


@cocotb.test()
async def strobe_skip(dut):
    """-50 ppm from a symbol instant just under four samples: a skip after lock."""
    await wrap_test(dut, Scenario(rolloff=0.35, esn0_db=13.0, symbols=3000, block_log2=1, ppm=-50.0,
                                  timing=-0.925, seed=21), +1)


@cocotb.test()
async def strobe_insert(dut):
    """+50 ppm from a symbol instant just over zero samples: an insert after lock."""
    await wrap_test(dut, Scenario(rolloff=0.20, esn0_db=13.0, symbols=3000, block_log2=2, ppm=50.0,
                                  timing=-0.075, seed=22), -1)


@cocotb.test()
async def gap_return(dut):
    """A dead-input gap with the estimator held, then a restart on return.

    Symbols keep flowing at the held rate and are tagged blocked, the window
    restarts, lock returns within the budget and no symbol is lost or
    repeated across the gap.
    """
    scenario = Scenario(rolloff=0.20, esn0_db=13.0, symbols=4000, block_log2=2, ppm=50.0, timing=0.3,
                        seed=31, gap=(1500, 600))
    labels, channel, re, im, blocked = make_samples(scenario)
    hold = blocked.copy()
    back = int(np.flatnonzero(blocked)[-1]) + 1
    record = await run_bench(dut, scenario, re, im, blocked, restart_at=(back,), hold=hold)
    assert len(record.lock_symbol) == 2, f"lock events {record.lock_symbol}"
    relock = record.lock_symbol[1] - back / SPS
    dut._log.info("first lock %.0f symbols, relock %.0f symbols after return", record.lock_symbol[0], relock)
    assert relock <= ACQUISITION_LIMIT
    result = analyse(record, labels, channel, re, im, blocked, (record.lock_symbol[0] + SETTLE) * SPS)
    check_common(dut, record, result, labels)
    assert np.any(result["blocked"]), "no blocked symbols"
    score = result["scored"] & ~result["blocked"]
    k = result["k"][result["scored"]]
    assert np.all(np.diff(k) == 1), "symbol lost or repeated across the gap"
    after = result["scored"] & ~result["blocked"] & (result["samples"] >= back + 32 * SPS)
    check_symbols(dut, result, labels, after)
    errors = int(np.sum(decisions(result["values"][score & (result["samples"] < back)])
                        != labels[result["k"][score & (result["samples"] < back)]]))
    assert errors == 0, f"{errors} errors before the gap"


async def warm_return(dut, scenario, limit=ACQUISITION_LIMIT, check=True):
    """Cold lock, a dead-input gap with the estimator held, and a restart on return.

    Symbols before the gap, from one block length after the cold lock, and
    from SETTLE symbols after the relock are scored against the genie
    receiver. Without a timing shift over the gap no symbol may be lost or
    repeated across it.
    """
    labels, channel, re, im, blocked = make_samples(scenario)
    hold = blocked.copy()
    back = int(np.flatnonzero(blocked)[-1]) + 1
    record = await run_bench(dut, scenario, re, im, blocked, restart_at=(back,), hold=hold)
    assert len(record.lock_symbol) == 2, f"lock events {record.lock_symbol}"
    cold = record.lock_symbol[0]
    relock = record.lock_symbol[1] - back / SPS
    if not check:
        result = analyse(record, labels, channel, re, im, blocked, 0)
        first_blocked = int(np.flatnonzero(blocked)[0])
        before = (result["samples"] < first_blocked) & (result["samples"] >= first_blocked - 256 * SPS)
        dut._log.info("seed %d: timing error %.3f samples over the 256 symbols before the gap, relock %.0f",
                      scenario.seed, float(np.mean(result["timing_error"][before])), relock)
        return relock
    dut._log.info("cold lock %.0f symbols, relock %.0f symbols after return", cold, relock)
    assert cold <= COLD_LIMIT, f"cold lock after {cold:.0f} symbols"
    assert relock <= limit, f"relock {relock:.0f} symbols after return"
    # the tracking gear takes about one block to pull in the error left by a cold lock
    result = analyse(record, labels, channel, re, im, blocked, (cold + (64 << scenario.block_log2)) * SPS)
    check_common(dut, record, result, labels)
    assert np.any(result["blocked"]), "no blocked symbols"
    first_blocked = int(np.flatnonzero(blocked)[0])
    if not scenario.shift:
        k = result["k"][result["scored"]]
        assert np.all(np.diff(k) == 1), "symbol lost or repeated across the gap"
    for name, part in (("before the gap", result["samples"] < first_blocked),
                       ("after the relock", result["samples"] >= record.lock_symbol[1] * SPS + SETTLE * SPS)):
        score = result["scored"] & ~result["blocked"] & part
        dut._log.info("scoring %s", name)
        check_symbols(dut, result, labels, score, genie(re, im, channel, result["k"][score]),
                      error_limit(scenario, int(np.sum(score))), scenario.order)
    return relock


WARM = dict(symbols=5000, ppm=50.0, gap=(3000, 600))


@cocotb.test()
async def acquire_r005_cold_qpsk(dut):
    """Roll-off 0.05, L = 512, QPSK at 6 dB, +50 ppm: cold lock within the cold budget."""
    await acquisition(dut, Scenario(rolloff=0.05, esn0_db=6.0, symbols=4000, block_log2=3, ppm=50.0,
                                    timing=0.6, seed=61), limit=COLD_LIMIT, theory=True)


@cocotb.test()
async def acquire_r005_cold_bpsk(dut):
    """Roll-off 0.05, L = 512, BPSK at 6 dB, -50 ppm."""
    await acquisition(dut, Scenario(rolloff=0.05, esn0_db=6.0, symbols=4000, block_log2=3, ppm=-50.0,
                                    timing=2.1, seed=62, order=2), limit=COLD_LIMIT, theory=True)


@cocotb.test()
async def acquire_r010_cold_qpsk(dut):
    """Roll-off 0.10, L = 256, QPSK at 6 dB, +50 ppm."""
    await acquisition(dut, Scenario(rolloff=0.10, esn0_db=6.0, symbols=4000, block_log2=2, ppm=50.0,
                                    timing=1.4, seed=63), limit=COLD_LIMIT, theory=True)


@cocotb.test()
async def acquire_r010_cold_bpsk(dut):
    """Roll-off 0.10, L = 256, BPSK at 6 dB, -50 ppm."""
    await acquisition(dut, Scenario(rolloff=0.10, esn0_db=6.0, symbols=4000, block_log2=2, ppm=-50.0,
                                    timing=3.3, seed=64, order=2), limit=COLD_LIMIT, theory=True)


@cocotb.test()
async def warm_r005_bpsk(dut):
    """Roll-off 0.05, L = 512, BPSK at 6 dB: relock within 256 symbols of return."""
    await warm_return(dut, Scenario(rolloff=0.05, esn0_db=6.0, block_log2=3, timing=0.2, seed=71, order=2,
                                    **WARM))


@cocotb.test()
async def warm_r005_qpsk(dut):
    """Roll-off 0.05, L = 512, QPSK at 8.5 dB."""
    await warm_return(dut, Scenario(rolloff=0.05, esn0_db=8.5, block_log2=3, timing=1.7, seed=72, **WARM))


@cocotb.test()
async def warm_r005_8psk(dut):
    """Roll-off 0.05, L = 512, 8PSK at 14 dB."""
    await warm_return(dut, Scenario(rolloff=0.05, esn0_db=14.0, block_log2=3, timing=2.9, seed=73, order=8,
                                    **WARM))


@cocotb.test()
async def warm_r010_bpsk(dut):
    """Roll-off 0.10, L = 256, BPSK at 6 dB."""
    await warm_return(dut, Scenario(rolloff=0.10, esn0_db=6.0, block_log2=2, timing=0.9, seed=74, order=2,
                                    **WARM))


@cocotb.test()
async def warm_r010_qpsk(dut):
    """Roll-off 0.10, L = 256, QPSK at 8.5 dB."""
    await warm_return(dut, Scenario(rolloff=0.10, esn0_db=8.5, block_log2=2, timing=3.6, seed=75, **WARM))


@cocotb.test()
async def warm_r010_8psk(dut):
    """Roll-off 0.10, L = 256, 8PSK at 14 dB."""
    await warm_return(dut, Scenario(rolloff=0.10, esn0_db=14.0, block_log2=2, timing=1.1, seed=76, order=8,
                                    **WARM))


@cocotb.test()
async def warm_r020_bpsk_no_prior(dut):
    """Roll-off 0.20, L = 256, BPSK at 6 dB, the timing moves by three samples over a gap past the gap limit.

    With the squared envelope, consecutive estimates of this return
    disagreed by more than a quarter sample twice, and the relock came 233
    symbols after it, on the sixth estimate.
    """
    await warm_return(dut, Scenario(rolloff=0.20, esn0_db=6.0, block_log2=2, timing=3.14, seed=322, order=2,
                                    shift=3, prior=False, **WARM), limit=NO_PRIOR_LIMIT)


@cocotb.test()
async def warm_r005_shifted(dut):
    """Roll-off 0.05, QPSK at 8.5 dB, the timing moves by two samples over the gap.

    The held phase is then as wrong as it can be, so the relock has the cold
    budget.
    """
    await warm_return(dut, Scenario(rolloff=0.05, esn0_db=8.5, block_log2=3, timing=0.4, seed=77, shift=2,
                                    **WARM), limit=COLD_LIMIT)


@cocotb.test()
async def warm_r010_shifted(dut):
    """Roll-off 0.10, QPSK at 8.5 dB, the timing moves by two samples over the gap."""
    await warm_return(dut, Scenario(rolloff=0.10, esn0_db=8.5, block_log2=2, timing=2.4, seed=78, shift=2,
                                    **WARM), limit=COLD_LIMIT)


@cocotb.test()
async def first_estimate_after_reset(dut):
    """The first estimate after reset, with no restart, covers exactly the first 64 symbols.

    The window must start empty from reset alone, so the estimate matches
    the floating-point spectral line of the first 256 samples.
    """
    scenario = Scenario(rolloff=0.35, esn0_db=13.0, symbols=400, block_log2=0, ppm=0.0, timing=1.3, seed=81,
                        start_restart=False)
    labels, channel, re, im, blocked = make_samples(scenario)
    estimator = dut.u_timing_est
    estimates = []

    def observe(cycle, sample):
        if int(estimator.estimate_valid_q.value):
            estimates.append(int(estimator.estimate_q.value) / (1 << 18))

    await run_bench(dut, scenario, re, im, blocked, observe=observe)
    power = (re[:256].astype(float) ** 2 + im[:256].astype(float) ** 2) / (1 << 14)
    line = np.sum(power * np.exp(-0.5j * np.pi * np.arange(256)))
    expected = (-np.angle(line) / (2 * np.pi) * SPS) % SPS
    assert estimates, "no estimate"
    error = tm.wrap(estimates[0] - expected, SPS)
    dut._log.info("first estimate %.4f samples, float %.4f, difference %.5f", estimates[0], expected, error)
    assert abs(error) < 0.002, "the first window after reset is not the first 64 symbols"


def window_lines(re, im, rolloff, squared, starts, length=256):
    """Timing estimate and line magnitude of the model over `length` samples from each start.

    The envelope is in the units that the specification gives it, |x|^2 / 2**14 rounded half to
    even or eight times the magnitude, because at roll-off 0.05 and 6 dB the line of the squared
    envelope is weak enough for the rounding to move it.
    """
    y = re.astype(float) + 1j * im.astype(float)
    phases, magnitudes = [], []
    for start in starts:
        envelope = timing_envelope(y[start:start + length], rolloff, squared)
        if squared or rolloff not in MAGNITUDE_ROLLOFFS:
            envelope = np.round(envelope / (1 << 14))
        else:
            envelope = 8 * envelope
        line = np.sum(envelope * np.exp(-0.5j * np.pi * np.arange(start, start + length)))
        phases.append((-np.angle(line) / (2 * np.pi) * SPS) % SPS)
        magnitudes.append(abs(line))
    return np.array(phases), np.array(magnitudes)


ENVELOPE_TOLERANCE = 0.002  # samples, estimate against the model line of the same window
CORDIC_STEPS = 18  # micro-rotations, each may drop one LSB of the window sum
ENVELOPE_APART = 0.1  # samples beyond the tolerance that tell the other envelope apart


def check_envelope(dut, name, estimates, expected, other):
    """Every estimate on the model line, and a quarter of them clearly off the other envelope's line.

    The tolerance of a window grows with the angle that the CORDIC's truncation can cost on its
    line, because at 6 dB some lines of the squared envelope are only tens of LSB long.
    """
    phases, magnitudes = expected
    tolerance = ENVELOPE_TOLERANCE + SPS / (2 * np.pi) * CORDIC_STEPS / magnitudes
    error = np.abs(tm.wrap(np.asarray(estimates) - phases, SPS))
    apart = np.abs(tm.wrap(np.asarray(estimates) - other[0], SPS)) > tolerance + ENVELOPE_APART
    dut._log.info("%s: %d estimates, largest error %.5f (tolerance %.5f there), %d off the other envelope",
                  name, len(estimates), error.max(), tolerance[np.argmax(error)], int(np.sum(apart)))
    assert np.all(error < tolerance), f"{name}: estimates {np.flatnonzero(error >= tolerance)} off the model line"
    assert np.sum(apart) >= len(estimates) / 4, f"{name}: the two envelopes cannot be told apart"


@cocotb.test()
async def squared_r005(dut):
    """TIMING.squared at roll-off 0.05 from reset: every estimate is the line of the squared envelope.

    L = 64 at QPSK 6 dB, where the lines of the squared envelope and of the
    magnitude are far apart, with no restart after reset.
    """
    scenario = Scenario(rolloff=0.05, esn0_db=6.0, symbols=700, block_log2=0, ppm=0.0, timing=1.3, seed=82,
                        start_restart=False, squared=True)
    labels, channel, re, im, blocked = make_samples(scenario)
    estimator = dut.u_timing_est
    estimates = []

    def observe(cycle, sample):
        if int(estimator.estimate_valid_q.value):
            estimates.append(int(estimator.estimate_q.value) / (1 << 18))

    await run_bench(dut, scenario, re, im, blocked, observe=observe)
    # window k covers samples 32 k to 32 k + 255
    count = min(len(estimates), (len(re) - 256) // 32)
    assert count >= 12, f"{len(estimates)} estimates"
    starts = 32 * np.arange(count)
    check_envelope(dut, "squared", estimates[:count], window_lines(re, im, 0.05, True, starts),
                   window_lines(re, im, 0.05, False, starts))


@cocotb.test()
async def squared_at_restart(dut):
    """A write of TIMING.squared applies at the next restart and never inside a running window.

    Roll-off 0.05, L = 64, QPSK 6 dB. The field is set after 600 samples of
    a window running from reset, and the estimator is restarted at sample
    1,600. Before the restart every estimate is the line of the magnitude,
    after it the line of the squared envelope. The first window after the
    restart is aligned to the symbol grid by the model line that fits best,
    within a symbol either way, because the specification leaves open which
    symbol a restart cuts.
    """
    scenario = Scenario(rolloff=0.05, esn0_db=6.0, symbols=1000, block_log2=0, ppm=0.0, timing=2.2, seed=83,
                        start_restart=False)
    labels, channel, re, im, blocked = make_samples(scenario)
    estimator = dut.u_timing_est
    restart = 1600
    before, after = [], []

    def observe(cycle, sample):
        if sample >= 600:
            dut.squared_envelope_i.value = 1
        if int(estimator.estimate_valid_q.value):
            (before if sample < restart else after).append(int(estimator.estimate_q.value) / (1 << 18))

    await run_bench(dut, scenario, re, im, blocked, restart_at=(restart,), observe=observe)
    # estimates that left the CORDIC before the restart cover windows from reset on
    count = min(len(before), (restart - 256) // 32)
    assert count >= 30, f"{len(before)} estimates before the restart"
    starts = 32 * np.arange(count)
    check_envelope(dut, "before the restart", before[:count], window_lines(re, im, 0.05, False, starts),
                   window_lines(re, im, 0.05, True, starts))
    count = min(len(after), (len(re) - restart - 256 - 4) // 32)
    assert count >= 10, f"{len(after)} estimates after the restart"
    best = None
    for offset in (-4, 0, 4):
        starts = restart + offset + 32 * np.arange(count)
        expected = window_lines(re, im, 0.05, True, starts)
        error = np.abs(tm.wrap(np.asarray(after[:count]) - expected[0], SPS)).max()
        if best is None or error < best[0]:
            best = (error, starts, expected)
    dut._log.info("first window after the restart starts at sample %d", best[1][0])
    check_envelope(dut, "after the restart", after[:count], best[2],
                   window_lines(re, im, 0.05, False, best[1]))


@cocotb.test()
async def warm_r005_squared(dut):
    """As warm_r005_qpsk with TIMING.squared, the squared envelope and its restart weights at 0.05."""
    await warm_return(dut, Scenario(rolloff=0.05, esn0_db=8.5, block_log2=3, timing=1.7, seed=72, squared=True,
                                    **WARM))


@cocotb.test()
async def warm_r010_squared(dut):
    """As warm_r010_qpsk with TIMING.squared."""
    await warm_return(dut, Scenario(rolloff=0.10, esn0_db=8.5, block_log2=2, timing=3.6, seed=75, squared=True,
                                    **WARM))


async def warm_rate(dut, rolloff, block_log2, runs):
    """Relock after a gap, over many channel seeds: the worst case and the share within 256 symbols."""
    relocks = []
    for run in range(runs):
        scenario = Scenario(rolloff=rolloff, esn0_db=8.5, block_log2=block_log2, timing=0.37 * run % 4,
                            seed=200 + run, symbols=3600, ppm=50.0, gap=(2400, 300))
        relocks.append(await warm_return(dut, scenario, check=False))
    relocks = np.array(relocks)
    within = int(np.sum(relocks <= ACQUISITION_LIMIT))
    dut._log.info("roll-off %.2f, QPSK 8.5 dB, %d returns: relock median %.0f, worst %.0f symbols, "
                  "%d within %d", rolloff, runs, np.median(relocks), relocks.max(), within, ACQUISITION_LIMIT)
    assert within == runs, f"{runs - within} of {runs} returns relocked later than {ACQUISITION_LIMIT} symbols"


@cocotb.test()
async def warm_rate_r005(dut):
    """Target: relock within 256 symbols at roll-off 0.05, L = 512, over 20 returns."""
    await warm_rate(dut, 0.05, 3, 20)


@cocotb.test()
async def warm_rate_r010(dut):
    """Target: relock within 256 symbols at roll-off 0.10, L = 256, over 20 returns."""
    await warm_rate(dut, 0.10, 2, 20)


def fit_loop(z, theta):
    """Second-order ARX fit theta_n = a1 theta_n-1 + a2 theta_n-2 + b0 z_n + b1 z_n-1.

    Returns the impulse response of the fitted closed loop.
    """
    rows = np.column_stack([theta[1:-1], theta[:-2], z[2:], z[1:-1]])
    a1, a2, b0, b1 = np.linalg.lstsq(rows, theta[2:], rcond=None)[0]
    h = np.zeros(4096)
    for n in range(len(h)):
        h[n] = (a1 * h[n - 1] if n >= 1 else 0.0) + (a2 * h[n - 2] if n >= 2 else 0.0) \
            + (b0 if n == 0 else 0.0) + (b1 if n == 1 else 0.0)
    return h


async def loop_bandwidth(dut, gear):
    """Noise bandwidth of the tracker in one gear at Es/N0 10 dB, roll-off 0.20, L = 256.

    The loop input is the unwrapped block estimate and its output the tracker
    phase right after each update. A second-order model is fitted to the two
    sequences and B_L T = sum(h**2) / (2 S) is taken from its impulse
    response. The estimator slope is measured against the transmitted timing.
    """
    scenario = Scenario(rolloff=0.20, esn0_db=10.0, symbols=9000, block_log2=2, ppm=50.0, timing=0.3, seed=41)
    segment = 8 << scenario.block_log2
    labels, channel, re, im, blocked = make_samples(scenario)
    tracker = dut.u_timing_est.u_tracker
    trace = dict(z=[], theta=[], sample=[])
    pending = []

    def observe(cycle, sample):
        if pending and pending[0] == cycle:
            pending.pop(0)
            trace["theta"].append(int(tracker.phase_q.value))
        if int(tracker.valid_s2.value):
            trace["z"].append(int(tracker.unwrapped_s2.value))
            trace["sample"].append(sample)
        if int(tracker.valid_s6.value):
            pending.append(cycle + 1)

    track_from = 0 if gear else len(re) + 1
    await run_bench(dut, scenario, re, im, blocked, track_from=track_from, observe=observe)
    count = min(len(trace["z"]), len(trace["theta"]))
    scale = 2.0 ** -26
    z = np.array(trace["z"][:count], dtype=np.int64)
    theta = np.array(trace["theta"][:count], dtype=np.int64)
    # modular Q6.26 values relative to the first estimate
    z = ((z - z[0] + (1 << 31)) % (1 << 32) - (1 << 31)) * scale
    theta = ((theta - trace["z"][0] + (1 << 31)) % (1 << 32) - (1 << 31)) * scale
    first = 4  # skip the jump of the very first estimate
    h = fit_loop(z[first:], theta[first:])
    measured = float(np.sum(h * h)) / (2 * segment)
    kp = scenario.gains.track_kp if gear else scenario.gains.acq_kp
    ki = scenario.gains.track_ki if gear else scenario.gains.acq_ki
    design = tm.noise_bandwidth(tm.gain(*kp), tm.gain(*ki), segment)

    # estimator slope: the 50 ppm ramp of the window-centre truth against the
    # unwrapped estimates (a window of 8 segments ends about 30 cycles earlier)
    centre = np.array(trace["sample"][:count]) - SEGMENTS * segment * SPS // 2 - 30
    truth = np.unwrap(channel.sample_of_symbol(np.round(channel.symbol_time(centre))) % SPS, period=SPS)
    slope, intercept = np.polyfit(truth[first:], z[first:], 1)
    residual = z[first:] - (slope * truth[first:] + intercept)
    dut._log.info("gear %d: B_L T measured %.3e, design %.3e (ratio %.3f), estimator slope %.3f "
                  "over %.2f samples, residual std %.4f samples, %d updates",
                  gear, measured, design, measured / design, slope, np.ptp(truth[first:]), np.std(residual), count)
    assert abs(measured / design - 1) <= 0.10, "noise bandwidth off design by more than 10%"
    assert abs(slope - 1) <= 0.10, "estimator slope off unity"


@cocotb.test()
async def bandwidth_acquisition(dut):
    """Target: acquisition-gear noise bandwidth within 10% of design."""
    await loop_bandwidth(dut, 0)


@cocotb.test()
async def bandwidth_tracking(dut):
    """Target: tracking-gear noise bandwidth within 10% of design."""
    await loop_bandwidth(dut, 1)


def true_rate(channel, symbols):
    """Channel timing rate in samples per symbol slot, the tracker's unit."""
    k = np.arange(100, symbols - 100)
    return float(np.mean(np.diff(channel.sample_of_symbol(k)))) - SPS


def rate_at(record, sample):
    """Tracked rate read last at or before the sample."""
    before = [rate for s, rate in record.rate if s <= sample]
    return before[-1] if before else 0.0


async def cold_rate(dut, scenario):
    """Cold start: rate at the gear change and at the slope, timing error 512 symbols after the gear change."""
    labels, channel, re, im, blocked = make_samples(scenario)
    tracker = dut.u_timing_est.u_tracker
    loads = []  # (sample, rate before the slope, rate the cycle after it)

    def observe(cycle, sample):
        if loads and len(loads[-1]) == 2:
            loads[-1] = loads[-1] + (tracker.rate_q.value.to_signed() * 2.0 ** -26,)
        if int(tracker.slope_valid_q.value):
            loads.append((sample, tracker.rate_q.value.to_signed() * 2.0 ** -26))

    record = await run_bench(dut, scenario, re, im, blocked, observe=observe)
    assert record.lock_symbol, "no lock"
    truth = true_rate(channel, scenario.symbols)
    gear_sample = int(record.lock_symbol[0] * SPS)
    result = analyse(record, labels, channel, re, im, blocked, 0)
    near = np.abs(result["samples"] - (gear_sample + 512 * SPS)) < 32 * SPS
    assert np.any(near), "the run ends before 512 symbols after the gear change"
    after_512 = float(np.mean(result["timing_error"][near]))
    to_ppm = 1e6 / SPS
    # tracked rate over the last 1,024 symbols of the run, after the slope
    late = [rate for s, rate in record.rate if s >= len(re) - 1024 * SPS]
    figures = dict(track_rms=float(np.sqrt(np.mean((np.array(late) - truth) ** 2))) * to_ppm,
                   gear=record.lock_symbol[0], gear_error=(rate_at(record, gear_sample) - truth) * to_ppm,
                   load=None, load_error=None, before_error=None, timing_512=after_512)
    if loads and len(loads[0]) == 3:
        sample, before, after = loads[0]
        figures.update(load=sample / SPS, before_error=(before - truth) * to_ppm, load_error=(after - truth) * to_ppm)
    return figures


@cocotb.test()
async def rate_measured(dut):
    """The cold slope over full windows reads the clock offset, not half of it (design review T1).

    With L = 128 and a span of 512 symbols the first full window ends 128
    symbols after the restart and the slope needs 2 * 512 / 16 estimates, so
    the last one ends 128 + 63 * 16 = 1,136 symbols after the restart.
    """
    scenario = Scenario(rolloff=0.35, esn0_db=20.0, symbols=1600, block_log2=1, ppm=50.0, timing=1.1, seed=91,
                        rate_span_log2=0)
    figures = await cold_rate(dut, scenario)
    dut._log.info("slope taken at %s symbols, rate error %.1f ppm after it", figures["load"], figures["load_error"])
    assert figures["load"] is not None, "no slope taken"
    # the last estimate of the slope, then the angle and the pipeline
    assert 1136 <= figures["load"] <= 1200, f"slope at {figures['load']} symbols"
    assert abs(figures["load_error"]) < 5.0, f"measured rate {figures['load_error']:.1f} ppm off the clock"


@cocotb.test()
async def rate_clamped(dut):
    """A slope beyond the register is clamped to it, and the tracking gear starts from the clamp."""
    scenario = Scenario(rolloff=0.35, esn0_db=20.0, symbols=1600, block_log2=1, ppm=50.0, timing=1.1, seed=91,
                        rate_span_log2=0, rate_clamp_ppm=20)
    labels, channel, re, im, blocked = make_samples(scenario)
    tracker = dut.u_timing_est.u_tracker
    loaded = []

    def observe(cycle, sample):
        if int(tracker.slope_valid_q.value):
            loaded.append(cycle)
        elif loaded and len(loaded) == 1:
            loaded.append(tracker.rate_q.value.to_signed() * 2.0 ** -26)

    await run_bench(dut, scenario, re, im, blocked, observe=observe)
    assert len(loaded) == 2, "no slope taken"
    truth = true_rate(channel, scenario.symbols)
    expected = np.sign(truth) * 20 * SPS * 1e-6
    dut._log.info("rate after the slope %.3e, clamp %.3e", loaded[1], expected)
    assert abs(loaded[1] - expected) < 2 ** -24, "rate not clamped to the register"


COLD_BLOCKS = ((0.05, 3), (0.10, 2), (0.20, 2), (0.35, 1))  # recommended block length per roll-off
COLD_SPAN_LOG2 = 2  # recommended slope span, 2,048 symbols


async def rate_table(dut, esn0_db, seeds):
    table = []
    for rolloff, block_log2 in COLD_BLOCKS:
        for seed in seeds:
            scenario = Scenario(rolloff=rolloff, esn0_db=esn0_db, symbols=6400, block_log2=block_log2, ppm=50.0,
                                timing=0.7 * seed % 4, seed=300 + seed, rate_span_log2=COLD_SPAN_LOG2)
            figures = await cold_rate(dut, scenario)
            table.append((rolloff, seed, figures))
            dut._log.info("roll-off %.2f L %d span %d seed %d: gear change at %.0f symbols with rate error "
                          "%.1f ppm; slope at %s symbols, rate error %.1f ppm before it and %.1f ppm after it; "
                          "timing error %.3f samples 512 symbols after the gear change; tracked rate %.1f ppm RMS "
                          "over the last 1,024 symbols",
                          rolloff, 64 << block_log2, 512 << COLD_SPAN_LOG2, seed, figures["gear"], figures["gear_error"],
                          figures["load"], figures["before_error"] if figures["load"] else float("nan"),
                          figures["load_error"] if figures["load"] else float("nan"), figures["timing_512"],
                          figures["track_rms"])
    return table


@cocotb.test()
async def rate_cold_6db(dut):
    """Target figures: rate error at the gear change and at the slope, timing error 512 symbols later, 6 dB.

    Every cold start must lock within the cold budget, take its slope within
    the run, and the slope must leave the rate nearer the clock than the
    50 ppm of a tracker starting from zero.
    """
    table = await rate_table(dut, 6.0, range(3))
    for rolloff, seed, figures in table:
        assert figures["gear"] <= COLD_LIMIT, f"roll-off {rolloff}, seed {seed}: lock after {figures['gear']:.0f}"
        assert figures["load"] is not None, f"roll-off {rolloff}, seed {seed}: no slope taken"
    worst = max(abs(f["load_error"]) for _, _, f in table)
    assert worst < 50.0, f"worst rate error at the slope {worst:.1f} ppm"


@cocotb.test()
async def gap_limit(dut):
    """A return beyond the gap limit restarts with no held phase, keeps or loads the rate, and relocks.

    The timing moves by two samples over the gap, as it may after a long gap.
    The restart has the held phase disallowed and loads the rate of the
    carrier from the store (here the channel's own rate, rounded to the
    stored width).
    """
    probe = Scenario(rolloff=0.10, esn0_db=8.5, block_log2=2, timing=2.4, seed=79, shift=2, **WARM)
    _, channel, _, _, _ = make_samples(Scenario(rolloff=0.10, esn0_db=8.5, block_log2=2, timing=2.4, seed=79,
                                                **WARM))
    stored = round(true_rate(channel, probe.symbols) * 2 ** 26) * 2.0 ** -26
    scenario = Scenario(rolloff=0.10, esn0_db=8.5, block_log2=2, timing=2.4, seed=79, shift=2, prior=False,
                        load_rate=stored, **WARM)
    tracker = dut.u_timing_est.u_tracker
    trace = dict(prior=0, restarts=0, rate_after=None)

    def observe(cycle, sample):
        if int(dut.restart_i.value):
            trace["restarts"] += 1
        if trace["restarts"] >= 2:
            trace["prior"] |= int(tracker.prior_active_q.value)
            if trace["rate_after"] is None:
                trace["rate_after"] = "next"
            elif trace["rate_after"] == "next":
                trace["rate_after"] = tracker.rate_q.value.to_signed() * 2.0 ** -26

    labels, channel, re, im, blocked = make_samples(scenario)
    hold = blocked.copy()
    back = int(np.flatnonzero(blocked)[-1]) + 1
    record = await run_bench(dut, scenario, re, im, blocked, restart_at=(back,), hold=hold, observe=observe)
    assert trace["restarts"] == 2, f"{trace['restarts']} restarts"
    assert trace["prior"] == 0, "held phase taken beyond the gap limit"
    dut._log.info("rate after the return %.4e, loaded %.4e", trace["rate_after"], stored)
    assert trace["rate_after"] == stored, "stored rate not loaded at the return"
    assert len(record.lock_symbol) == 2, f"lock events {record.lock_symbol}"
    relock = record.lock_symbol[1] - back / SPS
    dut._log.info("relock %.0f symbols after the return with no held phase", relock)
    assert relock <= COLD_LIMIT, f"relock {relock:.0f} symbols after return"

