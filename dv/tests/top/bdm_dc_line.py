import cocotb
import numpy as np

from bdm_bench import (Bench, RegisterAccess, decode_report, decoder_counter_errors, log_status, log_summary,
                       make_stimulus, model_esn0_db)
from bdm_cases import configure
from bdm_dc_drift import (AGC, CHECK_FROM_SYMBOL, CODEWORD_MARGIN, DC_SHIFT_FIELD, DEMAP, SLIPPED, TAIL_CODE,
                          TICK_CYCLES, TOTAL_FACTOR, model_expectations, settled_symbol, watch_line)
from bdm_frames import TimedScoreboard, log_output_times
from model.bglmodel import channel as chm
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

BPSK = tx.MOD_BPSK
QPSK = tx.MOD_QPSK
PSK8 = tx.MOD_8PSK

CODE_48 = tx.Code(48, 16, 1, 2)
CODE_96 = tx.Code(96, 32, 1, 2)
CODE_24 = tx.Code(24, 8, 1, 2)
RESET_DC_SHIFT = 14
DEMAP_CODE = 185

# The DC gears reach shift 14 after 16,380 samples (front-end notes, DC removal), and the loop's time
# constant there is 2^14 samples. Every case runs its checked frames to at least 2^(shift + 2) samples, so
# the estimate has had about three time constants at the register's shift before the last of them.
SETTLED_RUN_SAMPLES = 2 ** (RESET_DC_SHIFT + 2)


def burst_symbols(code, modulation):
    return tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(code.payload_bytes, modulation)


def line(k, code, modulation):
    """The k-th line of the burst rate in Rs: k over the UW-to-UW spacing."""
    return k / burst_symbols(code, modulation)


# BURST-RATE LINES AND CONTROLS
# The repeated UW and header put a mean at DC when the carrier lies on a line of the burst rate. At Es/N0 of
# 20 dB a QPSK symbol reads code 189 at its nominal point, and BPSK at 17 dB and 8PSK at 25.5 dB read 189 and
# 190, so DEMAP = 185 erases at 0.64 to 0.67 of the nominal distance, 3.3 to 3.6 noise standard deviations
# inside it. The controls put the carrier at DC, at 5e-5 Rs, half-way between two lines, and on the first
# line with the DC estimate held.
QPSK_48 = dict(modulation=QPSK, code=CODE_48, esn0_db=20.0, frames=24, m_acq_log2=2)
DC_LINE_CASES = {
    "line_qpsk_p1_s11": dict(QPSK_48, seed=11, carrier_rs=line(1, CODE_48, QPSK)),
    "line_qpsk_m1_s12": dict(QPSK_48, seed=12, carrier_rs=line(-1, CODE_48, QPSK)),
    "line_qpsk_p2_s13": dict(QPSK_48, seed=13, carrier_rs=line(2, CODE_48, QPSK)),
    "line_qpsk_96_p1_s14": dict(QPSK_48, seed=14, code=CODE_96, frames=16, carrier_rs=line(1, CODE_96, QPSK)),
    "line_qpsk_24_m1_s15": dict(QPSK_48, seed=15, code=CODE_24, frames=34, carrier_rs=line(-1, CODE_24, QPSK)),
    "line_bpsk_p1_s16": dict(QPSK_48, seed=16, modulation=BPSK, esn0_db=17.0, frames=16,
                             carrier_rs=line(1, CODE_48, BPSK)),
    "line_8psk_p1_s17": dict(QPSK_48, seed=17, modulation=PSK8, esn0_db=25.5, frames=30, m_acq_log2=3,
                             carrier_rs=line(1, CODE_48, PSK8)),
    "control_qpsk_dc_s21": dict(QPSK_48, seed=21, carrier_rs=0.0),
    "control_qpsk_p5e5_s22": dict(QPSK_48, seed=22, carrier_rs=5e-5),
    "control_qpsk_between_s23": dict(QPSK_48, seed=23, carrier_rs=line(1.5, CODE_48, QPSK)),
    "control_qpsk_held_p1_s24": dict(QPSK_48, seed=24, carrier_rs=line(1, CODE_48, QPSK), dc_shift=0),
}


class PlacedScoreboard(TimedScoreboard):
    """A frame whose every codeword failed goes to the later of two frames in time for it when its received
    bytes match that frame's data in more places, because the time alone puts it on the earlier one."""

    def matching_bytes(self, index, group):
        sent = self.schedule.frames[index].data
        return sum(a == b for cw, data in zip(group, sent) for a, b in zip(cw.data, data))

    def compatible(self, index, group):
        hits = super().compatible(index, group)
        if hits is None or not all(cw.failed for cw in group) or index + 1 >= len(self.schedule.frames):
            return hits
        if (super().compatible(index + 1, group) is not None
                and self.matching_bytes(index + 1, group) > self.matching_bytes(index, group)):
            return None
        return hits


def frame_starts(schedule):
    return {index: min(start for (f, _), start in zip(schedule.bursts, schedule.burst_start) if f == index)
            for index in range(len(schedule.frames))}


async def dc_line(dut, seed, modulation, code, esn0_db, frames, carrier_rs, m_acq_log2, dc_shift=RESET_DC_SHIFT):
    rng = np.random.default_rng([seed, 83])
    channel = dict(rolloff=0.20, esn0_db=esn0_db, frequency=carrier_rs,
                   clock_ppm=round(float(rng.uniform(-30, 30)), 1), phase=float(rng.uniform(-np.pi, np.pi)),
                   timing=float(rng.uniform(0, 1)), level=400.0)
    specs = [(code, [modulation] * code.depth)] * frames
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(TAIL_CODE, [modulation] * TAIL_CODE.depth)])
    if stimulus.clipped:
        raise AssertionError(f"stimulus: {stimulus.clipped} samples reach a rail")
    schedule = stimulus.schedule
    starts = frame_starts(schedule)
    checked = [index for index in range(frames) if starts[index] >= CHECK_FROM_SYMBOL]
    end_symbol = starts[frames]
    if end_symbol * chm.SAMPLES_PER_SYMBOL < SETTLED_RUN_SAMPLES:
        raise AssertionError(f"the checked frames end at symbol {end_symbol}, before sample {SETTLED_RUN_SAMPLES}")
    settled = settled_symbol(RESET_DC_SHIFT)
    erased, load, model_symbol_errors = model_expectations(stimulus, checked, DEMAP_CODE)
    model_total = sum(sum(erased[index]) for index in checked)
    model_failed = sum(value > code.p for index in checked for value in load[index])
    dut._log.info("seed %d: %s %.1f dB, %s, UW every %d symbols, carrier %+.4e Rs (%+.3f burst-rate lines), "
                  "%+.1f ppm, DEMAP %d, DC shift %d, M_acq %d; frames %d to %d checked (symbols %d to %d); the "
                  "model fed the same samples with no DC loop makes %d payload symbol errors there, fails %d "
                  "codewords and erases %d bytes (%.2f per codeword)", seed, tx.MOD_NAMES[modulation], esn0_db,
                  code, burst_symbols(code, modulation), carrier_rs,
                  carrier_rs * burst_symbols(code, modulation), channel["clock_ppm"], DEMAP_CODE, dc_shift,
                  1 << m_acq_log2, checked[0], checked[-1], starts[checked[0]], end_symbol - 1, model_symbol_errors,
                  model_failed, model_total, model_total / (len(checked) * code.codewords))
    checks = {index: sb.FrameCheck(strict=False) for index in range(len(schedule.frames))}

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20, m_acq_log2)
    assert await registers.write(DEMAP, DEMAP_CODE) == 0, "DEMAP write refused"
    if dc_shift != RESET_DC_SHIFT:
        agc, _ = await registers.read(AGC)
        agc = (agc & ~(0xF << DC_SHIFT_FIELD)) | (dc_shift << DC_SHIFT_FIELD)
        assert await registers.write(AGC, agc) == 0, "AGC write refused"
    polls = []
    watcher = cocotb.start_soon(watch_line(bench, registers, polls))
    bench.load(stimulus.words)
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)
    watcher.cancel()
    codewords = bench.codewords()
    packets = bench.reports()
    scoreboard = PlacedScoreboard(schedule, checks)
    scoreboard.compare(codewords, frames - 1)
    errors = bench.reset_errors + await decoder_counter_errors(registers, codewords)
    log_summary(dut, scoreboard, stimulus, bench)
    log_output_times(dut, scoreboard)
    await log_status(dut, registers)

    # every codeword decodes, erasures per codeword against the model
    seen_total = 0
    delivered = set()
    first_miss = None
    for index, group in scoreboard.matched:
        if index not in checked:
            continue
        delivered.add(index)
        seen = [cw.erasures for cw in group]
        seen_total += sum(seen)
        limits = [count + CODEWORD_MARGIN for count in erased[index]]
        failed = [c for c, cw in enumerate(group) if cw.failed]
        after = " (DC loop at its shift)" if starts[index] >= settled else ""
        dut._log.info("frame %d from symbol %d%s: erasures %s, limits %s (model %s), failed %s", index,
                      starts[index], after, seen, limits, erased[index], failed)
        where = f"frame {index} (from symbol {starts[index]})"
        for c, cw in enumerate(group):
            if cw.failed or cw.erasures > limits[c]:
                state = "failed" if cw.failed else "decoded"
                errors.append(f"{where} codeword {c}: {state} with {cw.erasures} erasures, the model erases "
                              f"{erased[index][c]} (limit {limits[c]}) and loads it with {load[index][c]} of "
                              f"{code.p}")
                first_miss = starts[index] if first_miss is None else first_miss
    for index in sorted(set(checked) - delivered):
        errors.append(f"frame {index} (from symbol {starts[index]}) was not delivered")
        first_miss = starts[index] if first_miss is None else min(first_miss, starts[index])
    limit = TOTAL_FACTOR * model_total + CODEWORD_MARGIN
    dut._log.info("erased bytes in the checked frames %d, model %d, limit %.0f; first frame that misses from "
                  "symbol %s", seen_total, model_total, limit, first_miss)
    if seen_total > limit:
        errors.append(f"{seen_total} erased bytes in the checked frames, the model {model_total}, limit {limit:.0f}")

    # verdicts of the checked bursts, and their Es/N0 beside the model's for the log
    where = {(schedule.frames[f].frame_count, burst.header.b): position
             for position, (f, burst) in enumerate(schedule.bursts) if f in checked}
    differences = []
    for packet in packets:
        fields = decode_report(packet)
        key = (fields["frame_count"], fields["b"])
        if fields["kind"] != 0 or key not in where:
            continue
        position = where[key]
        if fields["verdict"] == SLIPPED:
            errors.append(f"burst {key} (UW at symbol {schedule.burst_start[position]}): slipped")
        if schedule.burst_start[position] >= settled:
            differences.append(fields["esn0_db"] - model_esn0_db(stimulus, position))
    if differences:
        dut._log.info("Es/N0 reported less the model over %d bursts from symbol %d on: median %+.2f dB, lowest "
                      "%+.2f dB", len(differences), settled, float(np.median(differences)), min(differences))

    errors += scoreboard.errors
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def _register(name, arguments):
    async def test(dut):
        await dc_line(dut, **arguments)
    test.__name__ = test.__qualname__ = name
    test.__doc__ = (f"{tx.MOD_NAMES[arguments['modulation']]} {arguments['esn0_db']:.1f} dB, {arguments['code']}, "
                    f"carrier {arguments['carrier_rs']:+.3e} Rs, DEMAP = {DEMAP_CODE}: every codeword after the "
                    f"lock decodes, with erasures within the model's count on the same samples plus the margin.")
    globals()[name] = cocotb.test()(test)


for _name, _arguments in DC_LINE_CASES.items():
    _register(_name, _arguments)
