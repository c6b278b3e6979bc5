import cocotb
import numpy as np

from bdm_bench import (Bench, RegisterAccess, decode_report, decoder_counter_errors, log_status, log_summary,
                       make_stimulus, model_esn0_db)
from bdm_cases import configure
from dc_carrier_cases import DC_SHORT_CASES
from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

# REGISTERS (interface specification, Registers)
SEARCH = 0x018
AGC = 0x014

TICK_CYCLES = 40
SEARCH_TWO_FRAMES = 0x0200_0002
VERIFIED = 0

# about 16,000 symbols of bursts, then tail frames of the same code that close the last checked one
STREAM_SYMBOLS = 16000
TAIL_FRAMES = 4
# frames that start after the cold budget and the first UW are checked
CHECK_FROM_SYMBOL = 3072
# The DC loop starts at shift 2 and reaches the register's shift (14 at reset) after about
# 2^(14 + 1) samples (interface specification, AGC).
DC_SETTLED_SYMBOL = 8192
# The report's Es/N0 is the M2M4 estimate over the burst's payload (interface specification, Report
# stream), here 8 to 24 symbols, so one estimate spreads by several dB. The median of the differences
# between the block and the model fed the same samples is held to the 1 dB that the longer bursts of the
# other top-level tests meet per burst.
ESN0_MEDIAN_TOLERANCE_DB = 1.0
# the model's M2M4 over so few symbols can find no noise; such bursts are left out of the median
ESN0_MODEL_CEILING_DB = 60.0


def model_results(stimulus, frames):
    """Expected decoder output of each frame from hard decisions on the floating-point model's symbols (the
    channel's own carrier and timing, no DC loop), and the model's count of failed codewords."""
    schedule = stimulus.schedule
    re, im = chm.unpack_samples(stimulus.words)
    count = schedule.symbol_count() - 20
    stimulus.genie = rx.genie_symbols(re + 1j * im, stimulus.channel, count)
    r = stimulus.genie
    errors = {index: {} for index in frames}
    symbol_errors = 0
    for position, (index, burst) in enumerate(schedule.bursts):
        if index not in frames:
            continue
        start = schedule.burst_start[position] + tx.UW_LENGTH + tx.HEADER_SYMBOLS
        symbols = tx.payload_symbol_count(len(burst.payload), burst.modulation)
        decided = np.round(np.angle(r[start:start + symbols]) / (np.pi / 4)).astype(int) % 8
        sent = tx.payload_to_k(burst.payload, burst.modulation)
        symbol_errors += int(np.sum(tx.slice_k(decided, burst.modulation) != sent))
        received = tx.k_to_payload(tx.slice_k(decided, burst.modulation), burst.modulation, len(burst.payload))
        size = len(burst.payload)
        for byte, (got, was) in enumerate(zip(received, burst.payload)):
            if got != was:
                errors[index][burst.header.b * size + byte] = got
    results = {index: tx.expected_frame(schedule.frames[index], errors=errors[index]) for index in frames}
    failed = sum(result.failed for index in frames for result in results[index])
    return results, failed, symbol_errors


async def dc_short(dut, seed, modulation, code, carrier, esn0_db, clock_ppm):
    rng = np.random.default_rng([seed, 71])
    channel = dict(rolloff=0.20, esn0_db=esn0_db, frequency=carrier, clock_ppm=clock_ppm,
                   phase=float(rng.uniform(-np.pi, np.pi)), timing=float(rng.uniform(0, 1)), level=400.0)
    burst_symbols = tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(code.payload_bytes, modulation)
    frames = -(-STREAM_SYMBOLS // (burst_symbols * code.depth))
    specs = [(code, [modulation] * code.depth)] * frames
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(code, [modulation] * code.depth)] * TAIL_FRAMES)
    if stimulus.clipped:
        raise AssertionError(f"stimulus: {stimulus.clipped} samples reach a rail")
    schedule = stimulus.schedule
    starts = {index: min(start for (f, _), start in zip(schedule.bursts, schedule.burst_start) if f == index)
              for index in range(len(schedule.frames))}
    checked = [index for index in range(frames) if starts[index] >= CHECK_FROM_SYMBOL]
    results, model_failed, model_symbol_errors = model_results(stimulus, checked)
    checks = {index: sb.FrameCheck(strict=False) for index in range(len(schedule.frames)) if index not in checked}
    for index in checked:
        checks[index] = sb.FrameCheck(strict=True, results=results[index])
    dut._log.info("seed %d: %s RS(%d,%d) m=%d D=%d, %d payload symbols, %d symbols between UWs, Es/N0 %.0f dB at "
                  "%+.2e Rs, %+.1f ppm; frames %d to %d checked; the model fed the same samples makes %d payload "
                  "symbol errors and fails %d codewords there", seed, tx.MOD_NAMES[modulation], code.n, code.k, code.m,
                  code.depth, burst_symbols - tx.UW_LENGTH - tx.HEADER_SYMBOLS, burst_symbols, esn0_db, carrier,
                  clock_ppm, checked[0], checked[-1], model_symbol_errors, model_failed)

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    assert await registers.write(SEARCH, SEARCH_TWO_FRAMES) == 0, "SEARCH write refused"
    agc, _ = await registers.read(AGC)
    watcher = cocotb.start_soon(bench.watch_path(registers))
    bench.load(stimulus.words)
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)
    watcher.cancel()
    codewords = bench.codewords()
    packets = bench.reports()
    scoreboard = sb.Scoreboard(schedule, checks)
    scoreboard.compare(codewords, frames - 1)
    errors = bench.reset_errors + await decoder_counter_errors(registers, codewords)
    log_summary(dut, scoreboard, stimulus, bench)
    await log_status(dut, registers)
    dut._log.info("AGC %#010x (DC loop shift %d)", agc, (agc >> 20) & 0xF)

    # failed codewords against the model
    seen_failed = sum(cw.failed for index, group in scoreboard.matched if index in checked for cw in group)
    settled_failed = sum(cw.failed for index, group in scoreboard.matched
                         if index in checked and starts[index] >= DC_SETTLED_SYMBOL for cw in group)
    dut._log.info("failed codewords in the checked frames %d (%d from symbol %d on, the DC loop settled), model %d",
                  seen_failed, settled_failed, DC_SETTLED_SYMBOL, model_failed)
    if seen_failed > model_failed:
        errors.append(f"{seen_failed} failed codewords in the checked frames ({settled_failed} from symbol "
                      f"{DC_SETTLED_SYMBOL} on), the model {model_failed}")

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
        if fields["verdict"] != VERIFIED:
            errors.append(f"burst {key} (UW at symbol {symbol}): verdict {fields['verdict']}, expected verified")
        expected = model_esn0_db(stimulus, position)
        if expected < ESN0_MODEL_CEILING_DB:
            differences.append((fields["esn0_db"] - expected, symbol, fields["esn0_db"], expected))
    for position in sorted(set(where.values()) - reported):
        errors.append(f"no report for the burst with its UW at symbol {schedule.burst_start[position]}")
    if not differences:
        errors.append("no report of a checked burst to compare with the model's Es/N0")
    else:
        values = np.array([d[0] for d in differences])
        median = float(np.median(values))
        settled = [d[0] for d in differences if d[1] >= DC_SETTLED_SYMBOL]
        worst = min(differences)
        dut._log.info("Es/N0 reported less the model over %d bursts: median %+.2f dB (%+.2f dB from symbol %d on), "
                      "mean %+.2f dB, lowest %+.2f dB (burst at symbol %d: %.2f dB, model %.2f dB)", len(values),
                      median, float(np.median(settled)) if settled else float("nan"), DC_SETTLED_SYMBOL,
                      float(np.mean(values)), *worst)
        if abs(median) > ESN0_MEDIAN_TOLERANCE_DB:
            errors.append(f"reported Es/N0 {median:+.2f} dB from the model's on the same samples (median over "
                          f"{len(values)} bursts, {float(np.median(settled)) if settled else float('nan'):+.2f} dB "
                          f"from symbol {DC_SETTLED_SYMBOL} on), limit {ESN0_MEDIAN_TOLERANCE_DB} dB; channel "
                          f"{esn0_db} dB")
    errors += scoreboard.errors
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def _register(name, arguments):
    seed, modulation, code, carrier, esn0_db, _ = arguments

    async def test(dut):
        await dc_short(dut, *arguments)
    test.__name__ = test.__qualname__ = name
    test.__doc__ = (f"{tx.MOD_NAMES[modulation]} RS({code.n},{code.k}) m={code.m} at {esn0_db:.0f} dB and "
                    f"{carrier:+.2e} Rs, seed {seed}: the codewords decode and the reported Es/N0 follows the model.")
    globals()[name] = cocotb.test()(test)


for _name, _arguments in DC_SHORT_CASES.items():
    _register(_name, _arguments)
