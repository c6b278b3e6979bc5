"""Frame sync testbench: symbol driver, carrier recovery stub and monitors."""

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, ReadOnly

import framing_model as fm

SEQ_MASK = 0xFFFF


def seq_reached(a, b):
    return ((a - b) & SEQ_MASK) < 0x8000


class Packed:
    """Field layout of a packed struct, first field at the MSB."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        out = {}
        shift = self.width
        for name, width in self.fields:
            shift -= width
            out[name] = (word >> shift) & ((1 << width) - 1)
        return out


DEMAP_SYMBOL = Packed(("seq", 16), ("blocked", 1), ("erased", 1), ("section", 2), ("modulation", 2),
                      ("bits", 3), ("reliability", 8), ("quality", 8), ("quality_valid", 1), ("phase", 16),
                      ("magnitude", 16))
SECTION_DESC = Packed(("start", 16), ("section", 2), ("modulation", 2), ("rotation", 3), ("confirm", 1))
BURST_DESC = Packed(("fc", 12), ("b", 4), ("n", 8), ("p", 6), ("m_minus1", 3), ("d_minus1", 4),
                    ("modulation", 2))
TOKEN = Packed(("kind", 3), ("desc", BURST_DESC.width), ("data", 8), ("erased", 1), ("reliability", 8))
REPORT = Packed(("desc", BURST_DESC.width), ("verdict", 2), ("esn0", 16), ("frequency", 32))
EVENTS = Packed(("burst", 1), ("uw_miss", 1), ("header_fail", 1), ("slip", 1), ("blockage", 1),
                ("cold_acq", 1), ("warm_acq", 1), ("warm_fail", 1), ("unverified", 1))
FRAME_CFG = Packed(("uw_threshold", 16), ("miss_limit", 4), ("verdict_bpsk", 8), ("verdict_qpsk", 8),
                   ("verdict_8psk", 8), ("verdict_walk", 8))


def burst_desc(word):
    return fm.BurstDesc(**BURST_DESC.unpack(word))


class CarrierStub:
    """Applies descriptors as carrier recovery does and demaps as the demapper does."""

    def __init__(self, stream, seq0, hunt_modulation):
        self.stream = stream
        self.seq0 = seq0
        self.hunt_modulation = hunt_modulation
        self.rotation = 0
        self.section = fm.SEC_HUNT
        self.modulation = hunt_modulation
        self.unconfirmed = True
        self.payload_start = None
        self.pending = deque()
        self.position = -1  # last symbol processed
        self.errors = []
        self.esn0 = deque()

    def seq(self, position):
        return (self.seq0 + position) & SEQ_MASK

    def receive(self, desc):
        if self.position >= 0 and seq_reached(self.seq(self.position), desc["start"]):
            self.errors.append(f"descriptor {desc} arrived after its start symbol "
                               f"(carrier recovery at {self.seq(self.position)})")
        self.pending.append(desc)

    def reseed(self):
        self.unconfirmed = True

    def process(self, position):
        self.position = position
        seq = self.seq(position)
        while self.pending and seq_reached(seq, self.pending[0]["start"]):
            self.apply(self.pending.popleft())
        s = self.stream
        k = (s.points[position] + s.rotation[position] - self.rotation) % 8
        phase = (k * 8192 + s.jitter[position]) & SEQ_MASK
        blocked = s.blocked[position]
        modulation = self.modulation
        return DEMAP_SYMBOL.pack(
            seq=seq, blocked=int(blocked),
            erased=int(blocked or s.erased[position] or self.unconfirmed),
            section=self.section, modulation=modulation,
            bits=fm.demap_bits(phase, modulation),
            reliability=0 if blocked else s.reliability[position],
            quality=s.quality[position], quality_valid=int(s.quality_valid[position]),
            phase=phase, magnitude=0x4000)

    def apply(self, desc):
        if self.section == fm.SEC_PAYLOAD and desc["section"] != fm.SEC_PAYLOAD:
            self.esn0.append(self.payload_start)
        self.rotation = (self.rotation + desc["rotation"]) % 8
        section = desc["section"]
        if section == fm.SEC_HUNT:
            self.modulation = self.hunt_modulation
        elif section == fm.SEC_HEADER:
            self.modulation = fm.MOD_BPSK
        elif section == fm.SEC_PAYLOAD:
            self.modulation = desc["modulation"] if desc["modulation"] != fm.MOD_RSVD else fm.MOD_8PSK
            self.payload_start = desc["start"]
        self.section = section
        if desc["confirm"]:
            self.unconfirmed = False


class FrameSyncBench:
    def __init__(self, dut, stream, *, latency=6, spacing=(3, 3), seq0=0, miss_limit=2,
                 threshold=40, restart_at=None, restart_delay=0, hold=None, rng=None,
                 hunt_modulation=fm.MOD_QPSK, verdict_quality=(0x20, 0x20, 0x20)):
        self.dut = dut
        self.stream = stream
        self.latency = latency
        self.spacing = spacing
        self.seq0 = seq0
        self.miss_limit = miss_limit
        self.threshold = threshold
        self.verdict_quality = verdict_quality  # BPSK, QPSK, 8PSK
        self.restart_at = restart_at
        self.restart_delay = restart_delay  # extra cycles between the symbol and the restart
        self.hold = hold  # newest positions when the idle hold is raised and released
        self.rng = rng
        self.stub = CarrierStub(stream, seq0, hunt_modulation)
        self.newest = -1
        self.tokens = []
        self.descriptors = []   # (desc, newest position at arrival)
        self.reports = []
        self.events = dict(burst=0, uw_miss=0, header_fail=0, slip=0, unverified=0)
        self.uw_found = 0
        self.confirms = []
        self.symbols_in = 0
        self.symbols_counted = 0
        self.cycles = 0
        self.hold_age = 0
        self.hold_lock_latency = []  # cycles from each hold to frame lock reading 0
        self.hold_errors = []

    def position(self, seq):
        """Stream position of a sequence number near the newest symbol."""
        offset = (seq - self.seq0 - self.newest) & SEQ_MASK
        if offset >= 0x8000:
            offset -= 0x10000
        return self.newest + offset

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        dut.rst_ni.value = 0
        dut.symbol_valid_i.value = 0
        dut.symbol_i.value = 0
        dut.esn0_valid_i.value = 0
        dut.esn0_i.value = 0
        dut.acq_fs_restart_i.value = 0
        dut.acq_fs_hold_i.value = 0
        dut.crec_fs_valid_i.value = 0
        dut.crec_fs_phase_i.value = 0
        dut.crec_fs_integrator_i.value = 0
        bpsk, qpsk, psk8 = self.verdict_quality
        dut.cfg_i.value = FRAME_CFG.pack(uw_threshold=self.threshold, miss_limit=self.miss_limit,
                                         verdict_bpsk=bpsk, verdict_qpsk=qpsk, verdict_8psk=psk8)
        await ClockCycles(dut.clk_i, 5)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 3)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.cycles += 1
            if dut.fs_crec_desc_valid_o.value:
                desc = SECTION_DESC.unpack(int(dut.fs_crec_desc_o.value))
                self.descriptors.append((desc, self.newest))
                self.stub.receive(desc)
            if dut.fs_tok_valid_o.value:
                word = TOKEN.unpack(int(dut.fs_tok_o.value))
                kind = word["kind"]
                if kind == fm.TOK_BYTE:
                    self.tokens.append(fm.Token(kind, data=word["data"], erased=word["erased"],
                                                reliability=word["reliability"]))
                else:
                    self.tokens.append(fm.Token(kind, burst_desc(word["desc"]), erased=word["erased"]))
            if dut.fs_report_valid_o.value:
                word = REPORT.unpack(int(dut.fs_report_o.value))
                esn0 = word["esn0"]
                self.reports.append((burst_desc(word["desc"]), esn0, word["verdict"], word["frequency"]))
            events = EVENTS.unpack(int(dut.fs_stat_events_o.value))
            for name in self.events:
                self.events[name] += events[name]
            self.uw_found += int(dut.fs_acq_uw_found_o.value)
            if dut.fs_acq_confirm_o.value:
                self.confirms.append(int(dut.fs_acq_confirm_mod_o.value))
            self.symbols_counted += int(dut.fs_dil_symbol_o.value)
            self.watch_hold(events)

    def watch_hold(self, events):
        """Frame lock falls soon after the hold rises, and nothing is accepted while it lasts."""
        dut = self.dut
        if not dut.acq_fs_hold_i.value:
            self.hold_age = 0
            return
        self.hold_age += 1
        locked = bool(dut.fs_acq_locked_o.value)
        if not locked and len(self.hold_lock_latency) < self.hold_count():
            self.hold_lock_latency.append(self.hold_age - 1)
        if self.hold_age > 3:
            found = int(dut.fs_acq_uw_found_o.value) + events["burst"] + int(dut.fs_report_valid_o.value)
            if (locked or found) and not self.hold_errors:
                self.hold_errors.append(f"held {self.hold_age} cycles: locked {int(locked)}, "
                                        f"UW found or burst or report {found} (first cycle shown)")

    def hold_count(self):
        return 0 if self.hold is None else 1

    async def run(self):
        dut = self.dut
        await self.reset()
        cocotb.start_soon(self.monitor())
        outgoing = deque()
        total = len(self.stream.points)
        for step in range(total + self.latency):
            if step < total:
                outgoing.append(self.stub.process(step))
            if step >= self.latency:
                await RisingEdge(dut.clk_i)
                dut.symbol_i.value = outgoing.popleft()
                dut.symbol_valid_i.value = 1
                self.symbols_in += 1
                self.newest = step - self.latency
                await RisingEdge(dut.clk_i)
                dut.symbol_valid_i.value = 0
                gap = self.spacing[0] if self.rng is None else self.rng.randint(*self.spacing)
                idle = gap - 1
                if self.restart_at == self.newest:
                    await ClockCycles(dut.clk_i, 1 + self.restart_delay)
                    idle -= self.restart_delay
                    dut.acq_fs_restart_i.value = 1
                    self.stub.reseed()
                    await RisingEdge(dut.clk_i)
                    dut.acq_fs_restart_i.value = 0
                    idle -= 2
                if self.hold is not None and self.newest in self.hold:
                    # The controller's cold entry comes with a restart pulse in
                    # the cycle the hold falls.
                    await RisingEdge(dut.clk_i)
                    rise = self.newest == self.hold[0]
                    dut.acq_fs_hold_i.value = int(rise)
                    dut.acq_fs_restart_i.value = int(not rise)
                    self.stub.reseed()
                    await RisingEdge(dut.clk_i)
                    dut.acq_fs_restart_i.value = 0
                    idle -= 2
                if self.stub.esn0 and idle > 0:
                    await RisingEdge(dut.clk_i)
                    dut.esn0_i.value = self.stub.esn0.popleft()
                    dut.esn0_valid_i.value = 1
                    await RisingEdge(dut.clk_i)
                    dut.esn0_valid_i.value = 0
                    idle -= 2
                if idle > 1:
                    await ClockCycles(dut.clk_i, idle - 1)
        await ClockCycles(dut.clk_i, 40)

    # ------------------------------------------------------------------
    # checks against the model
    # ------------------------------------------------------------------
    def check(self, expected, log):
        errors = list(self.stub.errors)
        got = [t.key() for t in self.tokens]
        want = [t.key() for t in expected.tokens]
        if got != want:
            first = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
            errors.append(f"token {first} differs: got {self.tokens[first:first + 4]} "
                          f"expected {expected.tokens[first:first + 4]} "
                          f"({len(got)} tokens, {len(want)} expected)")
        errors += self.check_descriptors(expected)
        errors += self.hold_errors
        if len(self.hold_lock_latency) != self.hold_count():
            errors.append("frame lock did not read 0 while held")
        elif self.hold is not None:
            log.info("frame lock read 0 %d cycles after the hold rose", self.hold_lock_latency[0])
        want_reports = [(d, (e + self.seq0) & SEQ_MASK, v, 0) for d, e, v in expected.reports]
        if self.reports != want_reports:
            errors.append(f"reports {self.reports} expected {want_reports}")
        if self.events != expected.events:
            errors.append(f"events {self.events} expected {expected.events}")
        if self.uw_found != expected.uw_found:
            errors.append(f"UW found {self.uw_found} expected {expected.uw_found}")
        if self.confirms != expected.confirms:
            errors.append(f"carrier confirms {self.confirms} expected {expected.confirms}")
        if self.symbols_counted != self.symbols_in:
            errors.append(f"{self.symbols_counted} symbol pulses for {self.symbols_in} symbols")
        if bool(self.dut.fs_acq_locked_o.value) != expected.locked_at_end:
            errors.append(f"locked {int(self.dut.fs_acq_locked_o.value)} expected {expected.locked_at_end}")
        leads = {}
        for desc, newest in self.descriptors:
            section = desc["section"]
            leads[section] = min(leads.get(section, 1 << 16), self.position_at(desc["start"], newest) - newest)
        log.info("shortest descriptor lead per section %s", leads)
        log.info("tokens %d, descriptors %d, reports %d, events %s, %d cycles",
                 len(self.tokens), len(self.descriptors), len(self.reports), self.events, self.cycles)
        for error in errors:
            log.error(error)
        assert not errors, f"{len(errors)} mismatches"

    def check_descriptors(self, expected):
        errors = []
        got = self.descriptors
        want = expected.descriptors
        if len(got) != len(want):
            errors.append(f"{len(got)} descriptors, {len(want)} expected")
        for index, ((desc, newest), model) in enumerate(zip(got, want)):
            start = self.position_at(desc["start"], newest)
            lead = start - newest
            kind = model[0]
            fields = (desc["section"], desc["modulation"], desc["rotation"], desc["confirm"])
            text = f"descriptor {index} {desc} at {newest} (start {start}), model {model}"
            if kind == "fixed":
                if start != model[1] or fields != tuple(model[2:]):
                    errors.append(text)
            else:
                section, modulation, rotation, confirm = model[-4:]
                if desc["section"] != section or desc["rotation"] != rotation or desc["confirm"] != confirm:
                    errors.append(text)
                if section == fm.SEC_UW or section == fm.SEC_PAYLOAD:
                    if desc["modulation"] != modulation:
                        errors.append(text)
                if kind == "uw_after":
                    # next UW start, or pushed out to the descriptor lead
                    if start < model[1] or (start > model[1] and not self.movable_lead(lead)):
                        errors.append(text)
                elif not self.movable_lead(lead):
                    errors.append(text + " lead")
            if lead < fm.DESC_LEAD - 3:
                errors.append(text + f" lead {lead}")
        return errors

    @staticmethod
    def movable_lead(lead):
        # the monitor's newest symbol may be one ahead of the one frame sync used
        return fm.DESC_LEAD - 2 <= lead <= fm.DESC_LEAD

    def position_at(self, seq, newest):
        offset = (seq - self.seq0 - newest) & SEQ_MASK
        if offset >= 0x8000:
            offset -= 0x10000
        return newest + offset
