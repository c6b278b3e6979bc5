"""Harness driver: channel samples to a file, bgl_perf_tb streams them, its log is read back."""

import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer, with_timeout

from bgl_sim import ROOT
from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import transaction as tx

sys.path.insert(0, str(ROOT / "dv" / "tests" / "path"))
import pkg_layout  # noqa: E402

CLOCK_NS = 2.5
SAMPLE_FILE = "perf_samples.hex"
LOG_FILE = "perf_log.txt"
ROLLOFF_CODES = {0.05: 0, 0.10: 1, 0.20: 2, 0.35: 3}
WINDOW_EDGE_FCW = 0x0080_0000  # SEARCH_WINDOW reset value
FCW_PER_RS = 2.0**32 / 4  # FCW units per cycle per symbol
SEC_PAYLOAD = 3


# STIMULUS
@dataclass
class Stimulus:
    schedule: tx.Schedule
    channel: chm.Channel
    re: np.ndarray
    im: np.ndarray
    clipped: int
    payload_first: np.ndarray  # first symbol of each payload
    payload_length: np.ndarray


def make_stimulus(code, modulation, symbols, esn0_db, seed, frequency, ppm=50.0, rolloff=0.20, level=400.0,
                  acquisition=None):
    """Bursts of one code and modulation through the channel model, at least `symbols` long.

    The noise is added here rather than by the channel, so that the first
    symbols can run at another Es/N0: acquisition is (symbols, Es/N0 dB).
    """
    rng = np.random.default_rng(seed)
    per_burst = tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(code.payload_bytes, modulation)
    frames = math.ceil(symbols / (per_burst * code.depth))
    schedule = tx.build_schedule([(code, modulation)] * frames, rng)
    channel = chm.Channel(rolloff=rolloff, esn0_db=None, frequency=frequency, clock_ppm=ppm,
                          phase=0.3 + seed, timing=0.37, level=level, seed=seed)
    clean = channel.run(tx.k_to_complex(schedule.symbols_k()))
    variance = np.full(len(clean), chm.SAMPLES_PER_SYMBOL / 10 ** (esn0_db / 10))
    if acquisition is not None:
        switch = min(channel.sample_count(acquisition[0]), len(clean))
        variance[:switch] = chm.SAMPLES_PER_SYMBOL / 10 ** (acquisition[1] / 10)
    noise_rng = np.random.default_rng(seed + 1000)
    noise = np.sqrt(variance / 2) * (noise_rng.standard_normal(len(clean)) + 1j * noise_rng.standard_normal(len(clean)))
    re, im, clipped = chm.quantize(clean + noise * level)
    first = np.array(schedule.burst_start) + tx.UW_LENGTH + tx.HEADER_SYMBOLS
    length = np.array([tx.payload_symbol_count(len(burst.payload), burst.modulation)
                       for _, burst in schedule.bursts])
    return Stimulus(schedule, channel, re, im, clipped, first, length)


def config(rolloff=0.20, m_acq=4, **registers):
    """path_cfg_t from the register reset values with the roll-off, M_acq and any register replaced."""
    regs = dict(registers)
    ctrl = pkg_layout.register_resets()["CTRL"]
    regs["CTRL"] = (ctrl & ~0x3300) | (ROLLOFF_CODES[rolloff] << 8) | ((m_acq.bit_length() - 1) << 12)
    return pkg_layout.path_config(**regs)


# HARNESS
@dataclass
class Log:
    """Records of one run. Symbol fields are arrays in arrival order, seq unwrapped past 16 bits."""

    carrier: dict = field(default_factory=dict)  # seq, phase, magnitude, section, modulation, unconfirmed
    demap: dict = field(default_factory=dict)  # seq, bits, section, modulation, erased
    events: list = field(default_factory=list)  # (sample, mf index, state, timing, carrier, frame, tgear, cgear)
    searches: list = field(default_factory=list)  # (sample, mf index, found, offset, fcw)
    phases: list = field(default_factory=list)  # (mf index, timing phase) with trace on
    strobes: list = field(default_factory=list)  # (mf index, applied phase) with trace on
    saturation_mask: int = 0
    saturations: int = 0

    def first_event(self, index, value=1):
        """Matched-filter index of the first event record with field `index` at value."""
        return next((event[1] for event in self.events if event[index] == value), None)


CARRIER_FIELDS = ("seq", "phase", "magnitude", "section", "modulation", "unconfirmed", "blocked")
DEMAP_FIELDS = ("seq", "bits", "section", "modulation", "erased")


def unwrap_seq(seq):
    seq = np.asarray(seq, dtype=np.int64)
    if len(seq) == 0:
        return seq
    steps = np.diff(seq) % (1 << 16)
    return np.concatenate([[seq[0]], seq[0] + np.cumsum(steps)])


def write_samples(stimulus, path):
    words = ((stimulus.im.astype(np.int64) & 0xFFF) << 12) | (stimulus.re.astype(np.int64) & 0xFFF)
    Path(path).write_text("".join(f"{w:06x}\n" for w in words))


def read_log(path):
    log = Log()
    rows = {"C": [], "D": []}
    complete = False
    for line in Path(path).read_text().splitlines():
        kind, *fields = line.split()
        values = [int(v) for v in fields]
        if kind in rows:
            rows[kind].append(values[1:])
        elif kind == "E":
            log.events.append(tuple(values[:8]))
        elif kind == "S":
            log.searches.append(tuple(values))
        elif kind == "P":
            log.phases.append((values[1], values[2]))
        elif kind == "I":
            log.strobes.append((values[1], values[2]))
        elif kind == "M":
            log.saturation_mask, log.saturations = values
            complete = True
        else:
            raise ValueError(f"unknown log record {line!r}")
    if not complete:
        raise ValueError("log without its closing record")
    for name, kind, names in (("carrier", "C", CARRIER_FIELDS), ("demap", "D", DEMAP_FIELDS)):
        table = np.array(rows[kind], dtype=np.int64).reshape(-1, len(names))
        columns = {field_name: table[:, i] for i, field_name in enumerate(names)}
        columns["seq"] = unwrap_seq(columns["seq"])
        setattr(log, name, columns)
    return log


class Harness:
    """Clock once, then any number of runs, each from reset."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = None

    async def run(self, stimulus, cfg, trace=False):
        """Reset, stream every sample once at one per cycle, return the parsed log."""
        dut = self.dut
        write_samples(stimulus, SAMPLE_FILE)
        dut.cfg_i.value = pkg_layout.package().layout("path_cfg_t").pack(cfg)
        dut.start_i.value = 0
        dut.trace_i.value = int(trace)
        dut.rst_ni.value = 0
        if self.clock is None:
            await Timer(1, "ns")
            self.clock = Clock(dut.clk_i, CLOCK_NS, unit="ns")
            self.clock.start()
        for _ in range(8):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 1
        # cycle watchdog: one cycle per sample, the drain and a margin
        limit_ns = CLOCK_NS * (int(len(stimulus.re) * 1.05) + 5000)
        await with_timeout(RisingEdge(dut.done_o), limit_ns, "ns")
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        return read_log(LOG_FILE)


def phase_of(value):
    return value / 65536.0 * 2 * np.pi


def mirror_settings(cfg, rolloff, m_acq):
    """Floating-point receiver settings from the same path configuration."""
    timing, carrier, ingest, search = cfg["timing"], cfg["carrier"], cfg["ingest"], cfg["search"]

    def pair(value):
        return (value["mantissa"], value["shift"])

    return rx.PathSettings(
        rolloff=rolloff,
        m_acq=m_acq,
        base_fcw=cfg["acq"]["base_fcw"] - (1 << 32 if cfg["acq"]["base_fcw"] & (1 << 31) else 0),
        search_frames=max(search["search_frames"], 1),
        peak_threshold=search["peak_threshold"] / 256,
        agc_target=ingest["agc_target"],
        agc_shift=ingest["agc_shift"],
        dc_shift=ingest["dc_shift"],
        timing_block=64 << timing["block_log2"],
        timing_squared=bool(timing.get("squared_envelope", 0)),
        timing_acq_kp=pair(timing["acq_kp"]),
        timing_acq_ki=pair(timing["acq_ki"]),
        timing_track_kp=pair(timing["track_kp"]),
        timing_track_ki=pair(timing["track_ki"]),
        timing_rate_clamp_ppm=timing["rate_clamp_ppm"],
        timing_rate_span=512 << timing["rate_span_log2"],
        carrier_acq_kp=pair(carrier["acq_kp"]),
        carrier_acq_ki=pair(carrier["acq_ki"]),
        carrier_track_kp=pair(carrier["track_kp"]),
        carrier_track_ki=pair(carrier["track_ki"]),
        seed_symbols=1 << min(carrier["seed_log2"], 5),
        lock_threshold=carrier["lock_threshold"] / 32768,
    )
