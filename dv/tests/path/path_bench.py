"""Path bench: channel samples into bgl_demod_path, internal probes and the token scoreboard."""

import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pkg_layout
from model.bglmodel import channel as chm
from model.bglmodel import transaction as tx

CLOCK_NS = 2.5
SEQ_MASK = 0xFFFF

TOK_START, TOK_BYTE, TOK_END, TOK_CLEAN, TOK_SLIPPED, TOK_MISSING, TOK_ABORT, TOK_UNVERIFIED = range(8)
TOKEN_NAMES = ("START", "BYTE", "END", "CLEAN", "SLIPPED", "MISSING", "ABORT", "UNVERIFIED")
STATE_NAMES = ("IDLE", "COLD", "WARM", "SETTLE", "TRACK", "BLOCKED")


# STIMULUS
@dataclass
class Stimulus:
    schedule: tx.Schedule
    channel: chm.Channel
    re: np.ndarray
    im: np.ndarray
    clipped: int


def make_stimulus(specs, seed, channel_args, first_frame_count=0):
    """Frames of (Code, modulations) through the channel model to 12-bit samples."""
    rng = np.random.default_rng(seed)
    schedule = tx.build_schedule(list(specs), rng, first_frame_count)
    channel = chm.Channel(seed=seed, **channel_args)
    x = channel.run(tx.k_to_complex(schedule.symbols_k()))
    re, im, clipped = chm.quantize(x)
    return Stimulus(schedule, channel, re, im, clipped)


def frames_covering(code, modulations, symbols, rng=None):
    """Frames of one code until the stream is at least this many symbols long.

    modulations is one modulation or a tuple to draw from per burst."""
    specs, count = [], 0
    while count < symbols:
        if isinstance(modulations, int):
            chosen = [modulations] * code.depth
        else:
            chosen = [int(m) for m in rng.choice(modulations, code.depth)]
        specs.append((code, chosen))
        count += sum(160 + tx.payload_symbol_count(code.payload_bytes, m) for m in chosen)
    return specs


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def burst_desc(frame, burst):
    code = frame.code
    return dict(frame_count=frame.frame_count, b=burst.header.b, n=code.n, p=code.p, m_minus1=code.m - 1,
                d_minus1=code.depth - 1, modulation=burst.modulation)


# BENCH
@dataclass
class Observed:
    """What the probes saw, with the sample count at each event."""

    tokens: list = field(default_factory=list)  # (sample, token dict)
    reports: list = field(default_factory=list)
    descriptors: list = field(default_factory=list)  # (frame sync seq, carrier recovery seq, desc dict)
    first_lock: int | None = None  # sample at which both lock detectors were first high
    search: list = field(default_factory=list)  # (sample, found, derotator FCW + offset)
    saturations: int = 0  # sticky mask, four bits per unit
    search_saturations: int = 0
    magnitude_sum: float = 0.0
    magnitude_count: int = 0
    ingest_power: float = 0.0
    ingest_count: int = 0
    late_descriptors: list = field(default_factory=list)
    steps: list = field(default_factory=list)  # (sample, FCW step, sequence number of the symbol taking it)
    carrier: list = field(default_factory=list)  # (sequence number, corrected phase, M) when recorded
    blocked: list = field(default_factory=list)  # (sample, detector tag) at each change
    reloads: list = field(default_factory=list)  # sample of each reference reload
    slip_events: list = field(default_factory=list)  # sample of each slip counted at a unique word


class PathBench:
    def __init__(self, dut, stimulus, config, seed=1, gap_mean=0.0, tick_cycles=64):
        self.dut = dut
        self.stimulus = stimulus
        self.rng = random.Random(seed)
        self.gap_mean = gap_mean
        self.tick_cycles = tick_cycles
        self.pkg = pkg_layout.package()
        self.cfg_layout = self.pkg.layout("path_cfg_t")
        self.token_layout = self.pkg.layout("token_t")
        self.desc_layout = self.pkg.layout("section_desc_t")
        self.report_layout = self.pkg.layout("burst_report_t")
        self.sample_layout = self.pkg.layout("sample_t")
        self.symbol_layout = self.pkg.layout("symbol_t")
        self.carrier_layout = self.pkg.layout("carrier_symbol_t")
        self.demap_layout = self.pkg.layout("demap_symbol_t")
        self.events_layout = self.pkg.layout("path_events_t")
        self.config = config
        self.position = 0  # samples accepted
        self.cycle = 0
        self.tick_count = 0
        self.observed = Observed()
        self.done = False
        self.holding = False
        self.record_carrier = False  # keep every carrier recovery output symbol

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.sample_valid_i.value = 0
        dut.sample_i.value = 0
        dut.tick_i.value = 0
        dut.tick_count_i.value = 0
        dut.stat_clear_i.value = 0
        for name in ("write", "addr", "wdata", "wstrb", "raddr"):
            getattr(dut, f"regs_store_{name}_i").value = 0
        dut.cfg_i.value = self.cfg_layout.pack(self.config)
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(8):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._monitor())

    async def reset(self, stimulus, cycles=8):
        """Reset the path in mid-run and start again on new samples."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.holding = True
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
        self.stimulus = stimulus
        self.position = 0
        self.done = False
        self.observed = Observed()
        dut.rst_ni.value = 1
        self.holding = False

    def set_config(self, config):
        self.config = config
        self.dut.cfg_i.value = self.cfg_layout.pack(config)

    async def _drive(self):
        dut = self.dut
        probability = 1.0 / (1.0 + self.gap_mean)
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            tick = int(self.cycle % self.tick_cycles == 0)
            dut.tick_i.value = tick
            dut.tick_count_i.value = self.tick_count
            self.tick_count = (self.tick_count + tick) & 0xFFFFFFFF
            re, im = self.stimulus.re, self.stimulus.im
            total = len(re)
            if self.holding:
                dut.sample_valid_i.value = 0
            elif self.position < total and (self.gap_mean == 0 or self.rng.random() < probability):
                dut.sample_i.value = ((int(im[self.position]) & 0xFFF) << 12) | (int(re[self.position]) & 0xFFF)
                dut.sample_valid_i.value = 1
                self.position += 1
            else:
                dut.sample_valid_i.value = 0
                if self.position >= total:
                    self.done = True

    def note(self, text):
        self.dut._log.info("sample %d (symbol %.0f): %s", self.position, self.position / 4, text)

    async def _monitor(self):
        dut = self.dut
        obs = self.observed
        state = locks = None
        newest_seq = None
        crec_seq = None
        step = None
        blocked = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            obs = self.observed
            if self.holding:
                state = locks = newest_seq = crec_seq = step = blocked = None
                continue
            now_state = int(dut.acq_stat_state.value)
            now_locks = (int(dut.timing_acq_lock.value), int(dut.crec_acq_lock.value), int(dut.fs_acq_locked.value))
            if now_state != state:
                self.note(f"acquisition state {STATE_NAMES[now_state] if now_state < 6 else now_state}")
                state = now_state
            if now_locks != locks:
                self.note("locks timing %d carrier %d frame %d" % now_locks)
                locks = now_locks
                if obs.first_lock is None and now_locks[0] and now_locks[1]:
                    obs.first_lock = self.position
            if int(dut.search_acq_done.value):
                found = int(dut.search_acq_found.value)
                total = dut.search_acq_offset.value.to_signed() + dut.acq_derot_fcw.value.to_signed()
                obs.search.append((self.position, found, total))
                self.note(f"search done, found {found}, FCW {total / 2**32 * 4:+.5f} Rs")
            if int(dut.ingest_derot_valid.value):
                iq = self.sample_layout.unpack(int(dut.ingest_derot_sample.value))["iq"]
                obs.ingest_power += signed16(iq["re"]) ** 2 + signed16(iq["im"]) ** 2
                obs.ingest_count += 1
            # carrier recovery takes a step with the symbol entering in its cycle or the next one
            if int(dut.acq_crec_step_valid.value):
                step = dut.acq_crec_step.value.to_signed()
            if int(dut.interp_crec_valid.value):
                crec_seq = self.symbol_layout.unpack(int(dut.interp_crec_symbol.value))["seq"]
                if step is not None:
                    obs.steps.append((self.position, step, crec_seq))
                    self.note(f"FCW step {step} taken by symbol {crec_seq}")
                    step = None
            if int(dut.crec_demap_valid.value):
                symbol = self.carrier_layout.unpack(int(dut.crec_demap_symbol.value))
                obs.magnitude_sum += symbol["magnitude"]
                obs.magnitude_count += 1
                if self.record_carrier:
                    obs.carrier.append((symbol["seq"], symbol["phase"], 1 << (symbol["modulation"] + 1)))
            now_blocked = int(dut.ingest_acq_blocked.value)
            if now_blocked != blocked:
                obs.blocked.append((self.position, now_blocked))
                self.note(f"detector tag {now_blocked}")
                blocked = now_blocked
            if self.events_layout.unpack(int(dut.path_stat_events_o.value))["slip"]:
                obs.slip_events.append(self.position)
                self.note("slip event")
            if int(dut.acq_ingest_reload.value):
                obs.reloads.append(self.position)
                self.note("blockage reference reloaded")
            if int(dut.demap_fs_valid.value):
                newest_seq = self.demap_layout.unpack(int(dut.demap_fs_symbol.value))["seq"]
            if int(dut.fs_crec_desc_valid.value):
                desc = self.desc_layout.unpack(int(dut.fs_crec_desc.value))
                obs.descriptors.append((newest_seq, crec_seq, desc))
                if crec_seq is not None and ((crec_seq - desc["start_seq"]) & SEQ_MASK) < 0x8000:
                    obs.late_descriptors.append((crec_seq, desc))
            if int(dut.path_dil_tok_valid_o.value):
                token = self.token_layout.unpack(int(dut.path_dil_tok_o.value))
                obs.tokens.append((self.position, token))
                if token["kind"] != TOK_BYTE:
                    d = token["desc"]
                    self.note(f"token {TOKEN_NAMES[token['kind']]} frame {d['frame_count']} b {d['b']} "
                              f"mod {d['modulation']}")
            if int(dut.path_report_valid_o.value):
                obs.reports.append((self.position, self.report_layout.unpack(int(dut.path_report_o.value))))
            if int(dut.search_saturate.value):
                obs.search_saturations += 1
            flags = int(dut.stat_saturation_mask.value)
            if flags != 0 and flags != obs.saturations:
                obs.saturations = flags
                self.note(f"saturation mask {flags:#011x}")

    async def run(self, limit_cycles, stop=None):
        """Run until the samples are out and the pipeline has emptied, or stop() holds."""
        tail = 0
        start = self.cycle
        while True:
            await RisingEdge(self.dut.clk_i)
            if stop is not None and stop():
                return
            if self.done:
                tail += 1
                if tail > 3000:
                    return
            if self.cycle - start > limit_cycles:
                raise AssertionError(f"watchdog: {limit_cycles} cycles")


# SCOREBOARD
def expected_bursts(schedule):
    out = []
    for frame_index, burst in schedule.bursts:
        frame = schedule.frames[frame_index]
        out.append((burst_desc(frame, burst), burst.payload, burst.modulation))
    return out


@dataclass
class TokenCheck:
    bursts: int = 0  # bursts delivered whole
    first_burst: int | None = None  # schedule index of the first burst seen
    bit_errors: dict = field(default_factory=dict)  # modulation -> wrong payload bits
    erased: int = 0
    bytes_checked: dict = field(default_factory=dict)
    errors: list = field(default_factory=list)


def check_tokens(tokens, schedule):
    """Token grammar and bytes against the transmitted bursts.

    From the first START on, every burst of the schedule must follow in order
    as START, P bytes, END and CLEAN, or UNVERIFIED where the next unique word
    position was blocked, except the last, which may lack its verdict. Wrong bits are counted per modulation and judged by the caller.
    """
    expected = expected_bursts(schedule)
    index = {(d["frame_count"], d["b"]): i for i, (d, _, _) in enumerate(expected)}
    result = TokenCheck()
    kinds = [t["kind"] for _, t in tokens]
    position = 0
    while position < len(tokens) and kinds[position] != TOK_START:
        result.errors.append(f"token {TOKEN_NAMES[kinds[position]]} before the first START")
        position += 1
    if position == len(tokens):
        result.errors.append("no burst START seen")
        return result
    first = tokens[position][1]["desc"]
    burst = index.get((first["frame_count"], first["b"]))
    if burst is None:
        result.errors.append(f"first START names no sent burst: {first}")
        return result
    result.first_burst = burst
    while position < len(tokens) and burst < len(expected):
        desc, payload, modulation = expected[burst]
        sample, token = tokens[position]
        if token["kind"] != TOK_START or token["desc"] != desc:
            result.errors.append(f"burst {burst}: expected START {desc}, got {TOKEN_NAMES[token['kind']]} "
                                 f"{token['desc']} at sample {sample}")
            return result
        position += 1
        received = []
        erased = 0
        while position < len(tokens) and tokens[position][1]["kind"] == TOK_BYTE:
            received.append(tokens[position][1]["data"])
            erased += tokens[position][1]["erased"]
            position += 1
        if len(received) != len(payload):
            if position == len(tokens):
                break
            result.errors.append(f"burst {burst}: {len(received)} bytes of {len(payload)}")
            return result
        wrong = sum(bin(a ^ b).count("1") for a, b in zip(received, payload))
        result.bit_errors[modulation] = result.bit_errors.get(modulation, 0) + wrong
        result.bytes_checked[modulation] = result.bytes_checked.get(modulation, 0) + len(payload)
        result.erased += erased
        for kinds_allowed in ((TOK_END,), (TOK_CLEAN, TOK_UNVERIFIED)):
            if position == len(tokens):
                break
            token = tokens[position][1]
            if token["kind"] not in kinds_allowed or token["desc"] != desc:
                expected_names = " or ".join(TOKEN_NAMES[kind] for kind in kinds_allowed)
                result.errors.append(f"burst {burst}: expected {expected_names}, got "
                                     f"{TOKEN_NAMES[token['kind']]} {token['desc']}")
                return result
            position += 1
        else:
            result.bursts += 1
        burst += 1
    if position < len(tokens):
        result.errors.append(f"{len(tokens) - position} tokens after the last sent burst")
    return result
