import bisect
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from dil_model import TOK_MISSING, TOK_START, Beat, DeinterleaverModel
from dil_stim import MeetBackstop

CLOCK_PS = 2500
EVENT_LATENCY = (3, 3)  # token cycle to its event pulse, low and high
SETTLE_CYCLES = 6       # idle after a start whose bank is either free or not
STARVE_CYCLES = 256     # ready cycles without a beat while the model holds a readable frame

# cycles per symbol at 1, 10 and 100 Msym/s with the 400 MHz clock
PERIOD_1MSYM = 400
PERIOD_10MSYM = 40
PERIOD_100MSYM = 4


class SymbolClock:
    """Cycles of the symbol_i pulses: one every period cycles, or period +- jitter at random.

    A pulse "in cycle c" is driven with the token of cycle c and sampled at the same edge.
    """

    def __init__(self, period, jitter=0, seed=0, phase=0):
        assert period >= 1 and 0 <= jitter < period
        self.period = period
        self.jitter = jitter
        self.rng = random.Random(seed)
        self.cycles = [phase]

    def _extend(self, cycle):
        while self.cycles[-1] <= cycle:
            step = self.period
            if self.jitter:
                step += self.rng.randint(-self.jitter, self.jitter)
            self.cycles.append(self.cycles[-1] + step)

    def pulse(self, cycle):
        self._extend(cycle)
        index = bisect.bisect_left(self.cycles, cycle)
        return self.cycles[index] == cycle

    def next_pulse(self, cycle):
        """First pulse cycle at or after cycle."""
        self._extend(cycle)
        return self.cycles[bisect.bisect_left(self.cycles, cycle)]

    def nth_after(self, cycle, count, inclusive=False):
        """Cycle of the count-th pulse after cycle (from cycle itself when inclusive)."""
        self._extend(cycle)
        index = bisect.bisect_left(self.cycles, cycle) if inclusive else bisect.bisect_right(self.cycles, cycle)
        self._extend(cycle + (count + 1) * (self.period + self.jitter))
        return self.cycles[index + count - 1]


class Bench:
    def __init__(self, dut, symbol_period, seed, jitter=0):
        self.dut = dut
        self.rng = random.Random(seed)
        # the symbol clock has its own generator, so the streams drawn from rng stay as they were
        phase = random.Random(seed + 2000).randrange(symbol_period)
        self.symbols = SymbolClock(symbol_period, jitter, seed=seed + 1000, phase=phase)
        self.model = DeinterleaverModel(self.symbols)
        # the model closes a frame at the earliest backstop instant less the margin, so up to a
        # symbol period and the margin before the unit
        self.starve_limit = STARVE_CYCLES + 2 * symbol_period
        self.starved = 0
        self.cycle = 0
        self.overflow_seen = []
        self.dropped_seen = []
        self.beats = []         # (cycle, Beat) of every transfer
        self.errors = []
        self.settled = 0        # starts whose bank was settled from the pulse
        self.stream = []
        self.position = 0
        self.idle_left = 0
        self.wait_until = None
        self.watchdog = None
        self.hold_backstop = True  # no token in the window around a backstop instant
        self.aim_cycle = None   # backstop instant plus offset for the next token
        self.aim_probes = []    # cycle and kind of aimed tokens still to be classified
        self.close_before_decision = 0
        self.meetings = {"start at": 0, "missing at": 0, "before": 0, "after": 0, "farther": 0,
                         "not live": 0}

    # ------------------------------------------------------------------
    async def start(self, watchdog):
        self.watchdog = watchdog
        self.dut.rst_ni.value = 0
        self.drive_idle()
        self.dut.symbol_i.value = 0
        self.dut.cw_ready_i.value = 0
        Clock(self.dut.clk_i, CLOCK_PS, unit="ps", impl="gpi").start(start_high=False)
        await self.reset(8)

    async def reset(self, cycles):
        self.dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self.drive_symbol()
            if int(self.dut.cw_valid_o.value):
                self.fail("cw_valid_o high during reset")
        self.dut.rst_ni.value = 1
        self.model = DeinterleaverModel(self.symbols)
        self.starved = 0
        self.overflow_seen = []
        self.dropped_seen = []
        self.wait_until = None
        self.aim_cycle = None
        self.aim_probes = []
        # a loaded stream starts on the first clock edge out of reset
        self.drive_token()

    def drive_idle(self):
        self.dut.tok_valid_i.value = 0
        self.dut.tok_i.value = 0

    def drive_symbol(self):
        self.dut.symbol_i.value = int(self.symbols.pulse(self.cycle))

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        raise AssertionError(self.errors[-1])

    # ------------------------------------------------------------------
    def load(self, items):
        self.stream = list(items)
        self.position = 0
        self.idle_left = 0

    def stream_done(self):
        return self.position >= len(self.stream) and self.idle_left == 0 \
            and self.wait_until is None

    def next_token(self):
        """Token for this cycle, or None for an idle cycle."""
        cycle = self.cycle
        if self.wait_until is not None:
            if cycle < self.wait_until:
                return None
            start = self.wait_until - SETTLE_CYCLES
            pulses = [c for c in self.overflow_seen if start < c <= self.wait_until]
            self.model.settle(accepted=not pulses)
            self.settled += 1
            self.wait_until = None
        if self.idle_left:
            self.idle_left -= 1
            return None
        if self.position >= len(self.stream):
            return None
        item = self.stream[self.position]
        if isinstance(item, int):
            self.position += 1
            self.idle_left = item - 1
            return None
        if isinstance(item, MeetBackstop):
            if self.aim_cycle is None:
                if not self.model.live():
                    self.meetings["not live"] += 1
                    self.position += 1
                    return None
                self.aim_cycle = self.model.deadline + item.offset
            if cycle < self.aim_cycle:
                return None
            # a new frame's token closes the live frame on either side of the instant
            self.aim_cycle = None
            self.position += 1
            item = self.stream[self.position]
            assert item.kind in (TOK_START, TOK_MISSING), "aimed token opens no frame"
            self.aim_probes.append((cycle, item.kind))
        elif self.hold_backstop and self.model.backstop_window(cycle):
            return None
        self.position += 1
        if self.model.process(item, cycle) == "either":
            self.wait_until = cycle + SETTLE_CYCLES
        return item

    async def step(self, ready_fn):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        if self.cycle > self.watchdog:
            self.fail(f"watchdog: test ran past {self.watchdog} cycles")
        dut = self.dut
        valid = int(dut.cw_valid_o.value)
        if int(dut.frame_overflow_o.value):
            self.overflow_seen.append(self.cycle)
        if int(dut.burst_dropped_o.value):
            self.dropped_seen.append(self.cycle)
        ready = ready_fn(self.cycle)
        dut.cw_ready_i.value = ready
        if valid and ready:
            beat = Beat.unpack(int(dut.cw_o.value))
            self.beats.append((self.cycle, beat))
            error = self.model.take_beat(beat)
            if error:
                self.fail(error)
            self.starved = 0
        elif not (self.model.frames and self.model.frames[0].closed):
            self.starved = 0
        elif ready:
            self.starved += 1
            if self.starved > self.starve_limit:
                self.fail(f"frame {self.model.frames[0].fc} readable in the model, "
                          f"no beat in {self.starved} ready cycles")
        if self.aim_probes:
            self.probe_meeting()
        self.model.advance(self.cycle)
        self.drive_symbol()
        self.drive_token()

    def probe_meeting(self):
        """Where the backstop of the closed frame fell against an aimed token, read from the write side.

        A token presented in cycle c is decided in cycle c + 2, so the close falls in c + 1 (after),
        c + 2 (at) or, had the token not come, c + 3 (before: the count has reached the limit in c + 2).
        """
        write = self.dut.u_write
        presented, kind = self.aim_probes[0]
        if self.cycle == presented + 1:
            self.close_before_decision = int(write.backstop_close.value)
        elif self.cycle == presented + 2:
            self.aim_probes.pop(0)
            assert int(write.code_valid_q.value), "aimed token not in the decision stage"
            reached = int(write.frame_live.value) and not int(write.backstop_load_q.value) \
                and int(write.backstop_symbols_q.value) >= int(write.backstop_limit_q.value)
            if int(write.backstop_close.value):
                self.meetings["start at" if kind == TOK_START else "missing at"] += 1
            elif self.close_before_decision:
                self.meetings["after"] += 1
            elif reached:
                self.meetings["before"] += 1
            else:
                self.meetings["farther"] += 1

    def drive_token(self):
        token = self.next_token()
        if token is None:
            self.drive_idle()
        else:
            self.dut.tok_i.value = token.pack()
            self.dut.tok_valid_i.value = 1

    async def run(self, ready_fn, drain=True, cycles=None):
        """Drive the loaded stream; then wait for the output to drain."""
        if cycles is not None:
            for _ in range(cycles):
                await self.step(ready_fn)
            return
        while not self.stream_done():
            await self.step(ready_fn)
        # the last token is driven at a falling edge, so one more edge takes it in
        await self.step(ready_fn)
        if drain:
            await self.drain(ready_fn)

    async def drain(self, ready_fn):
        quiet = 0
        while quiet < 16:
            await self.step(ready_fn)
            idle = self.model.drained() and not int(self.dut.busy_o.value)
            quiet = quiet + 1 if idle else 0

    async def idle(self, cycles):
        """Idle cycles with the output stalled; only the symbol pulses wake the simulator."""
        self.drive_idle()
        self.dut.cw_ready_i.value = 0
        end = self.cycle + cycles
        while self.cycle < end:
            # a pulse driven now is dropped after one cycle
            if self.symbols.pulse(self.cycle):
                step = 1
            else:
                step = min(self.symbols.next_pulse(self.cycle + 1), end) - self.cycle
            # Wake half a cycle early and wait for the edge, because a timer that ends on a
            # falling edge lets the next FallingEdge fire in the same time step, which skips
            # a cycle and overwrites the pulse driven last.
            await Timer(step * CLOCK_PS - CLOCK_PS // 2, unit="ps")
            await FallingEdge(self.dut.clk_i)
            self.cycle += step
            self.drive_symbol()
        if self.cycle > self.watchdog:
            self.fail(f"watchdog: test ran past {self.watchdog} cycles")

    # ------------------------------------------------------------------
    def check_events(self):
        self.match_events("frame_overflow_o", self.model.overflow_cycles, self.overflow_seen)
        self.match_events("burst_dropped_o", self.model.dropped_cycles, self.dropped_seen)

    def match_events(self, name, expected, seen):
        if len(expected) != len(seen):
            self.fail(f"{name}: {len(seen)} pulses, expected {len(expected)} "
                      f"(expected at {expected[:8]}, seen at {seen[:8]})")
        low, high = EVENT_LATENCY
        for want, got in zip(expected, seen):
            if not low <= got - want <= high:
                self.fail(f"{name}: pulse at {got} for the token at {want}")

    def check_drained(self):
        if not self.model.drained():
            frame = self.model.frames[0]
            self.fail(f"frame {frame.fc} left {frame.out} of {frame.total} beats")
        if int(self.dut.busy_o.value):
            self.fail("busy_o high after the last beat")

    def frame_spans(self):
        """(first cycle, last cycle, beats) per output frame."""
        spans = []
        for cycle, beat in self.beats:
            if beat.frame_first and beat.cw_first:
                spans.append([cycle, cycle, 0])
            spans[-1][1] = cycle
            spans[-1][2] += 1
        return spans


def always(value):
    return lambda cycle: value


async def new_bench(dut, seed, watchdog, symbol_period=PERIOD_1MSYM, jitter=0):
    bench = Bench(dut, symbol_period, seed, jitter)
    await bench.start(watchdog)
    return bench
