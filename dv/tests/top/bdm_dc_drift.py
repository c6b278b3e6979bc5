import cocotb
import numpy as np

from bdm_bench import (Bench, RegisterAccess, decode_report, decoder_counter_errors, log_status, log_summary,
                       make_stimulus, model_esn0_db)
from bdm_cases import configure
from bdm_frames import TimedScoreboard, log_output_times
from dc_drift_cases import DC_DRIFT_CASES, PSK8
from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

# REGISTERS (interface specification, Registers)
AGC = 0x014
SEARCH = 0x018
DEMAP = 0x038
PATH_STATE = 0x100
PATH_FCW = 0x104
PATH_INTEGRATOR = 0x108

TICK_CYCLES = 40
SYMBOLS_PER_TICK = TICK_CYCLES / chm.SAMPLES_PER_SYMBOL
SEARCH_TWO_FRAMES = 0x0200_0002
DC_SHIFT_FIELD = 20
SLIPPED = 2
FCW_PER_RS = 2.0**30

CODE = tx.Code(48, 16, 1, 2)
TAIL_CODE = tx.Code(40, 10, 1, 2)  # k differs from the checked code's
# The cases keep the derotator FCW outside [-2^20, 2^20), 9.8e-4 Rs, so that the carrier loop integrator
# holds the carrier's distance from the FCW, and a frame is checked when the carrier lies within as much of
# the band centre (DC unless a case names another) over every symbol of the frame, from the first UW after
# the cold acquisition budget on.
SLOW_FCW = 2**20
NEAR_DC_RS = SLOW_FCW / FCW_PER_RS
CHECK_FROM_SYMBOL = 3072
# With DEMAP set, erasures per codeword follow the model fed the same samples within the margins of
# test_dc_carrier: the model's count plus 6 per codeword, and twice the model's count plus 6 over the
# checked frames.
CODEWORD_MARGIN = 6
TOTAL_FACTOR = 2.0
# The reported Es/N0 is the M2M4 estimate over a payload (interface specification, Report stream), which
# sees the symbol magnitudes alone, so a bias in the samples shows there and the carrier loop's phase
# noise does not. The median over the checked bursts, less the model's on the same samples, must lie
# within the implementation loss of the requirements (0.5 dB).
ESN0_LOSS_DB = 0.5


def settled_symbol(dc_shift):
    """The DC loop reaches the register's shift after about 2^(shift + 1) samples (interface specification,
    AGC)."""
    return 2 ** (dc_shift + 1) // chm.SAMPLES_PER_SYMBOL


def near_dc_frames(stimulus, frames, settled, centre=0.0):
    """Frames below frames (the tail frames follow) whose every symbol has the carrier within NEAR_DC_RS of
    centre (Rs), from symbol settled on."""
    schedule = stimulus.schedule
    channel = stimulus.channel
    spans = {}
    for (index, burst), start in zip(schedule.bursts, schedule.burst_start):
        first, last = spans.get(index, (start, start))
        spans[index] = (min(first, start), max(last, start + burst.symbol_count() - 1))
    checked = []
    for index, (first, last) in sorted(spans.items()):
        if index >= frames or first < max(CHECK_FROM_SYMBOL, settled):
            continue
        samples = channel.sample_of_symbol(np.arange(first, last + 1))
        if np.all(np.abs(channel.frequency_at(samples) - centre) <= NEAR_DC_RS):
            checked.append(index)
    return checked


def payload_spans(schedule, count):
    """(position, frame index, burst, first payload symbol, payload symbols) of the bursts that end before count."""
    spans = []
    for position, (index, burst) in enumerate(schedule.bursts):
        start = schedule.burst_start[position] + tx.UW_LENGTH + tx.HEADER_SYMBOLS
        symbols = tx.payload_symbol_count(len(burst.payload), burst.modulation)
        if start + symbols <= count:
            spans.append((position, index, burst, start, symbols))
    return spans


def model_expectations(stimulus, frames, demap):
    """From the floating-point model fed the same samples (the channel's own carrier, drift and timing, no DC
    loop), per codeword of each frame: the bytes erased at DEMAP, and the decoder's load 2 e + f with e the
    bytes that the model's hard decisions, sliced on the payload's own constellation, get wrong and f the
    erased ones."""
    schedule = stimulus.schedule
    re, im = chm.unpack_samples(stimulus.words)
    count = schedule.symbol_count() - 40
    stimulus.genie = rx.genie_symbols(re + 1j * im, stimulus.channel, count)
    r = stimulus.genie
    modulations = []
    previous = schedule.bursts[0][1].modulation
    for _, burst in schedule.bursts:
        modulations += rx.section_modulations(previous, burst.modulation, 0,
                                              tx.payload_symbol_count(len(burst.payload), burst.modulation))
        previous = burst.modulation
    codes = rx.weighted_reliabilities(r, modulations[:count])
    erased = {index: [0] * schedule.frames[index].code.codewords for index in frames}
    load = {index: [0] * schedule.frames[index].code.codewords for index in frames}
    symbol_errors = 0
    for _, index, burst, start, symbols in payload_spans(schedule, count):
        if index not in frames:
            continue
        code = schedule.frames[index].code
        size = code.payload_bytes
        low = rx.byte_reliabilities(codes[start:start + symbols], burst.modulation, size) < demap
        decided, _ = rx.decide(np.angle(r[start:start + symbols]), burst.modulation)
        symbol_errors += int(np.sum(decided != tx.payload_to_k(burst.payload, burst.modulation)))
        received = tx.k_to_payload(decided, burst.modulation, size)
        for byte in range(size):
            codeword, _ = tx.frame_position(burst.header.b * size + byte, code.codewords)
            if low[byte]:
                erased[index][codeword] += 1
                load[index][codeword] += 1
            elif received[byte] != burst.payload[byte]:
                load[index][codeword] += 2
    return erased, load, symbol_errors


def frame_carrier(stimulus, index):
    schedule = stimulus.schedule
    first = min(start for (f, _), start in zip(schedule.bursts, schedule.burst_start) if f == index)
    return first, float(stimulus.channel.frequency_at(stimulus.channel.sample_of_symbol(first)))


def path_address(path, offset):
    return 0x40 * path + offset


def signed32(value):
    return value - (1 << 32) if value & 0x8000_0000 else value


async def watch_line(bench, registers, seen, period=8192):
    """PATH_STATE and PATH_FCW of every path, with the sample position, and their changes in the case log."""
    previous = {}
    while True:
        await bench.wait_cycles(period)
        if not int(bench.dut.rst_ni.value):
            continue
        for path in range(bench.paths):
            state, _ = await registers.read(path_address(path, PATH_STATE))
            fcw, _ = await registers.read(path_address(path, PATH_FCW))
            integrator, _ = await registers.read(path_address(path, PATH_INTEGRATOR))
            fcw, integrator = signed32(fcw), signed32(integrator)
            seen.append((bench.position, path, state, fcw))
            if (state & 0x77, fcw) != previous.get(path):
                bench.dut._log.info("sample %d: path %d PATH_STATE %#06x, FCW %+.3e Rs, integrator %+.3e Rs",
                                    bench.position, path, state, fcw / FCW_PER_RS, integrator / FCW_PER_RS)
                previous[path] = (state & 0x77, fcw)


async def dc_drift(dut, seed, modulation, esn0_db, start_rs, rate_rs, symbols, m_acq_log2, dc_shift, demap,
                   lead_frames=0, centre_rs=0.0):
    rng = np.random.default_rng([seed, 79])
    channel = dict(rolloff=0.20, esn0_db=esn0_db, frequency=start_rs, drift=-rate_rs * SYMBOLS_PER_TICK,
                   ticks_per_sample=1 / TICK_CYCLES, clock_ppm=round(float(rng.uniform(-30, 30)), 1),
                   phase=float(rng.uniform(-np.pi, np.pi)), timing=float(rng.uniform(0, 1)), level=400.0)
    burst_symbols = tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(CODE.payload_bytes, modulation)
    frames = -(-symbols // (burst_symbols * CODE.depth))
    specs = ([(CODE, [PSK8] * CODE.depth)] * lead_frames
             + [(CODE, [modulation] * CODE.depth)] * (frames - lead_frames))
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(TAIL_CODE, [modulation] * 2)])
    if stimulus.clipped:
        raise AssertionError(f"stimulus: {stimulus.clipped} samples reach a rail")
    schedule = stimulus.schedule
    checked = near_dc_frames(stimulus, frames, settled_symbol(dc_shift), centre_rs)
    if not checked:
        raise AssertionError(f"no frame of the stimulus has the carrier within {NEAR_DC_RS:.1e} Rs of "
                             f"{centre_rs:+.2e} Rs")
    erased, load, model_symbol_errors = model_expectations(stimulus, checked, demap)
    model_failed = sum(value > CODE.p for index in checked for value in load[index])
    model_total = sum(sum(erased[index]) for index in checked)
    first, first_rs = frame_carrier(stimulus, checked[0])
    last, last_rs = frame_carrier(stimulus, checked[-1])
    dut._log.info("seed %d: %s %.0f dB after %d frames of 8PSK, carrier %+.2e Rs moving %+.1e Rs per symbol, "
                  "%+.1f ppm, DC shift %d, DEMAP %d, M_acq %d; frames %d to %d checked (symbols %d to %d, carrier "
                  "%+.2e to %+.2e Rs); the model fed the same samples makes %d payload symbol errors there, fails %d "
                  "codewords and erases %d bytes", seed, tx.MOD_NAMES[modulation], esn0_db, lead_frames, start_rs,
                  -rate_rs, channel["clock_ppm"], dc_shift, demap, 1 << m_acq_log2, checked[0], checked[-1], first,
                  last, first_rs, last_rs, model_symbol_errors, model_failed, model_total)
    # Every frame is matched loosely, and the checked ones are judged below against the model, because a
    # codeword whose load in the model lies near p may fail in the block as well.
    checks = {index: sb.FrameCheck(strict=False) for index in range(len(schedule.frames))}

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20, m_acq_log2)
    assert await registers.write(SEARCH, SEARCH_TWO_FRAMES) == 0, "SEARCH write refused"
    assert await registers.write(DEMAP, demap) == 0, "DEMAP write refused"
    agc, _ = await registers.read(AGC)
    agc = (agc & ~(0xF << DC_SHIFT_FIELD)) | (dc_shift << DC_SHIFT_FIELD)
    assert await registers.write(AGC, agc) == 0, "AGC write refused"
    line = []
    watcher = cocotb.start_soon(watch_line(bench, registers, line))
    bench.load(stimulus.words)
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)
    watcher.cancel()
    codewords = bench.codewords()
    packets = bench.reports()
    scoreboard = TimedScoreboard(schedule, checks)
    scoreboard.compare(codewords, checked[-1])
    errors = bench.reset_errors + await decoder_counter_errors(registers, codewords)
    log_summary(dut, scoreboard, stimulus, bench)
    log_output_times(dut, scoreboard)
    await log_status(dut, registers)

    # the case needs the FCW 9.8e-4 Rs or more from DC while the checked frames pass
    first_sample = int(stimulus.channel.sample_of_symbol(first))
    last_sample = int(stimulus.channel.sample_of_symbol(last + burst_symbols * CODE.depth))
    during = [poll for poll in line if first_sample <= poll[0] <= last_sample]
    inside = [poll for poll in during if -SLOW_FCW <= poll[3] < SLOW_FCW]
    if {poll[1] for poll in during} != set(range(bench.paths)):
        errors.append("no poll of PATH_FCW of every path fell in the checked frames")
    elif inside:
        position, path, _, fcw = inside[0]
        errors.append(f"precondition: path {path} PATH_FCW {fcw / FCW_PER_RS:+.3e} Rs at sample {position} lies "
                      f"within 9.8e-4 Rs of DC, so the case does not test a carrier near DC with the "
                      f"FCW away from it")
    not_tracking = [(position, path, hex(state)) for position, path, state, _ in during if state & 0x7 != 4]
    if not_tracking:
        dut._log.info("PATH_STATE not tracking in the checked frames at (sample, path, state) %s", not_tracking[:8])

    # failures and erasures per codeword against the model
    seen_total = 0
    delivered = set()
    for index, group in scoreboard.matched:
        start, carrier = frame_carrier(stimulus, index)
        seen = [cw.erasures for cw in group]
        corrected = [cw.corrected for cw in group]
        failed = [c for c, cw in enumerate(group) if cw.failed]
        if index not in checked:
            dut._log.info("frame %d from symbol %d, carrier %+.2e Rs (not checked): erasures %s, corrected %s, "
                          "failed %s", index, start, carrier, seen, corrected, failed)
            continue
        delivered.add(index)
        seen_total += sum(seen)
        dut._log.info("frame %d from symbol %d, carrier %+.2e Rs: erasures %s (model %s), corrected %s, failed %s, "
                      "load 2e+f in the model %s", index, start, carrier, seen, erased[index], corrected, failed,
                      load[index])
        where = f"frame {index} (from symbol {start}, carrier {carrier:+.2e} Rs)"
        for c, cw in enumerate(group):
            if cw.failed and load[index][c] + CODEWORD_MARGIN <= CODE.p:
                errors.append(f"{where} codeword {c}: failed with {cw.erasures} erasures, the model decodes it "
                              f"with {erased[index][c]} erasures and a load of {load[index][c]}")
            elif demap and cw.erasures > erased[index][c] + CODEWORD_MARGIN:
                errors.append(f"{where} codeword {c}: {cw.erasures} erasures, the model {erased[index][c]} "
                              f"(limit {erased[index][c] + CODEWORD_MARGIN})")
    for index in sorted(set(checked) - delivered):
        errors.append(f"frame {index} (from symbol {frame_carrier(stimulus, index)[0]}) was not delivered")
    if demap:
        limit = TOTAL_FACTOR * model_total + CODEWORD_MARGIN
        dut._log.info("erased bytes in the checked frames %d, model %d, limit %.0f", seen_total, model_total, limit)
        if seen_total > limit:
            errors.append(f"{seen_total} erased bytes in the checked frames, the model {model_total}, "
                          f"limit {limit:.0f}")

    # reports of the checked bursts: verdict and Es/N0 against the model
    where = {(schedule.frames[f].frame_count, burst.header.b): position
             for position, (f, burst) in enumerate(schedule.bursts) if f in checked}
    differences = []
    reported = set()
    for packet in packets:
        fields = decode_report(packet)
        key = (fields["frame_count"], fields["b"])
        if fields["kind"] != 0 or key not in where:
            continue
        position = where[key]
        reported.add(position)
        symbol = schedule.burst_start[position]
        if fields["verdict"] == SLIPPED:
            errors.append(f"burst {key} (UW at symbol {symbol}): slipped")
        differences.append(fields["esn0_db"] - model_esn0_db(stimulus, position))
    for position in sorted(set(where.values()) - reported):
        errors.append(f"no report for the burst with its UW at symbol {schedule.burst_start[position]}")
    if differences:
        median = float(np.median(differences))
        dut._log.info("Es/N0 reported less the model over %d checked bursts: median %+.2f dB, mean %+.2f dB, "
                      "lowest %+.2f dB", len(differences), median, float(np.mean(differences)), min(differences))
        if median < -ESN0_LOSS_DB:
            errors.append(f"reported Es/N0 {median:+.2f} dB from the model's on the same samples (median over "
                          f"{len(differences)} bursts with the carrier within {NEAR_DC_RS:.1e} Rs of "
                          f"{centre_rs:+.2e} Rs), limit -{ESN0_LOSS_DB} dB; channel {esn0_db} dB")
    else:
        errors.append("no report of a checked burst to compare with the model's Es/N0")
    errors += scoreboard.errors
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def _register(name, arguments):
    async def test(dut):
        await dc_drift(dut, **arguments)
    test.__name__ = test.__qualname__ = name
    if arguments["rate_rs"]:
        carrier = f"carrier from {arguments['start_rs']:+.1e} Rs at {-arguments['rate_rs']:+.1e} Rs per symbol"
    elif arguments.get("centre_rs"):
        carrier = f"carrier on the burst-rate line at {arguments['start_rs']:+.2e} Rs"
    else:
        carrier = f"carrier at {arguments['start_rs']:+.1e} Rs on a cold line away from it"
    test.__doc__ = (f"{tx.MOD_NAMES[arguments['modulation']]} {arguments['esn0_db']:.0f} dB, {carrier}, DC shift "
                    f"{arguments['dc_shift']}: with the FCW 9.8e-4 Rs or more from DC, the codewords decode "
                    f"as the model's and the reported Es/N0 follows the model.")
    globals()[name] = cocotb.test()(test)


for _name, _arguments in DC_DRIFT_CASES.items():
    _register(_name, _arguments)
