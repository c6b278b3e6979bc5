from dataclasses import dataclass, field

import cocotb
import numpy as np

from bdm_bench import (Bench, RegisterAccess, build_paths, decode_report, decoder_counter_errors, log_status,
                       log_summary, make_stimulus)
from bdm_cases import configure
from bdm_line_exit import second_path
from model.bglmodel import receiver as rx
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

QPSK, PSK8 = tx.MOD_QPSK, tx.MOD_8PSK

# REGISTERS (interface specification, Registers)
SEARCH = 0x018
PATH_STRIDE = 0x40
PATH_UW_MISSES = 0x124

TICK_CYCLES = 40
SLIPPED = 2
UW_THRESHOLD = 40  # FRAME[15:0] at reset
UW_WINDOW = 2  # the UW is searched within +-2 symbols of its expected end

# FLYWHEEL OVER TWO LOST UWS OF DIFFERENT MODULATIONS
# QPSK at 20 dB: four frames of RS(200,168) m = 2 D = 2, then a frame of RS(200,168) m = 8 D = 8, all QPSK
# but burst 3 in 8PSK, whose bursts 2 (QPSK) and 3 (8PSK) have 32 of their 64 UW symbols inverted,
# then two more frames of the first code and a short tail frame that closes the last one.
LEAD_CODE = tx.Code(200, 32, 2, 2)
LONG_CODE = tx.Code(200, 32, 8, 8)
TAIL_CODE = tx.Code(40, 8, 1, 2)
LONG_MODULATIONS = [QPSK, QPSK, QPSK, PSK8, QPSK, QPSK, QPSK, QPSK]
LONG_FRAME = 4
DAMAGED = (2, 3)  # bursts of the long frame
INVERTED = np.arange(0, 64, 2)  # UW symbols inverted in a damaged burst


@dataclass
class DamagedBurst(tx.Burst):
    """A burst sent with some of its UW symbols inverted."""

    inverted: np.ndarray = field(default_factory=lambda: INVERTED)

    def k(self):
        ks = super().k()
        ks[self.inverted] = (ks[self.inverted] + 4) % 8
        return ks


def damage_uws(schedule):
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        if frame_index == LONG_FRAME and burst.header.b in DAMAGED:
            schedule.bursts[position] = (frame_index, DamagedBurst(burst.header, burst.payload, burst.header_value))


def uw_peak(schedule, position):
    """Largest UW correlation magnitude of the sent symbols within the search window of a burst's UW."""
    ks = schedule.symbols_k()
    start = schedule.burst_start[position]
    correlation = np.abs(rx.uw_correlation(tx.k_to_complex(ks[start - UW_WINDOW:start + tx.UW_LENGTH + UW_WINDOW])))
    return float(np.max(correlation))


async def flywheel(dut, seed, carrier):
    paths = build_paths()
    rng = np.random.default_rng([seed, 53])
    channel = dict(rolloff=0.20, esn0_db=20.0, frequency=carrier, clock_ppm=0.0,
                   phase=float(rng.uniform(-np.pi, np.pi)), timing=float(rng.uniform(0, 1)), level=400.0)
    specs = [(LEAD_CODE, [QPSK] * LEAD_CODE.depth)] * 4 + [(LONG_CODE, LONG_MODULATIONS)]
    specs += [(LEAD_CODE, [QPSK] * LEAD_CODE.depth)] * 2
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(TAIL_CODE, [QPSK, QPSK])], edit=damage_uws)
    schedule = stimulus.schedule
    other = second_path(stimulus, channel, seed + 1000) if paths == 2 else None
    tail_index = len(specs)
    positions = {burst.header.b: position for position, (f, burst) in enumerate(schedule.bursts)
                 if f == LONG_FRAME}
    for b in DAMAGED:
        peak = uw_peak(schedule, positions[b])
        assert peak < UW_THRESHOLD, f"stimulus: damaged UW of burst {b} still correlates to {peak:.1f}"
    long_start = schedule.burst_start[positions[0]]
    dut._log.info("seed %d, %d paths, carrier %+.4f Rs: frame %d (%s) from symbol %d, UWs of bursts %s damaged "
                  "(at symbols %s), %d samples", seed, paths, carrier, LONG_FRAME, LONG_CODE, long_start, DAMAGED,
                  [schedule.burst_start[positions[b]] for b in DAMAGED], len(stimulus.words))

    # the first frame may go to the cold acquisition; the long frame loses bursts 2 and 3 whole
    checks = {0: sb.FrameCheck(strict=False), tail_index: sb.FrameCheck(strict=False)}
    checks[LONG_FRAME] = sb.FrameCheck(strict=True, exact=True,
                                       results=tx.expected_frame(schedule.frames[LONG_FRAME],
                                                                 missing_bursts=DAMAGED))

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    assert await registers.write(SEARCH, 0x0200_0002) == 0, "SEARCH write refused"
    watcher = cocotb.start_soon(bench.watch_path(registers))
    bench.load(stimulus.words, words_other=other)
    await bench.drain(4000, int(len(stimulus.words) * 1.2) + 20000)
    watcher.cancel()
    codewords = bench.codewords()
    packets = bench.reports()
    scoreboard = sb.Scoreboard(schedule, checks)
    scoreboard.compare(codewords, tail_index - 1)
    errors = bench.reset_errors + await decoder_counter_errors(registers, codewords)
    log_summary(dut, scoreboard, stimulus, bench)
    await log_status(dut, registers)

    # a report for every burst of the frames after the first, and none for the damaged bursts
    reported = {}
    for packet in packets:
        fields = decode_report(packet)
        if fields["kind"] == 0 and fields["beats"] == 4:
            reported.setdefault((fields["path"], fields["frame_count"], fields["b"]), []).append(fields)
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        if frame_index in (0, tail_index):
            continue
        key = (schedule.frames[frame_index].frame_count, burst.header.b)
        where = f"burst {burst.header.b} of frame {frame_index} (UW at symbol {schedule.burst_start[position]})"
        for path in range(paths):
            label = f"path {path} " if paths > 1 else ""
            found = reported.get((path,) + key, [])
            lost = frame_index == LONG_FRAME and burst.header.b in DAMAGED
            if lost and found:
                errors.append(f"{label}report for {where}, whose UW was damaged: {found[0]}")
            elif not lost and not found:
                errors.append(f"{label}no report for {where}")
            elif any(fields["verdict"] == SLIPPED for fields in found):
                errors.append(f"{label}{where} reported slipped")
    long_count = schedule.frames[LONG_FRAME].frame_count
    dut._log.info("bursts of frame %d reported: %s", LONG_FRAME, sorted({key[2] for key in reported
                                                                         if key[1] == long_count}))
    for path in range(paths):
        misses, _ = await registers.read(PATH_UW_MISSES + PATH_STRIDE * path)
        dut._log.info("path %d: UW misses %d", path, misses)
    # the scoreboard's errors last, as the long frame gives one per codeword
    errors += scoreboard.errors
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def flywheel_two_lost_uws(dut):
    """Bursts 2 (QPSK) and 3 (8PSK) of an eight-burst frame lose their UWs: the flywheel must find the UWs of
    bursts 4 to 7, and the frame decodes as the model gives it with bursts 2 and 3 lost."""
    await flywheel(dut, 5, 0.0213)
