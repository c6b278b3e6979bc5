import sys
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "path"))

import pkg_layout  # noqa: E402
from model.bglmodel import store as sm  # noqa: E402

CLOCK_NS = 2.5
PREDICT_LIMIT_CYCLES = 40
UPDATE_CYCLES = 6  # from an update's tick to the first tick that can start the next (acquisition notes)
SETTLE_CYCLES = 6  # between operations, so that their order is the one the bench applied
TICK_HOLD_CYCLES = 40  # a tick count is held at least this long, as a 400 MHz clock sees a 1 us tick
# The stale age is computed by a divider of 48 steps, which starts one cycle after a register change
# is seen and ends at most LIMIT_CYCLES later; a change during a run waits for it first.
LIMIT_CYCLES = 56
ERROR_FIELDS = ("window", "freq_error", "drift_error")


def signed(value, bits=32):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class StoreBench:
    """Drives bgl_offset_store at falling edges and keeps the reference model in step.

    Every operation starts and ends at a falling edge. The tick count moves the cycle after the
    tick_i pulse, as a counter of the tick does.
    """

    def __init__(self, dut, config=None, rounding="floor"):
        self.dut = dut
        self.model = sm.OffsetStore(config or sm.Config(), rounding)
        self.cfg_layout = pkg_layout.package().layout("acq_cfg_t")
        self.now = 0
        self.total = 0
        self.rate = 0
        self.carrier = 0
        self.select = 0  # CTRL carrier select
        self.track = False
        self.loops = (False, False, False, False)  # timing gear, timing lock, carrier gear, carrier lock
        self.cycle = 0
        self.errors = []
        self.confirm_mod = 0
        self.done_events = []  # (cycle, hit, fcw, orders, rate, bound)
        self.saturate_pulses = 0
        self.unknown_saturate = 0

    # DRIVERS
    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("tick_i", "acq_store_confirm_i", "acq_store_track_i", "acq_store_predict_i",
                     "acq_store_restart_i", "acq_store_timing_gear_i", "timing_store_lock_i",
                     "acq_store_crec_gear_i", "crec_store_lock_i",
                     "regs_store_write_i", "regs_store_wstrb_i", "regs_store_addr_i", "regs_store_wdata_i",
                     "regs_store_raddr_i", "acq_store_carrier_i", "acq_store_confirm_mod_i",
                     "acq_store_total_fcw_i", "tick_count_i", "timing_store_rate_i"):
            getattr(dut, name).value = 0
        self.drive_config()
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self._monitor())
        await self.reset()

    async def reset(self, cycles=8):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        await self.cycles(cycles)
        dut.rst_ni.value = 1
        self.model = sm.OffsetStore(self.model.config, self.model.rounding)
        self.model.drive(carrier=self.carrier, **self.levels())
        self.saturate_pulses = 0
        await self.cycles(LIMIT_CYCLES)

    def drive_config(self):
        config = self.model.config
        fields = dict(enable=1, rolloff=2, carrier_select=self.select, short_gap_ticks=100, retry_ticks=20000,
                      warm_window=config.window, store_freq_error=config.freq_error,
                      store_drift_error=config.drift_error,
                      store_update_log2=config.update_log2, store_alpha_shift=config.alpha_shift,
                      store_beta_shift=config.beta_shift)
        self.dut.cfg_i.value = self.cfg_layout.pack(fields)

    async def set_config(self, **fields):
        """New configuration. A change of the window or the errors waits for the stale age to follow."""
        self.model.update_stale(self.now)
        self.model.config = replace(self.model.config, **fields)
        self.drive_config()
        await self.cycles(2 * LIMIT_CYCLES if set(fields) & set(ERROR_FIELDS) else SETTLE_CYCLES)
        self.model.update_stale(self.now)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1

    async def _monitor(self):
        dut = self.dut
        requested = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                requested = None
                continue
            flags = dut.saturate_o.value
            if not flags.is_resolvable:
                self.unknown_saturate += 1
            else:
                flags = int(flags)
                if flags & 0xE:
                    self.error(f"cycle {self.cycle}: saturate_o {flags:#x}, only bit 0 is a store site")
                self.saturate_pulses += flags & 1
            if int(dut.acq_store_predict_i.value):
                requested = self.cycle
            if int(dut.store_acq_predict_done_o.value):
                if requested is None:
                    self.error(f"cycle {self.cycle}: predict done with no request")
                self.done_events.append((self.cycle, int(dut.store_acq_hit_o.value),
                                         dut.store_acq_fcw_o.value.to_signed(),
                                         int(dut.store_acq_orders_o.value),
                                         dut.store_acq_rate_o.value.to_signed(),
                                         int(dut.store_acq_bound_o.value)))
                requested = None

    def error(self, text):
        if len(self.errors) < 40:
            self.dut._log.error(text)
        self.errors.append(text)

    # OPERATIONS
    def levels(self):
        timing_gear, timing_lock, crec_gear, crec_lock = self.loops
        return dict(track=self.track, timing_gear=timing_gear, timing_lock=timing_lock, crec_gear=crec_gear,
                    crec_lock=crec_lock, carrier_select=self.select)

    async def set_inputs(self, carrier=None, total=None, track=None, rate=None, select=None, loops=None):
        """Controller and loop levels. A new carrier also moves CTRL carrier select to it unless select
        is given, and track also sets both gears and locks unless loops is given."""
        dut = self.dut
        if rate is not None:
            self.rate = rate
            dut.timing_store_rate_i.value = rate & sm.RATE_MASK
        if carrier is not None:
            self.carrier = carrier
            dut.acq_store_carrier_i.value = carrier
            if select is None:
                select = carrier
        if select is not None:
            self.select = select
            self.drive_config()
        if total is not None:
            self.total = sm.wrap(total)
            dut.acq_store_total_fcw_i.value = self.total & 0xFFFFFFFF
        if track is not None:
            self.track = bool(track)
            dut.acq_store_track_i.value = int(track)
            if loops is None:
                loops = (track,) * 4
        if loops is not None:
            self.loops = tuple(bool(level) for level in loops)
            for name, level in zip(("acq_store_timing_gear_i", "timing_store_lock_i", "acq_store_crec_gear_i",
                                    "crec_store_lock_i"), self.loops):
                getattr(dut, name).value = int(level)
        self.model.drive(carrier=carrier, **self.levels())
        await self.cycles(SETTLE_CYCLES)

    async def restart(self):
        """A restart pulse of the controller."""
        self.dut.acq_store_restart_i.value = 1
        await self.cycles(1)
        self.dut.acq_store_restart_i.value = 0
        self.model.restart()
        await self.cycles(SETTLE_CYCLES)

    async def tick(self, step=1, hold=TICK_HOLD_CYCLES):
        """A tick_i pulse, then the count moves by step. A write due at this tick (re-anchor or
        alpha-beta step) is checked against the model, and its stamp is the count after the tick.
        Returns the kind of write, or None."""
        dut = self.dut
        due = self.model.tick()
        expected = None
        kind = None
        if due:
            kind = "anchor" if self.model.is_anchor(self.carrier) else "step"
            expected, saturated = self.model.write_terms(self.carrier, self.total, self.rate, self.confirm_mod)
            pulses = self.saturate_pulses
        dut.tick_i.value = 1
        await self.cycles(1)
        dut.tick_i.value = 0
        self.now = (self.now + step) & sm.TICK_MASK
        dut.tick_count_i.value = self.now
        # the specification gives no latency for an update, so one is read back after the hold used
        # for a count change
        await self.cycles(max(hold, TICK_HOLD_CYCLES) if due else hold)
        if due:
            words = await self.read_entry(self.carrier)
            stamp = words[sm.WORD_STAMP]
            wanted = expected.word(sm.WORD_FCW), expected.word(sm.WORD_DRIFT), expected.word(sm.WORD_INFO) & ~sm.INFO_STALE
            seen = words[sm.WORD_FCW], words[sm.WORD_DRIFT], words[sm.WORD_INFO] & ~sm.INFO_STALE
            if seen != wanted:
                self.error(f"tick {self.now}: {kind} of entry {self.carrier} on {self.total}: fcw, drift, info "
                           f"{[hex(w) for w in seen]}, model {[hex(w) for w in wanted]}")
            if stamp != self.now:
                self.error(f"tick {self.now}: update stamp {stamp}, expected {self.now}")
            if self.saturate_pulses - pulses != int(saturated):
                self.error(f"tick {self.now}: {self.saturate_pulses - pulses} saturation flags for a {kind} "
                           f"whose drift {'saturated' if saturated else 'did not saturate'}")
            self.model.track_update(self.carrier, self.total, self.now, self.rate, self.confirm_mod)
        self.model.update_stale(self.now)
        return kind

    async def tick_train(self, totals, spacing, rates=None, loops_at=None, tail_cycles=12):
        """Ticks spacing cycles apart, one per value of totals, as close as the update pipeline or
        closer. The measured total and the rate are those given for a tick in its own cycle and other
        values between ticks, so that a write shows the cycle it took them from. An interval that ends
        fewer than UPDATE_CYCLES after the tick of the update before it is skipped. loops_at maps
        (tick index, cycle offset from the tick) to new loop levels, applied in that cycle. The stamp
        word of the entry is read in every cycle. Returns the kinds of write due ("skipped" for a
        skipped one), and the stamps read and those of the model, each in order of change from the
        one before the train."""
        dut = self.dut
        rates = rates or [self.rate] * len(totals)
        loops_at = loops_at or {}
        kinds, stamps = [], []
        expected = [self.model.entries[self.carrier].stamp]
        free_at = self.cycle
        dut.regs_store_raddr_i.value = self.carrier << 2 | sm.WORD_STAMP

        def sample():
            stamp = int(dut.store_regs_rdata_o.value)
            if not stamps or stamps[-1] != stamp:
                stamps.append(stamp)

        def drive_loops(levels):
            self.loops = tuple(bool(level) for level in levels)
            for name, level in zip(("acq_store_timing_gear_i", "timing_store_lock_i", "acq_store_crec_gear_i",
                                    "crec_store_lock_i"), self.loops):
                getattr(dut, name).value = int(level)
            self.model.drive(**self.levels())

        for index, (total, rate) in enumerate(zip(totals, rates)):
            for offset in range(spacing):
                if offset == 0:
                    dut.tick_i.value = 1
                    dut.acq_store_total_fcw_i.value = sm.wrap(total) & 0xFFFFFFFF
                    dut.timing_store_rate_i.value = rate & sm.RATE_MASK
                else:
                    dut.acq_store_total_fcw_i.value = sm.wrap(total + 0x0010_0000) & 0xFFFFFFFF
                    dut.timing_store_rate_i.value = (-rate - 1) & sm.RATE_MASK
                # a change in the tick's own cycle reaches the model before the tick
                if (index, offset) in loops_at:
                    drive_loops(loops_at[index, offset])
                if offset == 0:
                    due = self.model.tick()
                    if due and self.cycle < free_at:
                        kinds.append("skipped")
                        self.model.skip()
                    elif due:
                        kinds.append("anchor" if self.model.is_anchor(self.carrier) else "step")
                        free_at = self.cycle + UPDATE_CYCLES
                        self.model.track_update(self.carrier, total, (self.now + 1) & sm.TICK_MASK, rate,
                                                self.confirm_mod)
                        if expected[-1] != self.model.entries[self.carrier].stamp:
                            expected.append(self.model.entries[self.carrier].stamp)
                    else:
                        kinds.append(None)
                await self.cycles(1)
                sample()
                if offset == 0:
                    dut.tick_i.value = 0
                    self.now = (self.now + 1) & sm.TICK_MASK
                    dut.tick_count_i.value = self.now
        self.total, self.rate = sm.wrap(totals[-1]), rates[-1]
        dut.acq_store_total_fcw_i.value = self.total & 0xFFFFFFFF
        dut.timing_store_rate_i.value = self.rate & sm.RATE_MASK
        for _ in range(tail_cycles):
            await self.cycles(1)
            sample()
        self.model.update_stale(self.now)
        return kinds, stamps, expected

    async def confirm(self, carrier, modulation, total=None, track=None):
        """A confirm pulse of the controller: a UW and a valid header on the carrier."""
        dut = self.dut
        if track is not None:
            await self.set_inputs(track=track)
        await self.set_inputs(carrier=carrier, total=total)
        dut.acq_store_confirm_mod_i.value = modulation
        dut.acq_store_confirm_i.value = 1
        await self.cycles(1)
        dut.acq_store_confirm_i.value = 0
        self.confirm_mod = modulation
        self.model.confirm(carrier, modulation)
        await self.cycles(SETTLE_CYCLES)

    async def predict(self, carrier, what="", limit=PREDICT_LIMIT_CYCLES):
        """Request, wait for done within the limit, compare hit, FCW, order set, rate and error bound
        with the model. Returns (hit, fcw, orders, bound)."""
        dut = self.dut
        if carrier != self.carrier:
            await self.set_inputs(carrier=carrier)
        count = len(self.done_events)
        start = self.cycle
        dut.acq_store_predict_i.value = 1
        await self.cycles(1)
        dut.acq_store_predict_i.value = 0
        while len(self.done_events) == count and self.cycle - start <= limit + 1:
            await self.cycles(1)
        expected = self.model.predict(carrier, self.now)
        if len(self.done_events) == count:
            self.error(f"{what}: no predict done within {limit} cycles")
            return None
        cycle, hit, fcw, orders, rate, bound = self.done_events[-1]
        latency = cycle - start
        if latency > limit:
            self.error(f"{what}: predict done {latency} cycles after the request, limit {limit}")
        observed = (hit, fcw, orders, bound)
        wanted = (int(expected.hit), expected.fcw, expected.orders, expected.bound)
        if rate != expected.rate:
            self.error(f"{what}: predict entry {carrier}: rate {rate}, model {expected.rate}")
        if observed != wanted:
            self.error(f"{what}: predict entry {carrier} at tick {self.now} (age {expected.age}): hit, fcw, orders, "
                       f"bound {observed}, model {wanted}")
        await self.cycles(SETTLE_CYCLES)
        return observed

    async def write(self, entry, word, data, strobe=0xF, settle=True):
        dut = self.dut
        dut.regs_store_addr_i.value = entry << 2 | word
        dut.regs_store_wdata_i.value = data & 0xFFFFFFFF
        dut.regs_store_wstrb_i.value = strobe
        dut.regs_store_write_i.value = 1
        await self.cycles(1)
        dut.regs_store_write_i.value = 0
        dut.regs_store_wstrb_i.value = 0
        self.model.register_write(entry << 2 | word, data & 0xFFFFFFFF, strobe, self.now)
        if settle:
            await self.cycles(SETTLE_CYCLES)

    async def preload(self, entry, fcw, drift, valid=True, orders=1):
        await self.write(entry, sm.WORD_FCW, fcw)
        await self.write(entry, sm.WORD_DRIFT, drift)
        await self.write(entry, sm.WORD_INFO, int(valid) | orders << sm.INFO_ORDERS_SHIFT)

    async def read_word(self, entry, word):
        """One read: raddr before an edge, the word after it."""
        dut = self.dut
        dut.regs_store_raddr_i.value = entry << 2 | word
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        value = int(dut.store_regs_rdata_o.value)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return value

    async def read_entry(self, entry):
        return [await self.read_word(entry, word) for word in range(4)]

    async def check_all(self, what):
        """Every word of every entry against the model."""
        self.model.update_stale(self.now)
        for entry in range(sm.ENTRIES):
            for word in range(4):
                value = await self.read_word(entry, word)
                expected = self.model.register_read(entry << 2 | word)
                if value != expected:
                    self.error(f"{what}: entry {entry} word {word} reads {value:#010x}, model {expected:#010x}")

    def finish(self):
        if self.unknown_saturate:
            self.error(f"saturate_o unknown in {self.unknown_saturate} cycles")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
