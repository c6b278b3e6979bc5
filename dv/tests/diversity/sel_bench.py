import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from model.bglmodel import selector as sm

CLOCK_PS = 2500
TOKEN_MASK = (1 << sm.TOKEN_BITS) - 1


class SelectorBench:
    """Drives both paths' token streams into bgl_div_select and records everything it sends.

    Inputs are set at falling edges; a token set in cycle c is the arrival at
    cycle c of the model. Outputs are read at the falling edge after the
    clock edge that made them.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.schedule = {}  # cycle -> [token or None per path]
        self.symbols = {}   # cycle -> symbol bits
        self.outputs = []   # (cycle, Token)
        self.reports = []   # (cycle, Report)
        self.events = [0, 0, 0, 0]  # late_byte, header_mismatch, overflow, absent
        self.event_cycles = {name: [] for name in ("late_byte", "header_mismatch", "overflow", "absent")}
        self.symbol_in = []
        self.symbol_out = []
        self.errors = []
        self.last_cycle = 0
        self.inputs = [[], []]

    async def start(self, timeout):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.cfg_i.value = timeout
        self.drive_idle()
        Clock(dut.clk_i, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        await self.reset(6)

    async def restart(self, timeout):
        """Reset the unit and forget what was recorded."""
        self.dut.cfg_i.value = timeout
        await self.reset(6)
        self.schedule = {}
        self.symbols = {}
        self.outputs = []
        self.reports = []
        self.event_cycles = {name: [] for name in self.event_cycles}
        self.symbol_in = []
        self.symbol_out = []

    def drive_idle(self):
        self.dut.path_sel_tok_valid_i.value = 0
        self.dut.path_sel_tok_i.value = 0
        self.dut.path_sel_symbol_i.value = 0

    async def reset(self, cycles):
        self.dut.rst_ni.value = 0
        self.drive_idle()
        for number in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            # the first edge of the simulation may come before any clock edge has seen the reset
            if number and (int(self.dut.sel_dil_tok_valid_o.value) or int(self.dut.sel_report_valid_o.value)):
                self.errors.append(f"cycle {self.cycle}: output valid in reset")
        self.dut.rst_ni.value = 1

    def set_timeout(self, timeout):
        self.dut.cfg_i.value = timeout

    def load(self, streams, offset=2, symbol_rate=0.3):
        """streams: per path a list of (relative cycle, Token); returns the absolute arrival lists."""
        placed = []
        base = self.cycle + offset
        for path, stream in enumerate(streams):
            events = []
            for time, token in stream:
                cycle = base + time
                slot = self.schedule.setdefault(cycle, [None, None])
                assert slot[path] is None, f"two tokens of path {path} in cycle {cycle}"
                slot[path] = token
                events.append((cycle, token))
            placed.append(events)
        self.inputs = placed
        end = max([base] + [events[-1][0] for events in placed if events])
        for cycle in range(base, end + 1):
            bits = 0
            for path in range(2):
                if self.rng.random() < symbol_rate:
                    bits |= 1 << path
            if bits:
                self.symbols[cycle] = bits
        self.last_cycle = max(self.last_cycle, end)
        return placed

    def sample(self):
        dut = self.dut
        if int(dut.sel_dil_tok_valid_o.value):
            self.outputs.append((self.cycle, sm.Token.unpack(int(dut.sel_dil_tok_o.value) & TOKEN_MASK)))
        if int(dut.sel_report_valid_o.value):
            self.reports.append((self.cycle, sm.Report.unpack(int(dut.sel_report_o.value))))
        events = int(dut.sel_stat_events_o.value)
        for bit, name in enumerate(("absent", "overflow", "header_mismatch", "late_byte")):
            if events >> bit & 1:
                self.event_cycles[name].append(self.cycle)
        if int(dut.sel_dil_symbol_o.value):
            self.symbol_out.append(self.cycle)

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.sample()
        slot = self.schedule.pop(self.cycle, None)
        dut = self.dut
        if slot is None:
            dut.path_sel_tok_valid_i.value = 0
        else:
            valid = 0
            value = 0
            for path, token in enumerate(slot):
                if token is not None:
                    valid |= 1 << path
                    value |= token.pack() << (sm.TOKEN_BITS * path)
            dut.path_sel_tok_valid_i.value = valid
            dut.path_sel_tok_i.value = value
        bits = self.symbols.pop(self.cycle, 0)
        dut.path_sel_symbol_i.value = bits
        if bits & 1:
            self.symbol_in.append(self.cycle)

    async def run_until(self, cycle):
        while self.cycle < cycle:
            await self.step()

    async def idle(self, cycles):
        await self.run_until(self.cycle + cycles)

    # CHECKS
    def check(self, expected, tolerate_late_split=False, bursts_from=0, outputs_from=0, reports_from=0):
        """Output tokens, reports and event counts against the model; returns error strings."""
        errors = list(self.errors)
        observed = [token for cycle, token in self.outputs[outputs_from:]]
        cycles = [cycle for cycle, token in self.outputs[outputs_from:]]
        position = 0
        last_cycles = []
        errors += self.check_token_fields()
        for number, burst in enumerate(expected.bursts[bursts_from:]):
            for offset, token in enumerate(burst.tokens):
                if position >= len(observed):
                    errors.append(f"burst {number} ({burst.describe()}): output ended before token {offset} "
                                  f"({token})")
                    break
                got = observed[position]
                if not got.same(token):
                    errors.append(f"burst {number} ({burst.describe()}) token {offset}: got {got} at cycle "
                                  f"{cycles[position]}, expected {token}")
                    return errors[:20]
                position += 1
            else:
                last_cycles.append(cycles[position - 1])
                continue
            break
        if position < len(observed):
            errors.append(f"{len(observed) - position} tokens beyond the model's, first {observed[position]} at "
                          f"cycle {cycles[position]}")
        reports = self.reports[reports_from:]
        wanted = [burst.report for burst in expected.bursts[bursts_from:]]
        if len(reports) != len(wanted):
            errors.append(f"{len(reports)} selection reports, expected {len(wanted)}")
        late_sum = 0
        for number, ((cycle, got), want) in enumerate(zip(reports, wanted)):
            late_sum += got.late_bytes
            fields = (got.desc, got.copy, got.path0_bytes, got.path1_bytes)
            if fields != (want.desc, want.copy, want.path0_bytes, want.path1_bytes):
                errors.append(f"report {number}: {got}, expected {want}")
            elif not tolerate_late_split and got.late_bytes != want.late_bytes:
                errors.append(f"report {number}: late bytes {got.late_bytes}, expected {want.late_bytes}")
            if number < len(last_cycles) and cycle != last_cycles[number]:
                errors.append(f"report {number} in cycle {cycle}, the burst's last token left in "
                              f"{last_cycles[number]}")
        if late_sum != expected.late_bytes:
            errors.append(f"late bytes over the reports {late_sum}, model {expected.late_bytes}")
        counts = {name: len(cycles) for name, cycles in self.event_cycles.items()}
        model = dict(late_byte=expected.late_bytes, header_mismatch=expected.header_mismatches,
                     overflow=expected.overflows, absent=expected.absent)
        for name, value in model.items():
            if counts[name] != value:
                errors.append(f"{name} pulses {counts[name]}, model {value}")
        errors += self.check_symbols()
        return errors[:20]

    def check_token_fields(self):
        """Every token of a burst carries its descriptor, and control tokens carry zero byte fields."""
        errors = []
        desc = None
        for cycle, token in self.outputs:
            if token.kind in (sm.START, sm.MISSING):
                desc = token.desc
            if token.kind != sm.BYTE and (token.data, token.erased, token.reliability) != (0, 0, 0):
                errors.append(f"cycle {cycle}: {sm.KIND_NAMES[token.kind]} carries data {token.data:#x}, erased "
                              f"{token.erased}, reliability {token.reliability}")
            elif token.kind == sm.BYTE and token.desc != desc:
                errors.append(f"cycle {cycle}: byte with descriptor {token.desc}, burst {desc}")
            if len(errors) >= 5:
                break
        return errors

    def check_symbols(self):
        """sel_dil_symbol_o is path 0's symbol pulse one cycle later."""
        shifted = [cycle + 1 for cycle in self.symbol_in if cycle + 1 <= self.cycle]
        if self.symbol_out != shifted:
            first = next((i for i, (a, b) in enumerate(zip(self.symbol_out, shifted)) if a != b),
                         min(len(shifted), len(self.symbol_out)))
            return [f"symbol pulses: {len(self.symbol_out)} out for {len(shifted)} of path 0; first difference "
                    f"at pulse {first} (out {self.symbol_out[first:first + 3]}, path 0 + 1 "
                    f"{shifted[first:first + 3]})"]
        return []
