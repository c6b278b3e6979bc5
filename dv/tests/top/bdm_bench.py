import json
import logging
import os
import random
import re
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamSink

from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

CLOCK_NS = 2.5
REPORT_BEATS = 4
# output beats of both streams go to this file, one JSON line each, when it is set
BEAT_RECORD = os.environ.get("BGL_BEAT_RECORD")


@dataclass
class Stimulus:
    schedule: tx.Schedule
    channel: chm.Channel
    words: np.ndarray  # packed sample words
    clipped: int
    genie: np.ndarray | None = None  # model symbols, made on first use


def make_stimulus(specs, seed, channel_args, tail_frames=(), edit=None, edit_channel=None, first_frame_count=0):
    """Frames to samples. tail_frames follow the checked frames so that the last one gets its verdict.

    edit(schedule) may corrupt bursts before the symbols are made, and
    edit_channel(schedule, channel) may add blockages and slips.
    """
    rng = np.random.default_rng(seed)
    schedule = tx.build_schedule(list(specs) + list(tail_frames), rng, first_frame_count)
    if edit is not None:
        edit(schedule)
    channel = chm.Channel(seed=seed, **channel_args)
    if edit_channel is not None:
        edit_channel(schedule, channel)
    ks = schedule.symbols_k()
    x = channel.run(tx.k_to_complex(ks))
    re, im, clipped = chm.quantize(x)
    return Stimulus(schedule, channel, chm.pack_samples(re, im), clipped)


def build_paths():
    """NUM_PATHS of the build under test, as top_run passes it."""
    return int(os.environ.get("BGL_NUM_PATHS", "1"))


class Bench:
    """Clock, reset, sample and tick drivers, output sinks and register master around bgl_bdm."""

    def __init__(self, dut, seed=1, data_pause=0.3, report_pause=0.3, tick_cycles=64, paths=None, clock_impl=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tick_cycles = tick_cycles
        self.paths = build_paths() if paths is None else paths
        self.words = np.zeros(0, dtype=np.int64)
        self.words_other = None  # samples of path 1, None: the same as path 0
        self.position = 0
        self.gap = None
        self.dropped = 0
        self.cycle = 0
        self.in_reset = False
        self.reset_errors = []

        dut.rst_ni.value = 0
        dut.s_axis_sample_tvalid.value = 0
        dut.s_axis_sample_tdata.value = 0
        dut.time_tick_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns", impl=clock_impl).start())

        for prefix in ("m_axis_data", "m_axis_report", "s_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{prefix}").setLevel(logging.WARNING)
        self.data = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_data"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        self.report = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_report"), dut.clk_i, dut.rst_ni,
                                    reset_active_level=False)
        self.pauses = {self.data: data_pause, self.report: report_pause}
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        if BEAT_RECORD:
            cocotb.start_soon(self._record(Path(BEAT_RECORD)))

    # RESET
    async def reset(self, cycles=16):
        """Assert rst_ni between clock edges, hold it, release it after a falling edge."""
        await FallingEdge(self.dut.clk_i)
        await Timer(CLOCK_NS / 4, unit="ns")
        self.in_reset = True
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False

    async def start(self):
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._tick())
        cocotb.start_soon(self._watch_reset())
        for sink, probability in self.pauses.items():
            if probability:
                cocotb.start_soon(self._backpressure(sink, probability))
        await self.reset()

    async def _backpressure(self, sink, probability, longest=16):
        """Random stretches of TREADY low, changed at falling edges to stay clear of the sampling edge."""
        await FallingEdge(self.dut.clk_i)
        while True:
            sink.pause = self.rng.random() < probability
            await Timer(self.rng.randint(1, longest) * CLOCK_NS, unit="ns")

    async def _tick(self):
        """One-cycle time_tick_i pulse every tick_cycles cycles."""
        await FallingEdge(self.dut.clk_i)
        while True:
            self.dut.time_tick_i.value = 1
            await Timer(CLOCK_NS, unit="ns")
            self.dut.time_tick_i.value = 0
            await Timer((self.tick_cycles - 1) * CLOCK_NS, unit="ns")

    # BEAT RECORD
    async def _record(self, path):
        """Every handshake of m_axis_data and m_axis_report, in order, for dv/gate/test_gate.py.

        The handshake is sampled at the rising edge as AxiStreamSink samples it. A value with
        unknown bits is written as its bit string, so that it differs from any known value.
        """
        dut = self.dut
        streams = (("data", dut.m_axis_data_tvalid, dut.m_axis_data_tready, dut.m_axis_data_tdata,
                    dut.m_axis_data_tuser, dut.m_axis_data_tlast),
                   ("report", dut.m_axis_report_tvalid, dut.m_axis_report_tready, dut.m_axis_report_tdata,
                    None, dut.m_axis_report_tlast))
        path.parent.mkdir(parents=True, exist_ok=True)
        with open(path, "w", buffering=1) as out:
            while True:
                await RisingEdge(dut.clk_i)
                for name, valid, ready, data, user, last in streams:
                    if not (int(valid.value) and int(ready.value)):
                        continue
                    beat = {"stream": name, "tdata": _known(data.value),
                            "tuser": None if user is None else _known(user.value), "tlast": _known(last.value),
                            "time_ns": get_sim_time("ns")}
                    out.write(json.dumps(beat) + "\n")

    # SAMPLES
    def load(self, words, gap=None, words_other=None):
        """Queue sample words; gap() gives the idle cycles before each sample (None: back to back).

        In the diversity build both paths take their sample in the same cycle, path 1 from
        words_other (the same words when None).
        """
        self.words = np.asarray(words, dtype=np.int64)
        self.words_other = None if words_other is None else np.asarray(words_other, dtype=np.int64)
        if self.words_other is not None and len(self.words_other) != len(self.words):
            raise ValueError("both paths need the same number of samples")
        self.position = 0
        self.gap = gap

    def sample_word(self, position):
        word = int(self.words[position])
        if self.paths == 1:
            return word
        other = word if self.words_other is None else int(self.words_other[position])
        return word | (other << 32)

    async def _drive(self):
        dut = self.dut
        clock_edge = RisingEdge(dut.clk_i)
        presented = False
        while True:
            await clock_edge
            self.cycle += 1
            # handshake at this edge; samples offered in reset are lost, as
            # the channelizer cannot wait
            if presented:
                if int(dut.s_axis_sample_tready.value) & 1:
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
                # skip the idle edges in one timer, landing on a falling edge
                dut.s_axis_sample_tvalid.value = 0
                await Timer((idle - 0.5) * CLOCK_NS, unit="ns")
                await clock_edge
                self.cycle += idle
            dut.s_axis_sample_tvalid.value = (1 << self.paths) - 1
            dut.s_axis_sample_tdata.value = self.sample_word(self.position)
            presented = True

    def sparse_gap(self, mean_idle):
        """Random idle cycles between samples, geometric with the given mean."""
        probability = 1.0 / (1.0 + mean_idle)
        rng = self.rng

        def gap():
            count = 0
            while rng.random() > probability:
                count += 1
            return count
        return gap

    async def _watch_reset(self):
        """No channel may accept or present a transfer while rst_ni is low."""
        dut = self.dut
        checks = ("s_axis_sample_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready",
                  "m_axis_data_tvalid", "m_axis_report_tvalid", "s_axil_bvalid", "s_axil_rvalid", "irq_o")
        while True:
            if dut.rst_ni.value.is_resolvable and int(dut.rst_ni.value):
                await FallingEdge(dut.rst_ni)
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.rst_ni.value.is_resolvable and int(dut.rst_ni.value):
                continue
            for name in checks:
                value = getattr(dut, name).value
                if not value.is_resolvable or int(value) != 0:
                    if len(self.reset_errors) < 20:
                        self.reset_errors.append(f"{name}={value} in reset at cycle {self.cycle}")

    # RUN CONTROL
    async def wait_cycles(self, cycles):
        await Timer(cycles * CLOCK_NS, unit="ns")

    async def run_until(self, done, limit_cycles, what):
        """Wait for done() checked every 256 cycles; fail on the cycle watchdog."""
        start = self.cycle
        while not done():
            if self.cycle - start > limit_cycles:
                raise AssertionError(f"watchdog: {what} not reached in {limit_cycles} cycles")
            await self.wait_cycles(256)

    async def drain(self, quiet_cycles, limit_cycles):
        """Wait until the samples are out and m_axis_data has been quiet for quiet_cycles."""
        await self.run_until(lambda: self.position >= len(self.words), limit_cycles, "end of samples")
        start = self.cycle
        last = (self.data.count(), self.cycle)
        while self.cycle - last[1] < quiet_cycles:
            if self.cycle - start > limit_cycles:
                raise AssertionError(f"watchdog: output still running after {limit_cycles} cycles")
            await self.wait_cycles(512)
            if self.data.count() != last[0]:
                last = (self.data.count(), self.cycle)

    async def watch_path(self, registers, period=4096):
        """Log PATH_STATE changes with the cycle and the sample position, for failure reports."""
        previous = None
        while True:
            await self.wait_cycles(period)
            if not int(self.dut.rst_ni.value):
                continue
            value, response = await registers.read(0x100)
            state = value & 0xF7
            if state != previous:
                self.dut._log.info("cycle %d sample %d: PATH_STATE %#06x (state %d, timing %d, carrier %d, "
                                   "frame %d, blocked %d)", self.cycle, self.position, value, value & 7,
                                   (value >> 4) & 1, (value >> 5) & 1, (value >> 6) & 1, (value >> 7) & 1)
                previous = state

    def codewords(self):
        packets = []
        while not self.data.empty():
            packets.append(self.data.recv_nowait(compact=False))
        return sb.codewords_from_packets(packets)

    def reports(self):
        packets = []
        while not self.report.empty():
            packets.append(self.report.recv_nowait(compact=False))
        return packets


def _known(value):
    return int(value) if value.is_resolvable else str(value)


PATH_COUNTERS = ("bursts", "UW misses", "header failures", "slips", "blockages", "cold acquisitions",
                 "warm acquisitions", "warm failures")


async def log_status(dut, registers):
    """Path status and counters at the end of a test."""
    state, _ = await registers.read(0x100)
    fcw, _ = await registers.read(0x104)
    integrator, _ = await registers.read(0x108)
    counters = []
    for index, name in enumerate(PATH_COUNTERS):
        value, _ = await registers.read(0x120 + 4 * index)
        counters.append(f"{name} {value}")
    decoder = []
    for index, name in enumerate(("ok", "corrected", "failed", "erasures", "overflows", "bursts dropped",
                                  "reports dropped")):
        value, _ = await registers.read(0x200 + 4 * index)
        decoder.append(f"{name} {value}")
    raw, _ = await registers.read(0x088)
    dut._log.info("PATH_STATE %#06x FCW %#010x integrator %#010x IRQ_RAW %#06x", state, fcw, integrator, raw)
    dut._log.info("path counters: %s", ", ".join(counters))
    dut._log.info("decoder counters: %s", ", ".join(decoder))


def log_summary(dut, scoreboard, stimulus, bench):
    frames = sorted({index for index, _ in scoreboard.matched})
    dut._log.info("frames delivered %s of %d, samples %d, dropped %d, clipped %d, cycles %d",
                  frames, len(stimulus.schedule.frames), len(stimulus.words), bench.dropped,
                  stimulus.clipped, bench.cycle)
    for text in scoreboard.errors[:20]:
        dut._log.error(text)


# REGISTER MAP (interface specification, Registers)
@dataclass(frozen=True)
class Register:
    name: str
    address: int
    access: str  # RO, RW, WO, W1C
    reset: int | None  # None: status with no stated reset value
    mask: int = 0xFFFFFFFF  # listed fields


GAIN_MASK = 0x01FF01FF


# listed fields per register; access and reset values come from the specification itself
FIELD_MASKS = {
    "ID": 0xFFFFFFFF, "BUILD": 0xFF, "CTRL": 0x000033F1, "COMMAND": 0x3, "BLOCK_THRESHOLD": 0xFFFFFFFF,
    "AGC": 0x0FFFFFFF, "SEARCH": 0xFFFF003F, "SEARCH_WINDOW": 0xFFFFFFFF, "TIMING": 0x13,
    "TIMING_ACQ_GAIN": GAIN_MASK, "TIMING_TRACK_GAIN": GAIN_MASK, "CARRIER_ACQ_GAIN": GAIN_MASK,
    "CARRIER_TRACK_GAIN": GAIN_MASK, "CARRIER_LOCK": 0xFFFFFF1F, "DEMAP": 0xFF, "FRAME": 0x000FFFFF,
    "BASE_FCW": 0xFFFFFFFF, "GAP": 0xFFFF, "STORE_ERROR": 0xFFFFFFFF, "RETRY": 0xFFFF, "TRIAL_DELAY": 0x00FFFFFF,
    "TRIAL_PERIOD": 0xFFFF, "STORE": 0x00000FFF, "DIVERSITY": 0x000001FF, "TICK_COUNT": 0xFFFFFFFF,
    "VERDICT": 0xFFFFFFFF,
    "TIMING_RATE": 0x000003FF, "PHASE_GAP": 0x00FFFFFF,
}
# registers of the diversity build only; the single-path build answers SLVERR
DIVERSITY_ONLY = ("DIVERSITY",)
# status that moves on its own from reset (TICK_COUNT counts time_tick_i)
MOVING = ("TICK_COUNT",)
SPEC = Path(__file__).resolve().parents[3] / "doc" / "interface.rst"


def spec_register_rows(text=None):
    """(address, name, access, reset text) of the register tables with a Reset column."""
    text = SPEC.read_text() if text is None else text
    rows = []
    header = re.compile(r"\* - Address\n\s+- Name\n\s+- Access\n\s+- Reset\n")
    pattern = re.compile(r"^   \* - (0x[0-9A-Fa-f]+)\n     - (\w+)\n     - ([\w/]+)\n     - ([^\n]+)", re.M)
    for table in text.split(".. list-table::")[1:]:
        if not header.search(table):
            continue
        for match in pattern.finditer(table):
            rows.append((int(match.group(1), 16), match.group(2), match.group(3), match.group(4).strip()))
    return rows


def register_map(num_paths=1):
    registers = []
    for address, name, access, reset_text in spec_register_rows():
        if address >= 0x100 or (name in DIVERSITY_ONLY and num_paths == 1):
            continue
        token = re.findall(r"0x[0-9A-Fa-f]+|\d+", reset_text)
        reset = int(token[0], 0) if token and name not in MOVING else None
        if name == "BUILD":
            reset = 0x20 | num_paths
        access = {"R/W1C": "W1C", "RW1C": "W1C"}.get(access, access)
        if name.startswith("IRQ"):
            mask = (1 << (4 + 4 * num_paths)) - 1
        elif name in FIELD_MASKS:
            mask = FIELD_MASKS[name]
        else:
            raise AssertionError(f"register {name} of the specification has no field mask in the bench")
        registers.append(Register(name, address, access, reset, mask))
    if len(registers) < 20:
        raise AssertionError(f"only {len(registers)} registers read from the specification")
    for path in range(num_paths):
        base = 0x100 + 0x40 * path
        registers += [
            Register(f"PATH{path}_STATE", base + 0x00, "RO", None, 0x87F7),
            Register(f"PATH{path}_FCW", base + 0x04, "RO", None),
            Register(f"PATH{path}_INTEGRATOR", base + 0x08, "RO", None),
            Register(f"PATH{path}_SATURATIONS", base + 0x0C, "RO", 0),
            Register(f"PATH{path}_SAT_MASK", base + 0x10, "RO", 0),
            Register(f"PATH{path}_SAT_MASK_HIGH", base + 0x14, "RO", 0, 0xFF),
            Register(f"PATH{path}_UNVERIFIED", base + 0x18, "RO", 0),
            Register(f"PATH{path}_TIMING_RATE", base + 0x1C, "RO", None),
        ]
        for index, name in enumerate(("BURSTS", "UW_MISSES", "HEADER_FAILS", "SLIPS", "BLOCKAGES",
                                      "COLD_ACQS", "WARM_ACQS", "WARM_FAILS")):
            registers.append(Register(f"PATH{path}_{name}", base + 0x20 + 4 * index, "RO", 0))
    for index, name in enumerate(("CW_OK", "CW_CORRECTED", "CW_FAILED", "ERASURES", "FRAME_OVERFLOWS",
                                  "BURSTS_DROPPED", "REPORTS_DROPPED")):
        registers.append(Register(name, 0x200 + 4 * index, "RO", 0))
    if num_paths == 2:
        for index, name in enumerate(("SEL_LATE_BYTES", "SEL_HEADER_MISMATCHES", "SEL_OVERFLOWS", "SEL_ABSENT")):
            registers.append(Register(name, 0x21C + 4 * index, "RO", 0))
    return registers


def unmapped_addresses(num_paths=1):
    """Addresses that must answer SLVERR: gaps, a missing path block, misaligned words."""
    mapped = {register.address for register in register_map(num_paths)}
    candidates = [0x05C, 0x064, 0x07C, 0x08C, 0x0FC, 0x118, 0x11C, 0x1FC, 0x21C, 0x22C, 0x3FC, 0x800, 0xFFC]
    # the offset store window of a path the build does not have
    candidates += [0x400 + 0x100 * num_paths, 0x400 + 0x100 * num_paths + 0xFC]
    addresses = [address for address in candidates if address not in mapped]
    addresses += [0x001, 0x002, 0x003, 0x00A, 0x209]
    addresses += [0x100 + 0x40 * num_paths + offset for offset in (0x00, 0x20, 0x3C)]
    return addresses


class RegisterAccess:
    """Word reads and writes through AxiLiteMaster, and aligned writes with any byte strobe."""

    def __init__(self, master):
        self.master = master

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), response.resp

    async def write(self, address, value):
        response = await self.master.write(address, int(value).to_bytes(4, "little"))
        return response.resp

    async def read_single(self, address):
        """One AR transfer at exactly this address, misaligned or not."""
        interface = self.master.read_if
        ar = interface.ar_channel._transaction_obj()
        ar.araddr = address
        ar.arprot = 0
        await interface.ar_channel.send(ar)
        r = await interface.r_channel.recv()
        return int(r.rdata), int(r.rresp)

    async def write_strobed(self, address, value, strobe):
        # cocotbext-axi sends the byte address with a partial strobe, which the
        # block must refuse as misaligned, and splits misaligned words in two,
        # so drive the channels directly
        interface = self.master.write_if
        aw = interface.aw_channel._transaction_obj()
        aw.awaddr = address
        aw.awprot = 0
        w = interface.w_channel._transaction_obj()
        w.wdata = value
        w.wstrb = strobe
        await interface.aw_channel.send(aw)
        await interface.w_channel.send(w)
        b = await interface.b_channel.recv()
        return int(b.bresp)


async def decoder_counter_errors(registers, codewords):
    """CW_OK, CW_CORRECTED, CW_FAILED and ERASURES against the codewords seen at the output."""
    expected = {
        0x200: sum(1 for cw in codewords if not cw.failed and cw.corrected == 0),
        0x204: sum(1 for cw in codewords if not cw.failed and cw.corrected > 0),
        0x208: sum(1 for cw in codewords if cw.failed),
        0x20C: sum(cw.erasures for cw in codewords),
        0x210: 0,
    }
    errors = []
    for address, value in expected.items():
        read, response = await registers.read(address)
        if (read, response) != (value, 0):
            errors.append(f"counter {address:#05x}: read {read} resp {response}, expected {value} from the output")
    return errors


def decode_report(packet):
    data = bytes(packet.tdata)
    beats = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(len(data) // 4)]
    code, frame, frequency, counts = (beats + [0] * 4)[:4]
    esn0 = (frame >> 16) & 0xFFFF
    return dict(
        n=code & 0xFF, p=(code >> 8) & 0x3F, m=((code >> 14) & 7) + 1, depth=((code >> 17) & 0xF) + 1,
        b=(code >> 21) & 0xF, modulation=(code >> 25) & 3, path=(code >> 27) & 1, code_high=code >> 28,
        kind=(code >> 28) & 3, copy=code >> 30,
        frame_count=frame & 0xFFF, verdict=(frame >> 12) & 3, frame_gap=(frame >> 14) & 3,
        esn0_db=(esn0 - 0x10000 if esn0 & 0x8000 else esn0) / 256,
        frequency=(frequency - (1 << 32) if frequency & 0x80000000 else frequency) / 2**32,
        ok=counts & 0x3FF, corrected=(counts >> 10) & 0x3FF, failed=(counts >> 20) & 0x3FF, counts_high=counts >> 30,
        beats=len(beats))


def model_esn0_db(stimulus, position):
    """M2M4 Es/N0 of a burst's payload from the floating-point model fed the same samples."""
    if getattr(stimulus, "genie", None) is None:
        re, im = chm.unpack_samples(stimulus.words)
        count = stimulus.schedule.symbol_count() - 20
        stimulus.genie = rx.genie_symbols(re + 1j * im, stimulus.channel, count)
    schedule = stimulus.schedule
    burst = schedule.bursts[position][1]
    start = schedule.burst_start[position] + tx.UW_LENGTH + tx.HEADER_SYMBOLS
    count = tx.payload_symbol_count(len(burst.payload), burst.modulation)
    return 10 * np.log10(rx.m2m4_esn0(stimulus.genie[start:start + count]))


def check_reports(packets, stimulus, strict_frames, damaged=(), codewords=None, path=None):
    """Path reports against the schedule: layout, burst order, code fields, Es/N0 and frequency.

    damaged holds (frame, b) of bursts sent with a bad header, whose
    modulation and Es/N0 are not known to the receiver. Selection reports
    (packet kind 1) are left out. Each path of the build is checked on its
    own, every path seeing the same channel, or only the given path; the
    codeword counts are summed over the paths checked.
    """
    paths = build_paths()
    errors = []
    per_path = {index: [] for index in range(paths)}
    for index, packet in enumerate(packets):
        report = decode_report(packet)
        if report["beats"] != REPORT_BEATS:
            errors.append(f"report {index}: {report['beats']} beats")
            continue
        if report["kind"] == 1 and paths > 1:
            continue
        if (report["code_high"] or report["frame_gap"] or report["counts_high"] or report["path"] >= paths
                or report["verdict"] == 3):
            errors.append(f"report {index}: unlisted bits or path set ({report})")
            continue
        per_path[report["path"]].append((index, report))
    totals = dict(ok=0, corrected=0, failed=0)
    for number, reports in per_path.items():
        if path is not None and number != path:
            continue
        errors += path_report_errors(reports, stimulus, strict_frames, damaged, totals,
                                     "" if paths == 1 else f"path {number} ")
    if codewords is not None:
        observed = dict(ok=sum(1 for cw in codewords if not cw.failed and cw.corrected == 0),
                        corrected=sum(1 for cw in codewords if not cw.failed and cw.corrected > 0),
                        failed=sum(1 for cw in codewords if cw.failed))
        for key in totals:
            if totals[key] > observed[key]:
                errors.append(f"reports count {totals[key]} {key} codewords, the output had {observed[key]}")
    return errors[:20]


def path_report_errors(reports, stimulus, strict_frames, damaged, totals, label=""):
    """Checks of one path's (index, decoded report) list; adds its codeword counts to totals."""
    schedule = stimulus.schedule
    channel = stimulus.channel
    where = {}
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        where[(schedule.frames[frame_index].frame_count, burst.header.b)] = (position, frame_index, burst)
    errors = []
    seen = set()
    last_position = -1
    for index, report in reports:
        for key in totals:
            totals[key] += report[key]
        key = (report["frame_count"], report["b"])
        if key not in where:
            errors.append(f"{label}report {index}: no burst b={report['b']} in frame {report['frame_count']}")
            continue
        position, frame_index, burst = where[key]
        if frame_index not in strict_frames:
            continue
        seen.add(position)
        if position <= last_position:
            errors.append(f"{label}report {index}: burst {key} out of order")
        last_position = position
        code = schedule.frames[frame_index].code
        if (report["n"], report["p"], report["m"], report["depth"]) != (code.n, code.p, code.m, code.depth):
            errors.append(f"{label}report {index}: code {report} for frame {frame_index} {code}")
        if (frame_index, burst.header.b) in damaged:
            continue
        if report["modulation"] != burst.modulation:
            errors.append(f"{label}report {index}: modulation {report['modulation']} for burst {key} sent as "
                          f"{burst.modulation}")
        if channel.esn0_db is not None and channel.esn0_db <= 20:
            expected = model_esn0_db(stimulus, position)
            if abs(report["esn0_db"] - expected) > 1.0:
                errors.append(f"{label}report {index} (burst {key}): Es/N0 {report['esn0_db']:.2f} dB, model "
                              f"{expected:.2f} dB on the same samples, channel {channel.esn0_db} dB")
        # the carrier at the burst's UW, which a frequency step or drift may have moved
        carrier = float(channel.frequency_at(channel.sample_of_symbol(schedule.burst_start[position]))) / 4
        if abs(report["frequency"] - carrier) > 2e-4:
            errors.append(f"{label}report {index}: frequency {report['frequency']:.6f} cycles per sample, channel "
                          f"{carrier:.6f}")
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        # a damaged burst may pass unseen while frame sync hunts
        if frame_index in strict_frames and position not in seen and (frame_index, burst.header.b) not in damaged:
            errors.append(f"{label}no report for burst {burst.header.b} of frame {frame_index}")
    return errors
