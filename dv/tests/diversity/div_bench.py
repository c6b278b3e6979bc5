import logging
import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamSink

from bdm_bench import CLOCK_NS, REPORT_BEATS, Bench, Stimulus, check_reports, decode_report
from model.bglmodel import channel as chm
from model.bglmodel import transaction as tx

PATHS = 2

# REGISTERS (interface specification)
CTRL = 0x008
COMMAND = 0x00C
GAP = 0x044
DIVERSITY = 0x05C
TICK_COUNT = 0x060
IRQ_ENABLE = 0x084
IRQ_RAW = 0x088
SEL_LATE_BYTES = 0x21C
SEL_HEADER_MISMATCHES = 0x220
SEL_OVERFLOWS = 0x224
SEL_ABSENT = 0x228
SEL_COUNTERS = (SEL_LATE_BYTES, SEL_HEADER_MISMATCHES, SEL_OVERFLOWS, SEL_ABSENT)
DIVERSITY_RESET = 0x80


def path_base(path):
    return 0x100 + 0x40 * path


# REPORT PACKETS
KIND_PATH = 0
KIND_SELECTION = 1


def packet_beats(packet):
    data = bytes(packet.tdata)
    return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(len(data) // 4)]


@dataclass
class SelectionReport:
    n: int
    p: int
    m: int
    depth: int
    b: int
    modulation: int
    frame_count: int
    copy: int
    path0_bytes: int
    path1_bytes: int
    late_bytes: int
    spare: int  # bits the specification leaves zero

    @classmethod
    def from_beats(cls, beats):
        code, frame, taken, late = (beats + [0] * 4)[:4]
        spare = (code >> 27) & 1 | (frame & 0xFFFFF000) | (taken & 0xF800F800) | (late & 0xFFFFF800)
        return cls(n=code & 0xFF, p=(code >> 8) & 0x3F, m=((code >> 14) & 7) + 1, depth=((code >> 17) & 0xF) + 1,
                   b=(code >> 21) & 0xF, modulation=(code >> 25) & 3, frame_count=frame & 0xFFF,
                   copy=(code >> 30) & 3, path0_bytes=taken & 0x7FF, path1_bytes=(taken >> 16) & 0x7FF,
                   late_bytes=late & 0x7FF, spare=spare)


class _Beats:
    """A report packet with the kind field cleared, for the single-path report check."""

    def __init__(self, beats):
        self.tdata = b"".join(beat.to_bytes(4, "little") for beat in beats)


def split_reports(packets):
    """(path reports per path as packets with bit 27 cleared, selection reports, errors)."""
    per_path = [[] for _ in range(PATHS)]
    selections = []
    errors = []
    for index, packet in enumerate(packets):
        beats = packet_beats(packet)
        if len(beats) != REPORT_BEATS:
            errors.append(f"report {index}: {len(beats)} beats")
            continue
        kind = (beats[0] >> 28) & 3
        if kind == KIND_PATH:
            path = (beats[0] >> 27) & 1
            per_path[path].append(_Beats([beats[0] & ~(1 << 27)] + beats[1:]))
        elif kind == KIND_SELECTION:
            selections.append(SelectionReport.from_beats(beats))
        else:
            errors.append(f"report {index}: packet kind {kind}")
    return per_path, selections, errors


# STIMULUS
@dataclass
class DualStimulus:
    schedule: tx.Schedule
    paths: list  # Stimulus per path, sharing the schedule
    notes: dict = field(default_factory=dict)

    @property
    def channel(self):
        return self.paths[0].channel

    def path(self, index):
        return self.paths[index]


def make_dual_stimulus(specs, seed, channels, tail_frames=(), edit=None, edit_channels=None, first_frame_count=0,
                       path_schedules=None):
    """One schedule sent through one channel per path.

    edit_channels(schedule, [channel0, channel1]) adds blockages and slips per path.
    path_schedules(schedule) may return a schedule per path that differs from the checked one
    (a header seen differently by one antenna); the checked schedule stays path 0's.
    """
    rng = np.random.default_rng(seed)
    schedule = tx.build_schedule(list(specs) + list(tail_frames), rng, first_frame_count)
    if edit is not None:
        edit(schedule)
    made = [chm.Channel(seed=seed + 101 * path, **args) for path, args in enumerate(channels)]
    if edit_channels is not None:
        edit_channels(schedule, made)
    sent = path_schedules(schedule) if path_schedules is not None else [schedule] * PATHS
    paths = []
    for path, channel in enumerate(made):
        x = channel.run(tx.k_to_complex(sent[path].symbols_k()))
        re, im, clipped = chm.quantize(x)
        paths.append(Stimulus(schedule, channel, chm.pack_samples(re, im), clipped))
    return DualStimulus(schedule, paths)


# BENCH
class DualBench(Bench):
    """The top bench with one sample stream per path, both offered in the same cycles.

    Made by create(), which resets the block before the first clock edge.
    """

    def __init__(self, dut, seed=1, data_pause=0.3, report_pause=0.3, tick_cycles=64):
        # Bench's own setup, except that the clock is started by create()
        self.dut = dut
        self.rng = random.Random(seed)
        self.tick_cycles = tick_cycles
        self.words = np.zeros(0, dtype=np.int64)
        self.position = 0
        self.gap = None
        self.dropped = 0
        self.cycle = 0
        self.in_reset = False
        self.reset_errors = []
        self.path_words = [np.zeros(0, dtype=np.int64) for _ in range(PATHS)]
        self.enabled = [True] * PATHS

        dut.s_axis_sample_tvalid.value = 0
        dut.s_axis_sample_tdata.value = 0
        dut.time_tick_i.value = 0
        for prefix in ("m_axis_data", "m_axis_report", "s_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{prefix}").setLevel(logging.WARNING)
        self.data = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_data"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        self.report = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_report"), dut.clk_i, dut.rst_ni,
                                    reset_active_level=False)
        self.pauses = {self.data: data_pause, self.report: report_pause}
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)

    @classmethod
    async def create(cls, dut, **kwargs):
        """rst_ni falls before the clock starts low, so every flop is reset before the first clock edge
        and no checker samples the random initial state."""
        dut.rst_ni.value = 1
        await Timer(1, unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        bench = cls(dut, **kwargs)
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        return bench

    def load_paths(self, words, gap=None, enabled=(True, True)):
        """Queue one word array per path; a path not enabled gets no sample valids."""
        self.path_words = [np.asarray(w, dtype=np.int64) for w in words]
        self.enabled = list(enabled)
        length = max(len(w) for w, on in zip(self.path_words, self.enabled) if on)
        self.words = np.zeros(length, dtype=np.int64)
        self.position = 0
        self.gap = gap

    def load(self, words, gap=None):
        self.load_paths([words, words], gap)

    async def _drive(self):
        dut = self.dut
        clock_edge = RisingEdge(dut.clk_i)
        presented = False
        while True:
            await clock_edge
            self.cycle += 1
            if presented:
                ready = int(dut.s_axis_sample_tready.value) if dut.s_axis_sample_tready.value.is_resolvable else 0
                if ready & 1:
                    self.position += 1
                elif not int(dut.rst_ni.value):
                    self.position += 1
                    self.dropped += 1
            presented = False
            if self.position >= len(self.words):
                dut.s_axis_sample_tvalid.value = 0
                continue
            idle = self.gap() if self.gap is not None else 0
            if idle > 0:
                dut.s_axis_sample_tvalid.value = 0
                await Timer((idle - 0.5) * CLOCK_NS, unit="ns")
                await clock_edge
                self.cycle += idle
            valid = 0
            data = 0
            for path in range(PATHS):
                words = self.path_words[path]
                if self.enabled[path] and self.position < len(words):
                    valid |= 1 << path
                    data |= (int(words[self.position]) & 0xFFFFFFFF) << (32 * path)
            dut.s_axis_sample_tvalid.value = valid
            dut.s_axis_sample_tdata.value = data
            presented = True


# REPORT CHECKS
def check_path_reports(per_path, stimulus, strict_frames, damaged=None, codewords=None, paths=(0, 1)):
    """Each path's reports against the schedule as the single-path bench checks them.

    damaged[path] lists (frame, b) of bursts that path may not report. The
    codeword counts ride on path reports; they are checked for the sum over paths.
    """
    errors = []
    damaged = damaged or {}
    for path in paths:
        found = check_reports(per_path[path], stimulus.path(path), strict_frames, damaged.get(path, ()), None)
        errors += [f"path {path} {text}" for text in found]
    if codewords is not None:
        totals = dict(ok=0, corrected=0, failed=0)
        for path in range(PATHS):
            for packet in per_path[path]:
                report = decode_report(packet)
                for key in totals:
                    totals[key] += report[key]
        observed = dict(ok=sum(1 for cw in codewords if not cw.failed and cw.corrected == 0),
                        corrected=sum(1 for cw in codewords if not cw.failed and cw.corrected > 0),
                        failed=sum(1 for cw in codewords if cw.failed))
        for key in totals:
            if totals[key] > observed[key]:
                errors.append(f"path reports count {totals[key]} {key} codewords, the output had {observed[key]}")
    return errors


def selection_key(report):
    return (report.frame_count, report.b)


def check_selection_reports(selections, stimulus, strict_frames, expect=None):
    """Selection reports against the schedule: one per burst leaving the selector, in order, with its code.

    expect(position, report) may add errors for a burst (copy used, byte counts).
    """
    schedule = stimulus.schedule
    where = {}
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        where[(schedule.frames[frame_index].frame_count, burst.header.b)] = (position, frame_index, burst)
    errors = []
    seen = {}
    last = -1
    for index, report in enumerate(selections):
        if report.spare:
            errors.append(f"selection report {index}: bits the specification leaves zero are set ({report})")
        key = selection_key(report)
        if key not in where:
            errors.append(f"selection report {index}: no burst b={report.b} in frame {report.frame_count}")
            continue
        position, frame_index, burst = where[key]
        if frame_index not in strict_frames:
            continue
        if position in seen:
            errors.append(f"selection report {index}: burst {key} reported twice")
        seen[position] = report
        if position <= last:
            errors.append(f"selection report {index}: burst {key} out of order")
        last = position
        code = schedule.frames[frame_index].code
        if report.copy != 0 and (report.n, report.p, report.m, report.depth) != (code.n, code.p, code.m, code.depth):
            errors.append(f"selection report {index}: code {report} for frame {frame_index} {code}")
        if report.copy == 0:
            if report.path0_bytes or report.path1_bytes:
                errors.append(f"selection report {index}: copy none with bytes taken ({report})")
        else:
            payload = code.payload_bytes
            if report.path0_bytes + report.path1_bytes != payload:
                errors.append(f"selection report {index} (burst {key}): {report.path0_bytes} + "
                              f"{report.path1_bytes} bytes taken, payload {payload}")
            copy = {(True, False): 1, (False, True): 2, (True, True): 3}.get(
                (report.path0_bytes > 0, report.path1_bytes > 0), 0)
            if copy != report.copy:
                errors.append(f"selection report {index} (burst {key}): copy {report.copy} with "
                              f"{report.path0_bytes} and {report.path1_bytes} bytes taken")
            if report.modulation != burst.modulation and report.copy in (1, 2):
                errors.append(f"selection report {index} (burst {key}): modulation {report.modulation}, "
                              f"sent {burst.modulation}")
        if expect is not None:
            errors += expect(position, report)
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        if frame_index in strict_frames and position not in seen:
            errors.append(f"no selection report for burst {burst.header.b} of frame {frame_index}")
    return errors[:20], seen


async def read_selector_counters(registers):
    values = {}
    for address in SEL_COUNTERS:
        value, response = await registers.read(address)
        values[address] = (value, response)
    return values


def log_selector_counters(dut, values):
    names = {SEL_LATE_BYTES: "late bytes", SEL_HEADER_MISMATCHES: "header mismatches", SEL_OVERFLOWS: "overflows",
             SEL_ABSENT: "absent"}
    dut._log.info("selector counters: %s", ", ".join(f"{names[a]} {v}" + (f" (resp {r})" if r else "")
                                                     for a, (v, r) in values.items()))


def cocotb_seed():
    return cocotb.RANDOM_SEED
