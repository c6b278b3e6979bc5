import cocotb
import numpy as np
from scipy.stats import norm

from bdm_bench import (Bench, RegisterAccess, decode_report, decoder_counter_errors, log_status, log_summary,
                       make_stimulus)
from bdm_cases import configure
from bdm_frames import TimedScoreboard, log_output_times
from dc_carrier_cases import DC_CARRIER_CASES
from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

QPSK = tx.MOD_QPSK

# REGISTERS (interface specification, Registers)
SEARCH = 0x018
DEMAP = 0x038
AGC = 0x014

TICK_CYCLES = 40
DEMAP_CODE = 185
SLIPPED = 2

# QPSK at 20 dB, RS(48,32) m = 1 D = 2, 24 frames and a short tail frame that closes the last one
CODE = tx.Code(48, 16, 1, 2)
TAIL_CODE = tx.Code(40, 10, 1, 2)  # k differs from the checked code's
FRAMES = 24
ESN0_DB = 20.0
# frames that start after the cold budget and the first UW are checked
CHECK_FROM_SYMBOL = 3072
# The DC loop starts at shift 2 and reaches the register's shift (14 at reset) after about
# 2^(14 + 1) samples (interface specification, AGC).
DC_SETTLED_SYMBOL = 8192

# Reliability (interface specification): code 128 + 8 log2(LLR), rounded, with LLR = d sin(pi/M) 2A/sigma^2.
# A QPSK symbol at its nominal point reads LLR = A^2/sigma^2 = 2 Es/N0 (code 189 at 20 dB), and a code below
# DEMAP is an LLR below 2^((DEMAP - 0.5 - 128)/8), a distance to the boundary below that share of nominal
# (0.668 for 185). The nominal distance A sin(pi/4) is sqrt(Es/N0) noise standard deviations per dimension
# (10 at 20 dB), and the noise moves the distance to either of the symbol's two boundaries. With an exact
# estimate of A and sigma that erases 9e-4 of the symbols and 0.17 bytes of a 48-byte codeword. The
# running estimate over about 64 symbols spreads the bound, which raises the rate, so the test takes its
# expected counts from the model fed the same samples and logs this figure beside them.
LLR_NOMINAL = 2 * 10 ** (ESN0_DB / 10)
SHARE = 2 ** ((DEMAP_CODE - 0.5 - 128) / 8) / LLR_NOMINAL
SIGMAS = (1 - SHARE) * np.sqrt(LLR_NOMINAL / 2)
SYMBOL_ERASURE = 2 * norm.sf(SIGMAS)
BYTE_ERASURE = 1 - (1 - SYMBOL_ERASURE) ** 4
# Per codeword the block may erase at most the model's count plus a margin, and over the run at most
# twice the model's count plus the margin, for the loop's phase noise and the block's own estimate. With
# the DC loop off (AGC[23:20] = 0) the block came within 4 bytes of the model per codeword at seeds 1 and 2.
CODEWORD_MARGIN = 6
TOTAL_FACTOR = 2.0


def model_erasures(stimulus, count):
    """Erased bytes per codeword of each frame from the floating-point model fed the same samples: the
    channel's own carrier and timing (no DC loop), the running estimate through the whole stream and
    DEMAP applied per symbol."""
    schedule = stimulus.schedule
    re, im = chm.unpack_samples(stimulus.words)
    r = rx.genie_symbols(re + 1j * im, stimulus.channel, count)
    modulations = []
    previous = QPSK
    for _, burst in schedule.bursts:
        modulations += rx.section_modulations(previous, burst.modulation, 0,
                                              tx.payload_symbol_count(len(burst.payload), burst.modulation))
        previous = burst.modulation
    codes = rx.weighted_reliabilities(r, modulations[:count])
    erased = {}
    for position, (index, burst) in enumerate(schedule.bursts):
        start = schedule.burst_start[position] + tx.UW_LENGTH + tx.HEADER_SYMBOLS
        symbols = tx.payload_symbol_count(len(burst.payload), burst.modulation)
        if start + symbols > count:
            continue
        frame = schedule.frames[index]
        size = frame.code.payload_bytes
        low = rx.byte_reliabilities(codes[start:start + symbols], burst.modulation, size) < DEMAP_CODE
        per = erased.setdefault(index, [0] * frame.code.codewords)
        for byte in np.flatnonzero(low):
            codeword, _ = tx.frame_position(burst.header.b * size + int(byte), frame.code.codewords)
            per[codeword] += 1
    return erased


async def dc_carrier(dut, seed, carrier, clock_ppm):
    rng = np.random.default_rng([seed, 61])
    channel = dict(rolloff=0.20, esn0_db=ESN0_DB, frequency=carrier, clock_ppm=clock_ppm,
                   phase=float(rng.uniform(-np.pi, np.pi)), timing=float(rng.uniform(0, 1)), level=400.0)
    specs = [(CODE, [QPSK] * CODE.depth)] * FRAMES
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(TAIL_CODE, [QPSK, QPSK])])
    schedule = stimulus.schedule
    starts = {index: min(start for (f, _), start in zip(schedule.bursts, schedule.burst_start) if f == index)
              for index in range(FRAMES + 1)}
    checked = [index for index in range(FRAMES) if starts[index] >= CHECK_FROM_SYMBOL]
    checks = {index: sb.FrameCheck(strict=False) for index in range(FRAMES + 1) if index not in checked}
    model = model_erasures(stimulus, schedule.symbol_count() - 40)
    model_total = sum(sum(model[index]) for index in checked)
    dut._log.info("seed %d: QPSK %.0f dB at %+.2e Rs, %+.1f ppm, DEMAP %d; frames %d to %d checked; a symbol is "
                  "erased below %.3f of its nominal distance (%.2f sigma), %.2e per symbol, %.2e per byte, %.2f per "
                  "codeword; the model fed the same samples erases %d bytes in the checked frames (%.2f per "
                  "codeword)", seed, ESN0_DB, carrier, clock_ppm, DEMAP_CODE, checked[0], checked[-1],
                  SHARE, SIGMAS, SYMBOL_ERASURE, BYTE_ERASURE, CODE.n * BYTE_ERASURE, model_total,
                  model_total / (len(checked) * CODE.codewords))

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    assert await registers.write(SEARCH, 0x0200_0002) == 0, "SEARCH write refused"
    assert await registers.write(DEMAP, DEMAP_CODE) == 0, "DEMAP write refused"
    agc, _ = await registers.read(AGC)
    watcher = cocotb.start_soon(bench.watch_path(registers))
    bench.load(stimulus.words)
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)
    watcher.cancel()
    codewords = bench.codewords()
    packets = bench.reports()
    scoreboard = TimedScoreboard(schedule, checks)
    scoreboard.compare(codewords, FRAMES - 1)
    errors = bench.reset_errors + await decoder_counter_errors(registers, codewords)
    log_summary(dut, scoreboard, stimulus, bench)
    log_output_times(dut, scoreboard)
    await log_status(dut, registers)
    dut._log.info("AGC %#010x (DC loop shift %d)", agc, (agc >> 20) & 0xF)

    # erasures per codeword against the model
    seen_total = 0
    for index, group in scoreboard.matched:
        if index not in checked:
            continue
        seen = [cw.erasures for cw in group]
        seen_total += sum(seen)
        failed = [c for c, cw in enumerate(group) if cw.failed]
        after = " (DC loop settled)" if starts[index] >= DC_SETTLED_SYMBOL else ""
        dut._log.info("frame %d from symbol %d%s: erasures %s, model %s", index, starts[index], after, seen,
                      model[index])
        for c, (count, expected) in enumerate(zip(seen, model[index])):
            if c in failed or count > expected + CODEWORD_MARGIN:
                errors.append(f"frame {index} (from symbol {starts[index]}) codeword {c}: "
                              f"{'failed, ' if c in failed else ''}{count} erasures, the model {expected} "
                              f"(limit {expected + CODEWORD_MARGIN})")
    limit = TOTAL_FACTOR * model_total + CODEWORD_MARGIN
    dut._log.info("erased bytes in the checked frames %d, model %d, limit %.0f", seen_total, model_total, limit)
    if seen_total > limit:
        errors.append(f"{seen_total} erased bytes in the checked frames, the model {model_total}, limit {limit:.0f}")
    counts = {schedule.frames[index].frame_count for index in checked}
    slipped = [decode_report(packet) for packet in packets]
    slipped = [(fields["frame_count"], fields["b"]) for fields in slipped
               if fields["verdict"] == SLIPPED and fields["frame_count"] in counts]
    if slipped:
        errors.append(f"slipped bursts (frame count, b) {slipped}")
    errors += scoreboard.errors
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def _register(name, arguments):
    async def test(dut):
        await dc_carrier(dut, *arguments)
    test.__name__ = test.__qualname__ = name
    test.__doc__ = (f"QPSK 20 dB at {arguments[1]:+.2e} Rs, DEMAP = 185, seed {arguments[0]}: no codeword fails and "
                    f"the erasures follow the model.")
    globals()[name] = cocotb.test()(test)


for _name, _arguments in DC_CARRIER_CASES.items():
    _register(_name, _arguments)
