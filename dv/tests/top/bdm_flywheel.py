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

BPSK, QPSK, PSK8 = tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_8PSK

# REGISTERS (interface specification, Registers)
SEARCH = 0x018
PATH_STRIDE = 0x40
PATH_UW_MISSES = 0x124

TICK_CYCLES = 40
SLIPPED = 2
UW_THRESHOLD = 40  # FRAME[15:0] at reset
UW_WINDOW = 2  # the UW is searched within +-2 symbols of its expected end
INVERTED = np.arange(0, 64, 2)  # UW symbols inverted in a damaged burst
SEQ_HALF_RANGE = 1 << 15  # symbols


@dataclass
class Case:
    """Frames before and after a long frame whose damaged bursts lose their UWs, and a tail frame."""

    before: list
    long_code: tx.Code
    long_modulations: list
    damaged: tuple
    after: list
    tail: list
    lost_span_min: int = 0  # symbols from the first damaged UW to the next UW sent whole

    @property
    def long_frame(self):
        return len(self.before)

    def specs(self):
        return self.before + [(self.long_code, self.long_modulations)] + self.after


# FLYWHEEL OVER TWO LOST UWS OF DIFFERENT MODULATIONS
# QPSK at 20 dB: four frames of RS(200,168) m = 2 D = 2, then a frame of RS(200,168) m = 8 D = 8, all QPSK
# but burst 3 in 8PSK, whose bursts 2 (QPSK) and 3 (8PSK) have 32 of their 64 UW symbols inverted,
# then two more frames of the first code and a short tail frame that closes the last one.
LEAD_CODE = tx.Code(200, 32, 2, 2)
TAIL_CODE = tx.Code(40, 8, 1, 2)
TWO_LOST = Case(before=[(LEAD_CODE, [QPSK] * 2)] * 4,
                long_code=tx.Code(200, 32, 8, 8),
                long_modulations=[QPSK, QPSK, QPSK, PSK8, QPSK, QPSK, QPSK, QPSK],
                damaged=(2, 3),
                after=[(LEAD_CODE, [QPSK] * 2)] * 2,
                tail=[(TAIL_CODE, [QPSK, QPSK])])

# FLYWHEEL OVER A HALF SEQUENCE RANGE
# QPSK at 20 dB: three frames of RS(255,223) m = 8 D = 2 (2,040-byte bursts), then a frame of RS(255,223)
# m = 8 D = 8, all QPSK but burst 4 in BPSK, whose bursts 2, 3 and 4 lose their UWs, then one more frame
# of the first code and the tail frame. The lost bursts span 33,120 symbols, so frame sync sends no
# descriptor for more than half the sequence range.
FULL_CODE = tx.Code(255, 32, 8, 2)
LONG_GAP = Case(before=[(FULL_CODE, [QPSK] * 2)] * 3,
                long_code=tx.Code(255, 32, 8, 8),
                long_modulations=[QPSK, QPSK, QPSK, QPSK, BPSK, QPSK, QPSK, QPSK],
                damaged=(2, 3, 4),
                after=[(FULL_CODE, [QPSK] * 2)],
                tail=[(TAIL_CODE, [QPSK, QPSK])],
                lost_span_min=SEQ_HALF_RANGE + 1)


@dataclass
class DamagedBurst(tx.Burst):
    """A burst sent with some of its UW symbols inverted."""

    inverted: np.ndarray = field(default_factory=lambda: INVERTED)

    def k(self):
        ks = super().k()
        ks[self.inverted] = (ks[self.inverted] + 4) % 8
        return ks


def damage_uws(case):
    def edit(schedule):
        for position, (frame_index, burst) in enumerate(schedule.bursts):
            if frame_index == case.long_frame and burst.header.b in case.damaged:
                schedule.bursts[position] = (frame_index,
                                             DamagedBurst(burst.header, burst.payload, burst.header_value))
    return edit


def uw_peak(schedule, position):
    """Largest UW correlation magnitude of the sent symbols within the search window of a burst's UW."""
    ks = schedule.symbols_k()
    start = schedule.burst_start[position]
    correlation = np.abs(rx.uw_correlation(tx.k_to_complex(ks[start - UW_WINDOW:start + tx.UW_LENGTH + UW_WINDOW])))
    return float(np.max(correlation))


async def flywheel(dut, seed, case, carrier, clock_ppm=0.0):
    paths = build_paths()
    rng = np.random.default_rng([seed, 53])
    channel = dict(rolloff=0.20, esn0_db=20.0, frequency=carrier, clock_ppm=clock_ppm,
                   phase=float(rng.uniform(-np.pi, np.pi)), timing=float(rng.uniform(0, 1)), level=400.0)
    specs = case.specs()
    stimulus = make_stimulus(specs, seed, channel, tail_frames=case.tail, edit=damage_uws(case))
    schedule = stimulus.schedule
    other = second_path(stimulus, channel, seed + 1000) if paths == 2 else None
    tail_index = len(specs)
    long_frame = case.long_frame
    positions = {burst.header.b: position for position, (f, burst) in enumerate(schedule.bursts)
                 if f == long_frame}
    for b in case.damaged:
        peak = uw_peak(schedule, positions[b])
        assert peak < UW_THRESHOLD, f"stimulus: damaged UW of burst {b} still correlates to {peak:.1f}"
    long_start = schedule.burst_start[positions[0]]
    first_lost, next_found = positions[min(case.damaged)], positions[max(case.damaged) + 1]
    lost_span = schedule.burst_start[next_found] - schedule.burst_start[first_lost]
    assert lost_span >= case.lost_span_min, f"stimulus: the lost bursts span only {lost_span} symbols"
    dut._log.info("seed %d, %d paths, carrier %+.4f Rs, clock %+.1f ppm: frame %d (%s) from symbol %d, UWs of "
                  "bursts %s damaged (at symbols %s, %d symbols lost), %d samples", seed, paths, carrier, clock_ppm,
                  long_frame, case.long_code, long_start, case.damaged,
                  [schedule.burst_start[positions[b]] for b in case.damaged], lost_span, len(stimulus.words))

    # the first frame may go to the cold acquisition; the long frame loses its damaged bursts whole
    checks = {0: sb.FrameCheck(strict=False), tail_index: sb.FrameCheck(strict=False)}
    checks[long_frame] = sb.FrameCheck(strict=True, exact=True,
                                       results=tx.expected_frame(schedule.frames[long_frame],
                                                                 missing_bursts=case.damaged))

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
            lost = frame_index == long_frame and burst.header.b in case.damaged
            if lost and found:
                errors.append(f"{label}report for {where}, whose UW was damaged: {found[0]}")
            elif not lost and not found:
                errors.append(f"{label}no report for {where}")
            elif any(fields["verdict"] == SLIPPED for fields in found):
                errors.append(f"{label}{where} reported slipped")
    long_count = schedule.frames[long_frame].frame_count
    dut._log.info("bursts of frame %d reported: %s", long_frame, sorted({key[2] for key in reported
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
    await flywheel(dut, 5, TWO_LOST, 0.0213)


# The carrier and clock are drawn within +-0.06 Rs and +-20 ppm. Seed 1 runs in make ci on both builds,
# the others in make regress.
LONG_GAP_SEEDS = (1, 2, 3, 4)


def _register_long_gap(seed):
    async def test(dut):
        draw = np.random.default_rng([seed, 59])
        carrier = float(draw.uniform(-0.06, 0.06))
        clock_ppm = float(draw.uniform(-20.0, 20.0))
        await flywheel(dut, seed, LONG_GAP, carrier, clock_ppm)
    name = f"flywheel_long_gap_s{seed}"
    test.__name__ = test.__qualname__ = name
    test.__doc__ = ("Bursts 2 to 4 of an eight-burst frame of 2,040-byte payloads lose their UWs, so no descriptor is "
                    "sent for over half the sequence range: the flywheel must find the UWs of bursts 5 to 7, and the "
                    "frame decodes as the model gives it with bursts 2 to 4 lost.")
    globals()[name] = cocotb.test()(test)


for _seed in LONG_GAP_SEEDS:
    _register_long_gap(_seed)
