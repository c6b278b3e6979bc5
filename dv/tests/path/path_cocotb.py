"""Path tests: cold acquisition through frame sync, tokens and reports against the sent bursts."""

import math
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge
from scipy.special import erfc

import pkg_layout
from path_bench import STATE_NAMES, TOK_BYTE, TOK_END, TOK_SLIPPED, TOK_START, PathBench, Stimulus, check_tokens, \
    frames_covering, make_stimulus
from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import transaction as tx

BPSK, QPSK, PSK8 = tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_8PSK
MOD_NAMES = {BPSK: "BPSK", QPSK: "QPSK", PSK8: "8PSK"}
ROLLOFF_CODES = {0.05: 0, 0.10: 1, 0.20: 2, 0.35: 3}
FCW_PER_RS = 2.0**32 / 4  # FCW units per cycle per symbol

CODE_SHORT = tx.Code(40, 8, 1, 2)
CODE_LONG = tx.Code(120, 16, 2, 2)
TARGET_SYMBOLS = 2048  # cold acquisition, requirements
ESN0_TOLERANCE_DB = 1.0


@dataclass
class Case:
    name: str
    modulations: object  # one modulation or a tuple drawn per burst
    offset: float  # carrier, fraction of Rs
    ppm: float
    esn0_db: float = 15.0
    rolloff: float = 0.20
    m_acq_log2: int = 2
    symbols: int = 5000
    gap_mean: float = 0.0
    code: tx.Code = CODE_SHORT
    seed: int = 1
    lock_limit: int = TARGET_SYMBOLS  # symbols to both lock detectors


def config(case, **registers):
    regs = dict(registers)
    ctrl = pkg_layout.register_resets()["CTRL"]
    regs["CTRL"] = (ctrl & ~0x3300) | (ROLLOFF_CODES[case.rolloff] << 8) | (case.m_acq_log2 << 12)
    return pkg_layout.path_config(**regs)


def psk_symbol_error_rate(modulation, esn0_db):
    """Nearest-neighbour approximation of the symbol error rate on AWGN."""
    esn0 = 10 ** (esn0_db / 10)
    q = lambda x: 0.5 * erfc(x / math.sqrt(2))  # noqa: E731
    if modulation == BPSK:
        return q(math.sqrt(2 * esn0))
    if modulation == QPSK:
        return 2 * q(math.sqrt(esn0))
    return 2 * q(math.sqrt(2 * esn0) * math.sin(math.pi / 8))


def stimulus_for(case):
    rng = np.random.default_rng(case.seed)
    specs = frames_covering(case.code, case.modulations, case.symbols, rng)
    channel = dict(rolloff=case.rolloff, esn0_db=case.esn0_db, frequency=case.offset, clock_ppm=case.ppm,
                   phase=0.3 + case.seed, timing=0.37, level=400.0)
    return make_stimulus(specs, case.seed, channel)


def edited_stimulus(case, edit):
    """As stimulus_for, with edit(channel, schedule) adding blockages and carrier steps before the
    channel runs."""
    rng = np.random.default_rng(case.seed)
    specs = frames_covering(case.code, case.modulations, case.symbols, rng)
    schedule = tx.build_schedule(list(specs), np.random.default_rng(case.seed), 0)
    channel = chm.Channel(seed=case.seed, rolloff=case.rolloff, esn0_db=case.esn0_db, frequency=case.offset,
                          clock_ppm=case.ppm, phase=0.3 + case.seed, timing=0.37, level=400.0)
    edit(channel, schedule)
    symbols = tx.k_to_complex(schedule.symbols_k())
    x = channel.run(symbols, channel.sample_count(len(symbols)))
    re, im, clipped = chm.quantize(x)
    return Stimulus(schedule, channel, re, im, clipped)


def delivered_bursts(tokens):
    """{(frame counter, b): (bytes, erased count, sample at END)} of every burst from START to END."""
    bursts = {}
    burst = None
    for sample, token in tokens:
        kind = token["kind"]
        if kind == TOK_START:
            burst = dict(desc=token["desc"], data=[], erased=0)
        elif burst is None:
            continue
        elif kind == TOK_BYTE:
            burst["data"].append(token["data"])
            burst["erased"] += token["erased"]
        elif kind == TOK_END:
            bursts[(burst["desc"]["frame_count"], burst["desc"]["b"])] = (bytes(burst["data"]), burst["erased"],
                                                                         sample)
            burst = None
        else:
            burst = None
    return bursts


async def run_case(dut, case, stimulus=None, **registers):
    stimulus = stimulus or stimulus_for(case)
    bench = PathBench(dut, stimulus, config(case, **registers), seed=case.seed, gap_mean=case.gap_mean)
    await bench.start()
    limit = int(len(stimulus.re) * (1 + case.gap_mean) * 1.3) + 20000
    await bench.run(limit)
    return bench, stimulus


def scale_errors(dut, bench, case):
    """AGC level and the magnitude at carrier recovery against the register target."""
    obs = bench.observed
    target = bench.config["ingest"]["agc_target"]
    errors = []
    rms = math.sqrt(obs.ingest_power / max(obs.ingest_count, 1))
    signal = target / math.sqrt(1 + 4 / 10 ** (case.esn0_db / 10))
    magnitude = obs.magnitude_sum / max(obs.magnitude_count, 1)
    dut._log.info("ingest RMS %.0f (target %d), symbol magnitude %.0f (signal part of the target %.0f)",
                  rms, target, magnitude, signal)
    if abs(20 * math.log10(rms / target)) > 0.5:
        errors.append(f"ingest RMS {rms:.0f} against an AGC target of {target}")
    if abs(20 * math.log10(magnitude / signal)) > 0.5:
        errors.append(f"symbol magnitude {magnitude:.0f} against {signal:.0f} from the AGC target")
    return errors


SATURATION_UNITS = ("ingest", "derotator", "matched filter", "frequency search", "timing", "interpolator",
                    "carrier recovery", "demapper", "frame sync")


INGEST_AGC_ERROR = 0x8  # AGC error clipped on signal peaks, an expected saturation


def saturation_errors(dut, bench):
    """Every point from the derotator on stays in range at these levels."""
    obs = bench.observed
    mask = obs.saturations
    seen = [f"{unit} {(mask >> (4 * i)) & 0xF:#x}" for i, unit in enumerate(SATURATION_UNITS) if (mask >> (4 * i)) & 0xF]
    dut._log.info("saturation mask %#011x: %s, %d search saturations", mask, ", ".join(seen) or "none",
                  obs.search_saturations)
    if mask & ~INGEST_AGC_ERROR:
        return [f"saturations: {', '.join(seen)}"]
    return []


def token_errors(dut, bench, stimulus, case):
    schedule = stimulus.schedule
    result = check_tokens(bench.observed.tokens, schedule)
    errors = list(result.errors)
    if result.first_burst is None:
        return errors or ["no burst delivered"]
    first_symbol = schedule.burst_start[result.first_burst]
    dut._log.info("first burst delivered: %d of %d, starting at symbol %d; %d bursts whole",
                  result.first_burst, len(schedule.bursts), first_symbol, result.bursts)
    lock = bench.observed.first_lock
    if lock is None or lock / 4 > case.lock_limit:
        errors.append(f"both locks at sample {lock}, limit {case.lock_limit} symbols")
    # the first burst whose UW starts after both locks must be delivered
    if lock is not None:
        expected_first = next((i for i, start in enumerate(schedule.burst_start) if start > lock / 4), None)
        if expected_first is not None and result.first_burst > expected_first + 1:
            errors.append(f"first burst {result.first_burst}, but both loops locked before burst {expected_first}")
    if result.bursts < len(schedule.bursts) - result.first_burst - 1:
        errors.append(f"{result.bursts} bursts whole of {len(schedule.bursts) - result.first_burst - 1} expected")
    if result.erased:
        errors.append(f"{result.erased} bytes erased")
    # Gray labels make almost every symbol error one bit error
    for modulation, wrong in sorted(result.bit_errors.items()):
        checked = result.bytes_checked[modulation]
        symbols = checked * 8 / (modulation + 1)
        expected = psk_symbol_error_rate(modulation, case.esn0_db) * symbols
        allowed = math.ceil(4 * expected) + 3 if expected > 1e-3 else 0
        dut._log.info("%s: %d wrong bits in %d bytes, %.1f symbol errors expected, %d allowed",
                      MOD_NAMES[modulation], wrong, checked, expected, allowed)
        if wrong > allowed:
            errors.append(f"{MOD_NAMES[modulation]}: {wrong} wrong bits in {checked} bytes, at most {allowed}")
    return errors


def report_errors(dut, bench, stimulus, case):
    """One report per burst verdict with the burst's descriptor, Es/N0 and total frequency.

    The Es/N0 is compared with M2M4 on the floating-point model's symbols from
    the same samples at the channel's own timing and carrier."""
    schedule = stimulus.schedule
    descs = {}
    for frame_index, burst in schedule.bursts:
        frame = schedule.frames[frame_index]
        descs[(frame.frame_count, burst.header.b)] = (frame, burst)
    verdicts = [t for _, t in bench.observed.tokens if t["kind"] in (3, 4)]
    reports = [r for _, r in bench.observed.reports]
    errors = []
    if len(reports) != len(verdicts):
        errors.append(f"{len(reports)} reports for {len(verdicts)} verdicts")
    carrier_fcw = case.offset * FCW_PER_RS
    positions = {(schedule.frames[f].frame_count, burst.header.b): i for i, (f, burst) in enumerate(schedule.bursts)}
    genie = rx.genie_symbols(stimulus.re + 1j * stimulus.im, stimulus.channel, schedule.symbol_count() - 20)
    for report, verdict in zip(reports, verdicts):
        desc = report["desc"]
        if desc != verdict["desc"]:
            errors.append(f"report {desc} for verdict {verdict['desc']}")
            continue
        frame, burst = descs[(desc["frame_count"], desc["b"])]
        esn0 = report["esn0"] - (1 << 16) if report["esn0"] & 0x8000 else report["esn0"]
        frequency = report["frequency"] - (1 << 32) if report["frequency"] & (1 << 31) else report["frequency"]
        symbols = tx.payload_symbol_count(len(burst.payload), burst.modulation)
        start = schedule.burst_start[positions[(desc["frame_count"], desc["b"])]] + tx.UW_LENGTH + tx.HEADER_SYMBOLS
        model = 10 * math.log10(rx.m2m4_esn0(genie[start:start + symbols]))
        dut._log.info("report frame %d b %d %s: Es/N0 %.2f dB over %d symbols (model on the same samples %.2f dB), "
                      "frequency error %.2e Rs", desc["frame_count"], desc["b"], MOD_NAMES[burst.modulation],
                      esn0 / 256, symbols, model, (frequency - carrier_fcw) / FCW_PER_RS)
        if abs(esn0 / 256 - model) > ESN0_TOLERANCE_DB:
            errors.append(f"report Es/N0 {esn0 / 256:.2f} dB for {symbols} {MOD_NAMES[burst.modulation]} symbols, "
                          f"model {model:.2f} dB")
        if abs(frequency - carrier_fcw) / FCW_PER_RS > 1e-3:
            errors.append(f"report frequency {frequency / FCW_PER_RS:+.5f} Rs, carrier {case.offset:+.5f} Rs")
    return errors


async def check_case(dut, case, **registers):
    bench, stimulus = await run_case(dut, case, **registers)
    errors = token_errors(dut, bench, stimulus, case)
    errors += report_errors(dut, bench, stimulus, case)
    errors += scale_errors(dut, bench, case)
    errors += saturation_errors(dut, bench)
    margins = [((desc["start_seq"] - crec) + 0x8000) % 0x10000 - 0x8000
               for _, crec, desc in bench.observed.descriptors if crec is not None]
    leads = [((crec - newest) + 0x8000) % 0x10000 - 0x8000
             for newest, crec, _ in bench.observed.descriptors if crec is not None and newest is not None]
    if margins and leads:
        dut._log.info("descriptors: %d, smallest margin to carrier recovery %d symbols, carrier recovery "
                      "at most %d symbols ahead of frame sync", len(margins), min(margins), max(leads))
    late = bench.observed.late_descriptors
    if late:
        errors.append(f"{len(late)} descriptors after their start symbol, first {late[0]}")
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# COLD ACQUISITION AT 15 DB
@cocotb.test()
async def cold_bpsk(dut):
    """BPSK bursts, carrier at +0.11 Rs, +50 ppm, one sample per cycle."""
    await check_case(dut, Case("cold_bpsk", BPSK, 0.11, 50.0, seed=11))


@cocotb.test()
async def cold_qpsk(dut):
    """QPSK bursts at the window edge, -0.125 Rs, -50 ppm."""
    await check_case(dut, Case("cold_qpsk", QPSK, -0.125, -50.0, seed=12))


@cocotb.test()
async def cold_8psk(dut):
    """8PSK bursts with M_acq = 8, carrier at +0.07 Rs, +50 ppm."""
    await check_case(dut, Case("cold_8psk", PSK8, 0.07, 50.0, m_acq_log2=3, seed=13, code=CODE_LONG))


@cocotb.test()
async def mixed_20db(dut):
    """Mixed modulations at Es/N0 20 dB, where the reported Es/N0 shows the chain's own distortion."""
    await check_case(dut, Case("mixed_20db", (BPSK, QPSK, PSK8), 0.09, 50.0, esn0_db=20.0, seed=21, symbols=8000))


@cocotb.test()
async def cold_mixed_sparse(dut):
    """Mixed modulations at about half a sample per cycle, roll-off 0.35, -0.09 Rs, -50 ppm."""
    await check_case(dut, Case("cold_mixed_sparse", (BPSK, QPSK, PSK8), -0.09, -50.0, rolloff=0.35,
                               gap_mean=1.0, seed=14))


# COLD ACQUISITION TIME AT 6 DB (make targets)
ACQ_OFFSETS = (-0.125, -0.06, 0.0, 0.07, 0.125)
ACQ_LIMIT_SYMBOLS = 3 * TARGET_SYMBOLS


async def acquisition_time(dut, modulation, m_acq_log2):
    """Symbols from the first sample to both lock detectors, per offset, from reset each time."""
    results = []
    bench = None
    for index, offset in enumerate(ACQ_OFFSETS):
        case = Case(f"acq_{MOD_NAMES[modulation]}", modulation, offset, 50.0, esn0_db=6.0, m_acq_log2=m_acq_log2,
                    symbols=ACQ_LIMIT_SYMBOLS + 256, seed=100 + index, lock_limit=TARGET_SYMBOLS)
        stimulus = stimulus_for(case)
        if bench is None:
            bench = PathBench(dut, stimulus, config(case), seed=case.seed)
            await bench.start()
        else:
            bench.set_config(config(case))
            await bench.reset(stimulus)
        await bench.run(ACQ_LIMIT_SYMBOLS * 4 + 4000, stop=lambda: bench.observed.first_lock is not None
                        or bench.position >= ACQ_LIMIT_SYMBOLS * 4)
        lock = bench.observed.first_lock
        search = [f"{total / FCW_PER_RS:+.4f}" for _, found, total in bench.observed.search if found]
        symbols = None if lock is None else lock / 4
        dut._log.info("%s, M_acq %d, offset %+.3f Rs: %s (lines found at %s Rs)", MOD_NAMES[modulation],
                      2 ** m_acq_log2, offset, "no lock" if symbols is None else f"{symbols:.0f} symbols",
                      ", ".join(search) or "none")
        results.append((offset, symbols))
    misses = [(offset, symbols) for offset, symbols in results if symbols is None or symbols > TARGET_SYMBOLS]
    assert not misses, f"over {TARGET_SYMBOLS} symbols at (offset, symbols) {misses}"


@cocotb.test()
async def acquisition_bpsk_6db(dut):
    await acquisition_time(dut, BPSK, 2)


@cocotb.test()
async def acquisition_qpsk_6db(dut):
    await acquisition_time(dut, QPSK, 2)


@cocotb.test()
async def acquisition_8psk_6db(dut):
    await acquisition_time(dut, PSK8, 3)


# WRONG EIGHTH-POWER LINE WITH THE RESET SEARCH
# 8PSK at 14 dB with M_acq = 8 and 2,040-byte payloads from the first sample, so no UW comes within the
# cold budget. The search takes the line Rs/8 off on some of these seeds; every run must have both locks
# with the loop within Rs/16 of the carrier within 2,048 symbols, and keep that line to the end.
WRONG_LINE_CARRIER = -0.04995
WRONG_LINE_SEEDS = (3, 5, 7)
WRONG_LINE_SYMBOLS = 2600
CODE_2040 = tx.Code(255, 32, 8, 1)


def total_frequency(dut):
    """FCW plus the carrier loop integrator, in FCW units."""
    return dut.acq_derot_fcw.value.to_signed() + dut.crec_acq_integrator.value.to_signed()


@cocotb.test()
async def cold_wrong_line_8psk(dut):
    carrier_fcw = WRONG_LINE_CARRIER * FCW_PER_RS
    bench = None
    wrong_taken = 0
    misses = []
    for seed in WRONG_LINE_SEEDS:
        case = Case("wrong_line", PSK8, WRONG_LINE_CARRIER, 42.8, esn0_db=14.0, m_acq_log2=3, seed=seed,
                    code=CODE_2040, symbols=WRONG_LINE_SYMBOLS)
        stimulus = stimulus_for(case)
        if bench is None:
            bench = PathBench(dut, stimulus, config(case), seed=seed)
            await bench.start()
        else:
            await bench.reset(stimulus)
        on_carrier = None
        left = []

        def watch():
            nonlocal on_carrier
            locked = int(dut.timing_acq_lock.value) and int(dut.crec_acq_lock.value)
            if on_carrier is None:
                if locked and abs(total_frequency(dut) - carrier_fcw) < FCW_PER_RS / 16:
                    on_carrier = bench.position
            elif int(dut.acq_search_start.value) or int(dut.acq_crec_reseed.value):
                left.append(bench.position)
            return bench.position >= WRONG_LINE_SYMBOLS * 4

        await bench.run(WRONG_LINE_SYMBOLS * 4 + 4000, stop=watch)
        lines = [total / FCW_PER_RS for _, found, total in bench.observed.search if found]
        wrong = bool(lines) and abs(lines[0] - WRONG_LINE_CARRIER) > 1 / 16
        wrong_taken += wrong
        dut._log.info("seed %d: first line %s Rs%s, both locks on the carrier at %s", seed,
                      f"{lines[0]:+.4f}" if lines else "none", " (Rs/8 off)" if wrong else "",
                      "none" if on_carrier is None else f"symbol {on_carrier / 4:.0f}")
        if on_carrier is None or on_carrier / 4 > TARGET_SYMBOLS or left:
            misses.append((seed, None if on_carrier is None else on_carrier / 4, left))
    assert wrong_taken, "no search took the line Rs/8 off, so the case was not exercised"
    assert not misses, f"(seed, symbol on the carrier, samples where the line was left): {misses}"


# SIGNAL ONSET DURING A COLD SEARCH
# 8PSK at 14 dB with M_acq = 8 and the carrier 0.09 Rs from base_fcw, so that its line lies more than
# Rs/16 from base_fcw and the other candidate (0.035 Rs on the other side) lies within Rs/16 of 0, where
# noise reads. Noise alone comes first, so the blockage detector learns its reference on noise and the
# onset is not tagged. The search must keep the carrier's line when it finds it, and both locks must come
# on the carrier by the limit. The long search finds the carrier's line at -0.09 Rs on seeds 4 and 5 and
# the other line on seed 1. The searches of the late onsets (seed 3) take the other line or nothing.
ONSET_LATE_SEED = 3
ONSET_LONG_SEEDS = (1, 4, 5)
SEARCH_FIELD = 0x3F


def onset_case(carrier, onset_symbol, symbols, seed):
    case = Case("onset", PSK8, carrier, 21.0, esn0_db=14.0, m_acq_log2=3, seed=seed,
                code=CODE_2040, symbols=symbols)

    def noise_first(channel, schedule):
        channel.add_blockage(0, channel.sample_count(onset_symbol))

    return case, edited_stimulus(case, noise_first)


async def onset_run(dut, bench, carrier, onset_symbol, limit_symbol, symbols):
    carrier_fcw = carrier * FCW_PER_RS
    on_carrier = None
    taken = []  # (symbol, found line, FCW taken) of every cold line

    def watch():
        nonlocal on_carrier
        if int(dut.acq_crec_reseed.value) and bench.observed.search:
            sample, found, total = bench.observed.search[-1]
            if found and sample >= bench.position - 16:
                taken.append((bench.position / 4, total, dut.acq_derot_fcw.value.to_signed()))
        locked = int(dut.timing_acq_lock.value) and int(dut.crec_acq_lock.value)
        if on_carrier is None and locked and abs(total_frequency(dut) - carrier_fcw) < FCW_PER_RS / 16:
            on_carrier = bench.position / 4
        return bench.position >= symbols * 4

    await bench.run(symbols * 4 + 4000, stop=watch)
    for symbol, found, fcw in taken:
        dut._log.info("line found at %+.4f Rs, %+.4f Rs taken at symbol %.0f", found / FCW_PER_RS,
                      fcw / FCW_PER_RS, symbol)
    dut._log.info("signal from symbol %d, both locks on the carrier at %s", onset_symbol,
                  "none" if on_carrier is None else f"{on_carrier:.0f}")
    swapped = [(symbol, found / FCW_PER_RS) for symbol, found, fcw in taken
               if abs(found - carrier_fcw) < FCW_PER_RS / 16 and fcw != found]
    assert not swapped, f"the carrier's line was swapped for its alias at (symbol, line): {swapped}"
    assert on_carrier is not None and on_carrier <= limit_symbol, f"on the carrier at {on_carrier}"


@cocotb.test()
async def cold_onset_late_8psk(dut):
    """The signal comes on in the last third of the reset 16-frame search (at symbol 950 and 1,150 of
    about 1,376)."""
    bench = None
    for onset_symbol in (950, 1150):
        symbols = onset_symbol + TARGET_SYMBOLS + 100
        case, stimulus = onset_case(0.09, onset_symbol, symbols, ONSET_LATE_SEED)
        if bench is None:
            bench = PathBench(dut, stimulus, config(case), seed=case.seed)
            await bench.start()
        else:
            await bench.reset(stimulus)
        await onset_run(dut, bench, 0.09, onset_symbol, onset_symbol + TARGET_SYMBOLS, symbols)


@cocotb.test()
async def cold_onset_long_search_8psk(dut):
    """SEARCH at 63 frames, so that the search ends about 4,350 symbols after reset, and the signal from
    symbol 2,000, after the first 4,096 samples of the search."""
    onset_symbol, symbols = 2000, 5000
    search = (pkg_layout.register_resets()["SEARCH"] & ~SEARCH_FIELD) | 63
    bench = None
    for seed in ONSET_LONG_SEEDS:
        case, stimulus = onset_case(-0.09, onset_symbol, symbols, seed)
        if bench is None:
            bench = PathBench(dut, stimulus, config(case, SEARCH=search), seed=case.seed)
            await bench.start()
        else:
            await bench.reset(stimulus)
        await onset_run(dut, bench, -0.09, onset_symbol, 4800, symbols)


# RETURNS FROM BLOCKAGE
TICK_SYMBOLS = 16  # the bench ticks every 64 cycles, 16 symbols at one sample per cycle


@cocotb.test()
async def weak_return_trial(dut):
    """Reference learned at Es/N0 16 dB, 1,000 symbols of tunnel, then the signal 9 dB weaker (7 dB).
    The exit threshold is never crossed, so only an acquisition trial can lock, reload the detector
    and bring the bursts back."""
    tunnel_symbol, tunnel_symbols, trial_delay, trial_period = 3000, 1000, 80, 200
    case = Case("weak_return_trial", QPSK, 0.05, 50.0, esn0_db=16.0, symbols=9500, seed=31)
    marks = {}

    def tunnel(channel, schedule):
        start = channel.sample_count(tunnel_symbol)
        back = channel.sample_count(tunnel_symbol + tunnel_symbols)
        channel.add_blockage(start, back - start)
        channel.add_blockage(back, 1 << 24, attenuation_db=9.0)
        marks["back"] = back

    stimulus = edited_stimulus(case, tunnel)
    bench, _ = await run_case(dut, case, stimulus, TRIAL_DELAY=trial_delay, TRIAL_PERIOD=trial_period)
    obs = bench.observed
    errors = []
    entered = [sample for sample, tag in obs.blocked if tag and sample > 4 * tunnel_symbol]
    left = [sample for sample, tag in obs.blocked if not tag and entered and sample > entered[0]]
    dut._log.info("detector tag set at sample %s, cleared at %s, reloads at %s, return at sample %d",
                  entered[:1], left[-1:], obs.reloads, marks["back"])
    if not entered:
        errors.append("the tunnel was not detected")
    if not left or obs.blocked[-1][1]:
        errors.append("the path never left the blocked state after the weaker return")
    if not obs.reloads:
        errors.append("no reload of the blockage reference")

    # every burst from the first trial's cold-acquisition budget on is delivered
    schedule = stimulus.schedule
    burst_symbols = max(b - a for a, b in zip(schedule.burst_start, schedule.burst_start[1:]))
    allowed = tunnel_symbol + trial_delay * TICK_SYMBOLS + TICK_SYMBOLS + TARGET_SYMBOLS + 2 * burst_symbols
    delivered = delivered_bursts(obs.tokens)
    expected = expected_after(schedule, allowed, schedule.symbol_count() - 2 * burst_symbols)
    dut._log.info("%d bursts sent from symbol %d on, %d bursts delivered in all", len(expected), allowed,
                  len(delivered))
    if len(expected) < 3:
        errors.append(f"stimulus: only {len(expected)} bursts after the allowance")
    wrong = symbols = 0
    for key, payload, modulation in expected:
        if key not in delivered:
            errors.append(f"burst {key} after the return not delivered")
            continue
        data, erased, _ = delivered[key]
        wrong += sum(bin(a ^ b).count("1") for a, b in zip(data, payload))
        symbols += len(payload) * 8 / (modulation + 1)
        if erased:
            errors.append(f"burst {key}: {erased} bytes erased")
    limit = math.ceil(4 * psk_symbol_error_rate(QPSK, 7.0) * symbols) + 3
    dut._log.info("%d wrong bits in %d QPSK symbols at Es/N0 7 dB, at most %d", wrong, symbols, limit)
    if wrong > limit:
        errors.append(f"{wrong} wrong bits in {symbols:.0f} symbols, at most {limit}")
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def expected_after(schedule, first_symbol, last_symbol):
    """((frame counter, b), payload, modulation) of the bursts that start and end inside the span."""
    out = []
    for index, (frame_index, burst) in enumerate(schedule.bursts):
        start = schedule.burst_start[index]
        end = schedule.burst_start[index + 1] if index + 1 < len(schedule.bursts) else schedule.symbol_count()
        if start >= first_symbol and end <= last_symbol:
            out.append(((schedule.frames[frame_index].frame_count, burst.header.b), burst.payload, burst.modulation))
    return out


STEP_PHASE_LIMIT_DEG = 8.0  # 16-symbol mean of the carrier phase error around the step


@cocotb.test()
async def warm_step_tracking(dut):
    """The carrier moves by 0.006 Rs during a 300-symbol gap. The warm search after it moves the
    FCW while the carrier loop runs, and the loop takes the step with the first symbol built on
    the new FCW, so its phase error shows no transient and frame sync sees no slip at a unique word."""
    gap_symbol, gap_symbols, jump = 2600, 300, 0.006
    case = Case("warm_step_tracking", QPSK, 0.04, 50.0, esn0_db=16.0, symbols=5200, seed=32)
    marks = {}

    def gap(channel, schedule):
        start = channel.sample_count(gap_symbol)
        back = channel.sample_count(gap_symbol + gap_symbols)
        channel.add_blockage(start, back - start, zero_noise=True)
        channel.add_frequency_step((start + back) // 2, jump)
        marks["back"] = back

    stimulus = edited_stimulus(case, gap)
    # The store writes an entry only after one update interval of trusted tracking, and the reset
    # interval of 1,024 ticks is longer than this bench's traffic before the gap, so U is 4 here.
    bench = PathBench(dut, stimulus, config(case, GAP=5, STORE=0x314), seed=case.seed)
    bench.record_carrier = True
    await bench.start()
    await bench.run(len(stimulus.re) + 20000)
    obs = bench.observed
    errors = []
    steps = [(sample, step, seq) for sample, step, seq in obs.steps if sample > marks["back"]]
    dut._log.info("steps after the return: %s", steps)
    if len(steps) != 1:
        errors.append(f"{len(steps)} FCW steps after the return, expected the warm result's one")
    else:
        _, step, step_seq = steps[0]
        bin_fcw = 2.0**24 / 4
        if abs(step - jump * FCW_PER_RS) > 0.5 * bin_fcw:
            errors.append(f"warm step {step / FCW_PER_RS:+.5f} Rs for a move of {jump} Rs")
        # carrier phase error modulo pi/2 by symbol, in degrees
        quarter = 1 << 14
        error = {seq: (((phase + quarter // 2) % quarter) - quarter // 2) * 360.0 / 65536
                 for seq, phase, _ in obs.carrier}
        span = [((step_seq + k) & 0xFFFF) for k in range(-48, 200)]
        values = np.array([error.get(seq, np.nan) for seq in span])
        means = np.convolve(values, np.ones(16) / 16, "valid")
        before = np.nanmax(np.abs(means[:16]))
        worst = np.nanmax(np.abs(means[16:]))
        dut._log.info("16-symbol mean phase error: at most %.1f deg before the step, %.1f deg from 16 symbols "
                      "before it on (limit %.1f)", before, worst, STEP_PHASE_LIMIT_DEG)
        if not worst < STEP_PHASE_LIMIT_DEG:
            errors.append(f"phase error transient of {worst:.1f} deg at the FCW step")
    # The burst whose next UW fell in the gap gets its verdict at that blocked UW position, SLIPPED
    # unless its short-window Es/N0 held, before the first burst start after the return. Any other
    # slipped verdict, or a slip counted at a UW, is a slip.
    if obs.slip_events:
        errors.append(f"{len(obs.slip_events)} slips counted at a unique word")
    starts = [sample for sample, t in obs.tokens if t["kind"] == TOK_START and sample > marks["back"]]
    first_start = min(starts) if starts else float("inf")
    slipped = [sample for sample, t in obs.tokens if t["kind"] == TOK_SLIPPED]
    unchecked = [sample for sample in slipped if sample <= first_start]
    if len(unchecked) > 1 or len(slipped) > len(unchecked):
        errors.append(f"{len(slipped)} slipped verdicts, {len(unchecked)} of them given at the restart")
    if not int(dut.fs_acq_locked.value):
        errors.append("frame sync not locked at the end")
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def short_gap_settling(dut):
    """A 48-symbol gap in a payload while the path is settling after a lock loss, the carrier lock
    held off by a threshold raised out of reach 300 symbols before the gap and put back 100 symbols
    after it. The noise goes on through the gap. The gap ends within GAP and PHASE_GAP of the last
    tracking lock, so the path resumes settling with no new search, and every burst from the first
    delivered one arrives whole, with erasures only under the gap. A gap much shorter than two
    detector windows is not tagged at all. The lock stays off for less than W, because a line with
    frame lock and no carrier lock is re-seeded after W, which restarts frame sync."""
    gap_after, gap_symbols, gap_offset, unlock_before, relock_after = 3800, 48, 30, 300, 100
    case = Case("short_gap_settling", QPSK, 0.05, 50.0, esn0_db=15.0, symbols=6000, seed=33)
    marks = {}

    def gap(channel, schedule):
        index = next(i for i, start in enumerate(schedule.burst_start) if start >= gap_after)
        start = schedule.burst_start[index] + tx.UW_LENGTH + tx.HEADER_SYMBOLS + gap_offset
        channel.add_blockage(channel.sample_count(start), channel.sample_count(start + gap_symbols)
                             - channel.sample_count(start))
        marks["burst"], marks["start"] = index, channel.sample_count(start)

    stimulus = edited_stimulus(case, gap)
    lock = pkg_layout.register_resets()["CARRIER_LOCK"]
    # PHASE_GAP as GAP (100 ticks of 16 symbols), so that the held timing phase is kept
    bench = PathBench(dut, stimulus, config(case, BLOCK_THRESHOLD=0xC0008000, PHASE_GAP=100), seed=case.seed)
    unlocked = config(case, BLOCK_THRESHOLD=0xC0008000, PHASE_GAP=100, CARRIER_LOCK=(lock & 0xFFFF) | 0x7FFF0000)
    states = []

    async def unlock():
        while bench.position < marks["start"] - 4 * unlock_before:
            await RisingEdge(dut.clk_i)
        bench.set_config(unlocked)
        while bench.position < marks["start"] + 4 * (gap_symbols + relock_after):
            await RisingEdge(dut.clk_i)
        bench.set_config(config(case, BLOCK_THRESHOLD=0xC0008000, PHASE_GAP=100))

    async def watch_states():
        state = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            now = int(dut.acq_stat_state.value)
            if now != state:
                states.append((bench.position, now))
                state = now

    await bench.start()
    cocotb.start_soon(watch_states())
    cocotb.start_soon(unlock())
    await bench.run(len(stimulus.re) + 20000)
    obs = bench.observed
    schedule = stimulus.schedule
    errors = []

    unlock_at = marks["start"] - 4 * unlock_before
    if not any(state == STATE_NAMES.index("TRACK") for sample, state in states if sample < unlock_at):
        errors.append("the path was not tracking before the lock threshold was raised")
    entered = [sample for sample, tag in obs.blocked if tag and sample > marks["start"] - 256]
    at_gap = [state for sample, state in states if sample <= marks["start"]]
    dut._log.info("gap at sample %d in burst %d, detector tag from sample %s, states %s", marks["start"],
                  marks["burst"], entered[:1], [(s, STATE_NAMES[x]) for s, x in states])
    if not entered:
        errors.append("the gap was not detected")
    if not at_gap or at_gap[-1] != STATE_NAMES.index("SETTLE"):
        errors.append("the path was not settling at the gap")
    after = [STATE_NAMES[state] for sample, state in states if sample > marks["start"]]
    if any(name in ("COLD", "WARM") for name in after):
        errors.append(f"states after the gap: {after}")

    result = check_tokens(obs.tokens, schedule)
    errors += result.errors
    if result.first_burst is None or result.first_burst >= marks["burst"]:
        errors.append(f"first burst delivered {result.first_burst}, gap in burst {marks['burst']}")
    elif result.bursts < len(schedule.bursts) - result.first_burst - 1:
        errors.append(f"{result.bursts} bursts whole of {len(schedule.bursts) - result.first_burst - 1}")
    delivered = delivered_bursts(obs.tokens)
    gap_key = (schedule.frames[schedule.bursts[marks["burst"]][0]].frame_count,
               schedule.bursts[marks["burst"]][1].header.b)
    # the tag widens by the detector window and the matched filter's span on each side
    erasure_limit = math.ceil((gap_symbols + 16 + 16 + 2) * 2 / 8) + 2
    for key, (_, erased, _) in sorted(delivered.items()):
        if erased and (key != gap_key or erased > erasure_limit):
            errors.append(f"burst {key}: {erased} bytes erased")
    if gap_key not in delivered:
        errors.append(f"burst {gap_key} under the gap not delivered")
    else:
        dut._log.info("burst %s under the gap: %d bytes erased, at most %d", gap_key, delivered[gap_key][1],
                      erasure_limit)
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
