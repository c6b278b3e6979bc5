"""bgl_acq_ctrl sequencing against a behavioural stand-in of the search, loops and frame sync."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from acq_bench import start

INPUTS = ("cfg_i", "m_acq_log2_i", "tick_i", "sample_valid_i", "blocked_i", "search_done_i",
          "search_found_i", "search_offset_i", "timing_lock_i", "carrier_lock_i", "carrier_steady_i",
          "carrier_integrator_i", "frame_locked_i", "frame_uw_found_i", "frame_header_busy_i", "check_valid_i",
          "check_off_i", "check_strobe_i", "check_search_valid_i", "check_search_recent_i",
          "check_search_early_i",
          "frame_confirm_i", "frame_confirm_mod_i",
          "store_acq_predict_done_i", "store_acq_hit_i", "store_acq_fcw_i",
          "store_acq_rate_i", "store_acq_orders_i", "store_acq_bound_i", "search_m_log2_i", "warm_window_i")

# parameters of the bench build (test_acq.py): sample valids, then cycles, from an FCW move to its step
STEP_DELAY_SAMPLES = 6
STEP_DELAY_CYCLES = 3
SAMPLE_DENSITY = 0.6
# carrier recovery drops its lock two cycles after a reseed; the stand-in keeps it down this long
RESEED_LOCK_CYCLES = 6

# acq_state_e, rolloff_e, mod_e
IDLE, COLD, WARM, SETTLE, TRACK, BLOCKED = range(6)
ROLLOFF_005, ROLLOFF_010, ROLLOFF_020, ROLLOFF_035 = range(4)
MOD_BPSK, MOD_QPSK, MOD_8PSK = range(3)
# mod_set_t bits
SET_BPSK, SET_QPSK, SET_8PSK = 1, 2, 4

# path_events_t bits
EV_BLOCKAGE, EV_COLD, EV_WARM, EV_WARM_FAIL = 4, 3, 2, 1

TICK_CYCLES = 10
RS_8 = 1 << 27  # Rs/8 in FCW units

# the line check's angle, 2*pi = 2**20, is the reading in FCW units over 2**13
READING_SHIFT = 13
READING_MASK = (1 << 20) - 1

# the offset store answers a prediction this many cycles after the request (at most 40)
PREDICT_CYCLES = 35

# sample valids for which a warm start past the timing gap limit holds the carrier
SEED_WAIT_SAMPLES = 320

# sample valids from a warm line without both locks to the cold search
WARM_LOCK_SAMPLES = 1024

# SEARCH_WINDOW at reset, +-Rs/128
WARM_WINDOW = 1 << 23

# acq_cfg_t fields, least significant first: (name, width)
CFG_FIELDS = [("store_drift_error", 16), ("store_freq_error", 16), ("warm_window", 32),
              ("store_beta_shift", 4), ("store_alpha_shift", 4), ("store_update_log2", 4),
              ("trial_period_ticks", 16), ("trial_delay_ticks", 24), ("retry_ticks", 16),
              ("phase_gap_ticks", 24), ("short_gap_ticks", 16), ("base_fcw", 32),
              ("rolloff", 2), ("carrier_select", 4), ("restart", 1), ("enable", 1)]

DEFAULT_CFG = dict(enable=1, restart=0, carrier_select=0, rolloff=ROLLOFF_010, base_fcw=0x0123_4567,
                   short_gap_ticks=20, phase_gap_ticks=50, retry_ticks=100,
                   trial_delay_ticks=0, trial_period_ticks=0, store_update_log2=8, store_alpha_shift=1,
                   store_beta_shift=3, warm_window=WARM_WINDOW, store_freq_error=38_400, store_drift_error=38_339)


class Entry:
    """A prediction of the offset store: a hit unless stale, with the order set of the entry's
    trusted headers (one order given as mod_e stands for a set of that order alone)."""

    def __init__(self, fcw, order=None, rate=0, orders=None, bound=0, hit=True):
        self.fcw, self.rate, self.bound, self.hit = fcw, rate, bound, hit
        self.orders = orders if orders is not None else SET_8PSK if order >= MOD_8PSK else 1 << order


def pack_cfg(cfg):
    word, shift = 0, 0
    for name, width in CFG_FIELDS:
        word |= (cfg[name] & ((1 << width) - 1)) << shift
        shift += width
    return word


def wrap32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


class Bench:
    def __init__(self, dut, **cfg):
        self.dut = dut
        self.cfg = dict(DEFAULT_CFG, **cfg)
        self.cycle = 0
        self.log = []          # one dict of outputs per cycle
        self.errors = []
        self.rng = random.Random(7)
        self.samples_on = True
        self.carrier_lock = 0  # lock that the stand-in of carrier recovery reports when not reseeding
        self.carrier_steady = 0  # steady lock reported with that lock
        self.line_verdict = None  # latest verdict of the line check stand-in: None, "on" or "off"
        self.verdict_new = False  # a verdict given since the last cycle, strobed with it
        # offset from base_fcw that the line check reads in a cold search, or its two halves
        # (recent, early)
        self.search_reading = None
        self.reading_kept = False  # the stand-in keeps its reading through a clear
        self.timing_lock = 0   # lock that the stand-in of timing reports when not restarting
        self.store = {}        # carrier -> (fcw, order[, rate]) or Entry of a valid, fresh entry; others miss
        self.predictions = []  # (cycle, carrier) of each request

    def out(self, name):
        return self.dut._id(name, extended=False).value

    async def begin(self, m_acq_log2=0, watchdog=200_000):
        await start(self.dut, watchdog, INPUTS)
        self.dut.m_acq_log2_i.value = m_acq_log2
        self.dut.warm_window_i.value = WARM_WINDOW
        cocotb.start_soon(self.ticks())
        cocotb.start_soon(self.samples())
        cocotb.start_soon(self.carrier())
        cocotb.start_soon(self.line_check())
        cocotb.start_soon(self.timing())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.offset_store())
        self.write_cfg()

    def write_cfg(self, **changes):
        self.cfg.update(changes)
        self.dut.cfg_i.value = pack_cfg(self.cfg)

    async def ticks(self):
        while True:
            for _ in range(TICK_CYCLES - 1):
                await RisingEdge(self.dut.clk_i)
            self.dut.tick_i.value = 1
            await RisingEdge(self.dut.clk_i)
            self.dut.tick_i.value = 0

    async def samples(self):
        """Sample valids at the derotator input, which time the FCW steps."""
        while True:
            self.dut.sample_valid_i.value = int(self.samples_on and self.rng.random() < SAMPLE_DENSITY)
            await RisingEdge(self.dut.clk_i)

    async def carrier(self):
        """Carrier lock as carrier recovery gives it: a reseed clears it from its third cycle on,
        and a lock clear from its second cycle on, for as long as it lasts."""
        down = []
        clear = [0, 0]
        while True:
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.acq_crec_reseed_o.value):
                down = [False, False] + [True] * RESEED_LOCK_CYCLES
            clear = [clear[1], int(self.dut.acq_crec_lock_clear_o.value)]
            cleared = (down.pop(0) if down else False) or clear[0]
            self.dut.carrier_lock_i.value = 0 if cleared else self.carrier_lock
            self.dut.carrier_steady_i.value = 0 if cleared else self.carrier_lock and self.carrier_steady

    async def line_check(self):
        """Verdicts of the line check as the test sets them, each strobed in its first cycle; a
        clear drops the verdict in the next cycle, and the test gives the verdict on the new line
        again."""
        while True:
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.acq_check_clear_o.value):
                self.line_verdict = None
                self.verdict_new = False
                if not self.reading_kept:
                    self.search_reading = None
            self.dut.check_valid_i.value = int(self.line_verdict is not None)
            self.dut.check_search_valid_i.value = int(self.search_reading is not None)
            if self.search_reading is not None:
                halves = self.search_reading
                if not isinstance(halves, tuple):
                    halves = (halves, halves)
                self.dut.check_search_recent_i.value = (halves[0] >> READING_SHIFT) & READING_MASK
                self.dut.check_search_early_i.value = (halves[1] >> READING_SHIFT) & READING_MASK
            self.dut.check_off_i.value = int(self.line_verdict == "off")
            self.dut.check_strobe_i.value = int(self.verdict_new)
            self.verdict_new = False

    async def timing(self):
        """Timing lock as the timing tracker gives it: a restart clears it from its third cycle on."""
        down = []
        while True:
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.acq_timing_restart_o.value):
                down = [False, False] + [True] * RESEED_LOCK_CYCLES
            cleared = down.pop(0) if down else False
            self.dut.timing_lock_i.value = 0 if cleared else self.timing_lock

    async def offset_store(self):
        """Prediction answers of the offset store; a new request abandons the one in progress."""
        dut = self.dut
        countdown = None
        carrier = 0
        while True:
            await RisingEdge(dut.clk_i)
            dut.store_acq_predict_done_i.value = 0
            if int(dut.acq_store_predict_o.value):
                carrier = int(dut.acq_store_carrier_o.value)
                self.predictions.append((self.cycle, carrier))
                countdown = PREDICT_CYCLES - 1
            elif countdown is not None:
                countdown -= 1
                if countdown == 0:
                    countdown = None
                    entry = self.store.get(carrier)
                    if isinstance(entry, tuple):
                        entry = Entry(*entry)
                    dut.store_acq_hit_i.value = int(entry is not None and entry.hit)
                    if entry is not None:
                        dut.store_acq_fcw_i.value = entry.fcw & 0xFFFFFFFF
                        dut.store_acq_rate_i.value = entry.rate & 0xFFFFF
                        dut.store_acq_orders_i.value = entry.orders
                        dut.store_acq_bound_i.value = entry.bound
                    dut.store_acq_predict_done_i.value = 1

    async def confirm(self, modulation):
        """One confirm pulse of frame sync: a UW and a valid header of the given modulation."""
        self.dut.frame_confirm_mod_i.value = modulation
        self.dut.frame_confirm_i.value = 1
        await RisingEdge(self.dut.clk_i)
        self.dut.frame_confirm_i.value = 0

    async def monitor(self):
        dut = self.dut
        previous = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            now = dict(
                cycle=self.cycle,
                state=int(dut.acq_stat_state_o.value),
                fcw=dut.acq_derot_fcw_o.value.to_signed(),
                step_valid=int(dut.acq_crec_step_valid_o.value),
                step=dut.acq_crec_step_o.value.to_signed(),
                start=int(dut.acq_search_start_o.value),
                warm=int(dut.acq_search_warm_o.value),
                m_log2=int(dut.acq_search_m_log2_o.value),
                rolloff=int(dut.acq_mf_rolloff_o.value),
                timing_restart=int(dut.acq_timing_restart_o.value),
                timing_gear=int(dut.acq_timing_gear_o.value),
                timing_hold=int(dut.acq_timing_hold_o.value),
                timing_prior=int(dut.acq_timing_prior_o.value),
                timing_measure=int(dut.acq_timing_measure_o.value),
                rate_load=int(dut.acq_timing_rate_load_o.value),
                rate=dut.acq_timing_rate_o.value.to_signed(),
                reseed=int(dut.acq_crec_reseed_o.value),
                crec_gear=int(dut.acq_crec_gear_o.value),
                crec_hold=int(dut.acq_crec_hold_o.value),
                lock_clear=int(dut.acq_crec_lock_clear_o.value),
                m_hunt=int(dut.acq_crec_m_hunt_o.value),
                alternate=int(dut.acq_search_alternate_o.value),
                seed_warm=int(dut.acq_crec_seed_warm_o.value),
                bound=int(dut.acq_crec_rate_bound_o.value),
                fs_restart=int(dut.acq_fs_restart_o.value),
                check_clear=int(dut.acq_check_clear_o.value),
                reload=int(dut.acq_ingest_reload_o.value),
                trial=int(dut.acq_ingest_trial_o.value),
                events=int(dut.acq_stat_events_o.value),
                sample=int(dut.sample_valid_i.value),
                carrier=int(dut.acq_store_carrier_o.value),
                store_confirm=int(dut.acq_store_confirm_o.value),
                store_mod=int(dut.acq_store_confirm_mod_o.value),
                store_track=int(dut.acq_store_track_o.value),
                store_restart=int(dut.acq_store_restart_o.value),
                total=dut.acq_store_total_fcw_o.value.to_signed(),
            )
            if now["lock_clear"] and previous is not None and previous["state"] not in (WARM, IDLE, COLD) and \
                    self.cfg["enable"]:
                self.errors.append(f"cycle {self.cycle}: carrier lock cleared outside a search or idle")
            if previous is not None:
                if now["fcw"] != previous["fcw"] and now["state"] == TRACK and previous["state"] == TRACK:
                    self.errors.append(f"cycle {self.cycle}: FCW moved while tracking")
                if now["state"] == BLOCKED and not (now["timing_hold"] and now["crec_hold"]):
                    self.errors.append(f"cycle {self.cycle}: loops not held while blocked")
                if now["state"] == TRACK and previous["state"] == TRACK and now["rolloff"] != previous["rolloff"]:
                    self.errors.append(f"cycle {self.cycle}: roll-off changed while tracking")
            self.log.append(now)
            previous = now

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def until(self, predicate, limit, what):
        """Wait for a cycle whose outputs satisfy predicate; return that cycle's outputs."""
        first = len(self.log)
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            for entry in self.log[first:]:
                if predicate(entry):
                    return entry
            first = len(self.log)
        raise AssertionError(f"no {what} within {limit} cycles")

    async def settle(self):
        """Let the registered outputs follow the inputs just driven."""
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        return self.log[-1]

    async def search_result(self, found, offset, delay=50, m_log2=None):
        """Done of the search; m_log2 is the M of the frames that held the line, by default the
        search's own M."""
        dut = self.dut
        await self.cycles(delay)
        dut.search_found_i.value = found
        dut.search_offset_i.value = offset & 0xFFFFFFFF
        dut.search_m_log2_i.value = int(dut.acq_search_m_log2_o.value) if m_log2 is None else m_log2
        dut.search_done_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.search_done_i.value = 0

    async def locks(self, timing=1, carrier=1):
        self.timing_lock = timing
        self.carrier_lock = carrier
        return await self.settle()

    async def acquire(self, offset, m_log2=2, started=False):
        """Cold search through to tracking; returns the FCW found.

        started says that the search start has been seen already.
        """
        if not started:
            start_entry = await self.until(lambda e: e["start"], 100, "search start")
            assert start_entry["state"] == COLD and not start_entry["warm"]
            assert start_entry["m_log2"] == m_log2
        await self.search_result(1, offset)
        found = await self.until(lambda e: e["reseed"], 20, "carrier reseed")
        assert found["state"] == SETTLE
        await self.locks()
        entry = await self.until(lambda e: e["state"] == TRACK, 40, "tracking")
        return entry["fcw"]

    async def sample_valids(self, count, since):
        """Wait until count sample valids have been logged from cycle since on."""
        seen = sum(e["sample"] for e in self.log if e["cycle"] >= since)
        index = len(self.log)
        while seen < count:
            await RisingEdge(self.dut.clk_i)
            seen += sum(e["sample"] for e in self.log[index:])
            index = len(self.log)

    def pulses(self, name, since):
        return [e for e in self.log if e["cycle"] > since and e[name]]

    def step_errors(self):
        """FCW steps against the rule: a move without a reseed is sent as the change since the last
        step, after STEP_DELAY_SAMPLES sample valids from the move and then STEP_DELAY_CYCLES cycles
        (two more for the count and the output register); a later move starts the wait again, and a
        reseed drops the step."""
        errors = []
        credited = 0
        due = None  # log index at which the waiting step must appear
        previous = dict(fcw=0)  # reset value
        for index, now in enumerate(self.log):
            cycle = now["cycle"]
            if now["step_valid"]:
                if due != index:
                    errors.append(f"cycle {cycle}: step sent, expected at "
                                  f"{'none' if due is None else self.log[due]['cycle'] if due < len(self.log) else due}")
                if wrap32(credited + now["step"]) != now["fcw"] or now["step"] == 0:
                    errors.append(f"cycle {cycle}: step {now['step']} for an FCW change of {wrap32(now['fcw'] - credited)}")
                credited = now["fcw"]
                due = None
            elif due == index:
                if now["fcw"] != credited:
                    errors.append(f"cycle {cycle}: the step of an FCW move is missing")
                due = None
            if now["reseed"]:
                credited = now["fcw"]
                due = None
            elif now["fcw"] != previous["fcw"]:
                counted, last = 0, index - 1
                for later in range(index, len(self.log)):
                    if counted == STEP_DELAY_SAMPLES:
                        break
                    counted += self.log[later]["sample"]
                    last = later
                due = last + STEP_DELAY_CYCLES + 2 if counted == STEP_DELAY_SAMPLES else len(self.log) + 1
            previous = now
        return errors

    def check(self):
        errors = self.errors + self.step_errors()
        assert not errors, "; ".join(errors[:5])


@cocotb.test()
async def ctrl_cold(dut):
    """Enable, cold search, settling per loop, tracking with a still FCW."""
    bench = Bench(dut)
    await bench.begin()
    entry = await bench.until(lambda e: e["start"], 100, "cold search start")
    assert entry["state"] == COLD and entry["m_log2"] == 2 and not entry["warm"]
    assert entry["rolloff"] == ROLLOFF_035, "cold search runs with the 0.35 filter"
    assert entry["timing_restart"] and entry["fs_restart"] and not entry["events"]
    assert entry["crec_hold"] and not entry["timing_hold"] and entry["m_hunt"] == MOD_QPSK
    assert entry["fcw"] == DEFAULT_CFG["base_fcw"]

    # no line: a new cold search, the FCW reloaded with the same value sends no step
    await bench.search_result(0, 0)
    again = await bench.until(lambda e: e["start"], 20, "second cold search")
    assert again["state"] == COLD and again["fcw"] == DEFAULT_CFG["base_fcw"]

    offset = -(RS_8 // 3)
    await bench.search_result(1, offset)
    found = await bench.until(lambda e: e["reseed"], 20, "carrier reseed")
    assert found["state"] == SETTLE and not found["step_valid"], "a move with a reseed sends no step"
    assert found["fcw"] == wrap32(DEFAULT_CFG["base_fcw"] + offset)
    assert found["rolloff"] == ROLLOFF_010 and not found["crec_hold"]
    assert found["events"] >> EV_COLD & 1, "a found cold line counts one cold acquisition"
    assert len([e for e in bench.log if e["events"] >> EV_COLD & 1]) == 1

    # timing locks first and takes its tracking gear alone
    entry = await bench.locks(timing=1, carrier=0)
    assert entry["state"] == SETTLE and entry["timing_gear"] and not entry["crec_gear"]
    await bench.locks(timing=1, carrier=1)
    entry = await bench.until(lambda e: e["state"] == TRACK, 20, "tracking")
    assert entry["cycle"] > found["cycle"] + 2 + RESEED_LOCK_CYCLES
    assert entry["timing_gear"] and entry["crec_gear"]

    # roll-off written while tracking waits for the next acquisition
    bench.write_cfg(rolloff=ROLLOFF_020)
    dut.frame_locked_i.value = 1
    dut.carrier_integrator_i.value = 12345
    await bench.cycles(3000)
    assert bench.log[-1]["state"] == TRACK and bench.log[-1]["rolloff"] == ROLLOFF_010

    # a lost lock goes back to settling in the acquisition gear of that loop
    entry = await bench.locks(timing=1, carrier=0)
    assert entry["state"] == SETTLE and not entry["crec_gear"] and entry["timing_gear"]
    entry = await bench.locks()
    assert entry["state"] == TRACK
    bench.check()


@cocotb.test()
async def ctrl_blockage(dut):
    """Short gap resumes, long gap runs a warm search, a failed warm search goes cold, a stale gap goes cold."""
    bench = Bench(dut)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 5)
    dut.frame_locked_i.value = 1

    # short gap: held loops, then straight back to tracking
    mark = bench.cycle
    dut.blocked_i.value = 1
    entry = await bench.settle()
    assert entry["state"] == BLOCKED and entry["timing_hold"] and entry["crec_hold"]
    assert len([e for e in bench.log if e["cycle"] > mark and e["events"] >> EV_BLOCKAGE & 1]) == 1
    await bench.cycles(10 * TICK_CYCLES)
    dut.blocked_i.value = 0
    entry = await bench.settle()
    assert entry["state"] == TRACK and entry["timing_gear"] and entry["crec_gear"]
    assert not entry["timing_hold"] and not entry["crec_hold"] and entry["fcw"] == fcw
    assert not bench.pulses("start", mark) and not bench.pulses("fs_restart", mark)

    # long gap: the store is asked for the entry, and the warm search starts from its prediction
    integrator = 4321
    predicted = fcw + integrator + 999
    bench.store[0] = (predicted, MOD_QPSK)
    dut.carrier_integrator_i.value = integrator
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(60 * TICK_CYCLES)
    dut.blocked_i.value = 0
    returned = bench.cycle
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "warm search start")
    assert len(bench.predictions) == 1 and bench.predictions[0][1] == 0
    assert entry["cycle"] >= returned + PREDICT_CYCLES, "warm search before the prediction"
    assert all(e["state"] == BLOCKED for e in bench.log if returned < e["cycle"] < entry["cycle"])
    assert entry["state"] == WARM and entry["warm"] and entry["m_log2"] == 2
    assert entry["fcw"] == wrap32(predicted) and not entry["step_valid"]
    assert entry["reseed"] and entry["timing_restart"] and entry["fs_restart"]
    assert not entry["events"] and not entry["timing_prior"]
    assert entry["m_hunt"] == MOD_QPSK, "hunting after a warm search uses the stored order"

    # past the timing gap limit the carrier is held until the first timing estimate
    assert entry["crec_hold"], "a warm start past PHASE_GAP must hold the carrier"
    released = await bench.until(lambda e: not e["crec_hold"], 4 * SEED_WAIT_SAMPLES, "carrier release")
    valids = sum(e["sample"] for e in bench.log if entry["cycle"] < e["cycle"] <= released["cycle"])
    assert released["state"] == WARM and abs(valids - SEED_WAIT_SAMPLES) <= 1, (released, valids)
    await bench.search_result(1, -777)
    entry = await bench.until(lambda e: e["state"] == SETTLE, 20, "warm result")
    assert entry["events"] >> EV_WARM & 1 and not entry["step_valid"] and not entry["reseed"]
    entry = await bench.until(lambda e: e["step_valid"], 60, "warm result step")
    assert entry["step"] == -777
    dut.carrier_integrator_i.value = 0
    await bench.locks()
    entry = await bench.until(lambda e: e["state"] == TRACK, 20, "tracking after warm search")
    fcw = entry["fcw"]

    # warm search fails: cold search from the base FCW
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(60 * TICK_CYCLES)
    dut.blocked_i.value = 0
    await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "warm search start")
    await bench.search_result(0, 0)
    entry = await bench.until(lambda e: e["start"], 60, "cold search after the warm failure")
    assert entry["state"] == COLD and not entry["warm"] and entry["fcw"] == DEFAULT_CFG["base_fcw"]
    assert entry["events"] == 1 << EV_WARM_FAIL
    assert entry["rolloff"] == ROLLOFF_035
    await bench.acquire(RS_8 // 7, started=True)

    # invalid or stale entry: cold search on return
    bench.store.clear()
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(220 * TICK_CYCLES)
    dut.blocked_i.value = 0
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "cold search after a stale gap")
    assert entry["state"] == COLD and not entry["warm"]
    bench.check()


@cocotb.test()
async def ctrl_trials(dut):
    """A blockage that never ends in energy still gets periodic acquisition trials."""
    bench = Bench(dut, trial_delay_ticks=100, trial_period_ticks=50)
    await bench.begin()
    await bench.acquire(RS_8 // 4)
    dut.frame_locked_i.value = 1
    dut.blocked_i.value = 1
    entry = await bench.settle()
    assert entry["state"] == BLOCKED
    blocked_at = bench.cycle

    # first trial after the blocked time, though the tag stays set
    entry = await bench.until(lambda e: e["start"], 140 * TICK_CYCLES, "first trial")
    waited = entry["cycle"] - blocked_at
    assert 100 * TICK_CYCLES - TICK_CYCLES <= waited <= 100 * TICK_CYCLES + 2 * TICK_CYCLES, waited
    assert entry["state"] == COLD and entry["trial"], "ingest is not told that a trial runs"
    assert not any(e["trial"] for e in bench.log if blocked_at < e["cycle"] < entry["cycle"])
    first_trial = entry["cycle"]

    # no line: back to waiting, the next trial one period after the first
    await bench.search_result(0, 0)
    entry = await bench.settle()
    assert entry["state"] == BLOCKED and entry["timing_hold"] and entry["crec_hold"] and not entry["trial"]
    entry = await bench.until(lambda e: e["start"], 80 * TICK_CYCLES, "second trial")
    assert abs(entry["cycle"] - first_trial - 50 * TICK_CYCLES) <= 2 * TICK_CYCLES
    second_trial = entry["cycle"]

    # a line but no lock: the trial is abandoned at the end of its period
    await bench.locks(0, 0)
    await bench.search_result(1, 1000)
    await bench.until(lambda e: e["state"] == SETTLE, 20, "settling in a trial")
    entry = await bench.until(lambda e: e["state"] == BLOCKED, 80 * TICK_CYCLES, "trial abandoned")
    assert abs(entry["cycle"] - second_trial - 50 * TICK_CYCLES) <= 2 * TICK_CYCLES

    # the third trial locks: reload the blockage reference, then track. Both locks are still up
    # from before the line is found, and only the carrier lock after the reseed counts.
    entry = await bench.until(lambda e: e["start"], 80 * TICK_CYCLES, "third trial")
    third_trial = entry["cycle"]
    await bench.locks()
    await bench.search_result(1, -2000)
    reseed = await bench.until(lambda e: e["reseed"], 20, "reseed in a trial")
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking after the trial")
    tracking = [e for e in bench.log if e["cycle"] > third_trial and e["state"] == TRACK]
    assert tracking[0]["cycle"] > reseed["cycle"] + 2 + RESEED_LOCK_CYCLES, "a stale carrier lock ended the trial"
    assert tracking and tracking[0]["reload"], "no reload pulse when the trial locked"
    assert len(bench.pulses("reload", 0)) == 1
    assert all(e["trial"] for e in bench.log if e["cycle"] >= third_trial), "trial dropped before the tag cleared"
    dut.blocked_i.value = 0
    await bench.cycles(200)
    assert bench.log[-1]["state"] == TRACK and not bench.log[-1]["trial"]
    # the blocked tag clears, a later blockage behaves as usual
    dut.blocked_i.value = 1
    entry = await bench.settle()
    assert entry["state"] == BLOCKED
    bench.check()


@cocotb.test()
async def ctrl_retry_m8(dut):
    """M = 8: no frame lock after carrier lock retries the other line, then searches cold."""
    bench = Bench(dut)
    await bench.begin(m_acq_log2=3)
    offset = (RS_8 * 3) // 4
    await bench.acquire(offset, m_log2=3)
    assert bench.log[-1]["m_hunt"] == MOD_8PSK
    tracked_at = bench.cycle
    entry = await bench.until(lambda e: e["state"] == SETTLE, 120 * TICK_CYCLES, "retry")
    assert abs(entry["cycle"] - tracked_at - 100 * TICK_CYCLES) <= 2 * TICK_CYCLES
    other = offset - RS_8
    assert entry["fcw"] == wrap32(DEFAULT_CFG["base_fcw"] + other) and not entry["step_valid"]
    assert entry["reseed"] and entry["fs_restart"] and not entry["start"]
    await bench.locks()
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking the other line")
    entry = await bench.until(lambda e: e["start"], 120 * TICK_CYCLES, "cold search after the retry")
    assert entry["state"] == COLD and entry["fcw"] == DEFAULT_CFG["base_fcw"]

    # frame lock in time: no retry
    await bench.acquire(-offset, m_log2=3, started=True)
    mark = bench.cycle
    dut.frame_locked_i.value = 1
    await bench.cycles(200 * TICK_CYCLES)
    assert bench.log[-1]["state"] == TRACK and not bench.pulses("reseed", mark)
    bench.check()


@cocotb.test()
async def ctrl_retry_m4(dut):
    """M = 4: the other line is outside the window, so no frame lock goes straight to a cold search."""
    bench = Bench(dut)
    await bench.begin(m_acq_log2=2)
    await bench.acquire(RS_8 // 2)
    tracked_at = bench.cycle
    entry = await bench.until(lambda e: e["start"], 120 * TICK_CYCLES, "cold search")
    assert abs(entry["cycle"] - tracked_at - 100 * TICK_CYCLES) <= 2 * TICK_CYCLES
    assert not bench.pulses("reseed", tracked_at)
    bench.check()


@cocotb.test()
async def ctrl_restart_disable(dut):
    """Restart from tracking loads the new base FCW; disable goes idle with both loops held."""
    bench = Bench(dut)
    await bench.begin()
    await bench.acquire(5000)
    dut.frame_locked_i.value = 1
    bench.write_cfg(base_fcw=0x0200_0000, restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    entry = await bench.until(lambda e: e["start"], 20, "cold search after restart")
    assert entry["state"] == COLD and entry["fcw"] == 0x0200_0000 and entry["fs_restart"]
    bench.write_cfg(enable=0)
    entry = await bench.settle()
    assert entry["state"] == IDLE and entry["timing_hold"] and entry["crec_hold"]
    # a search result arriving while idle is ignored
    await bench.search_result(1, 99999, delay=1)
    await bench.cycles(20)
    assert bench.log[-1]["state"] == IDLE and bench.log[-1]["fcw"] == 0x0200_0000
    bench.write_cfg(enable=1)
    entry = await bench.until(lambda e: e["start"], 20, "cold search after enable")
    assert entry["state"] == COLD

    # results meeting a restart, or arriving while its start is out, are dropped
    mark = bench.cycle
    bench.write_cfg(restart=1)
    dut.search_found_i.value = 1
    dut.search_offset_i.value = 55555
    dut.search_done_i.value = 1
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    await RisingEdge(dut.clk_i)
    dut.search_done_i.value = 0
    await bench.cycles(20)
    assert all(e["state"] == COLD for e in bench.log if e["cycle"] > mark + 2), "a stale result was taken"
    assert bench.log[-1]["fcw"] == 0x0200_0000
    bench.check()


@cocotb.test()
async def ctrl_step_delay(dut):
    """A warm result's step waits for its samples; a restart within the wait adds to it; a reseed drops it."""
    bench = Bench(dut)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 5)
    bench.store[0] = (fcw, MOD_QPSK)
    dut.frame_locked_i.value = 1
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(60 * TICK_CYCLES)
    dut.blocked_i.value = 0
    await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "warm search start")

    # no samples: the step of the warm result waits
    bench.samples_on = False
    await bench.search_result(1, 4096)
    moved = await bench.until(lambda e: e["fcw"] == wrap32(fcw + 4096), 20, "warm result")
    await bench.cycles(200)
    assert not bench.pulses("step_valid", moved["cycle"] - 1), "step sent before its samples"

    # a restart during the wait moves the FCW again; one step carries both moves
    bench.samples_on = True
    await bench.cycles(3)
    bench.write_cfg(restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    entry = await bench.until(lambda e: e["step_valid"], 200, "combined step")
    assert entry["step"] == wrap32(DEFAULT_CFG["base_fcw"] - fcw), entry["step"]
    assert len(bench.pulses("step_valid", moved["cycle"] - 1)) == 1

    # a cold line comes with a reseed, which drops the step of the move before it
    bench.samples_on = False
    bench.write_cfg(base_fcw=0x0100_0000, restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    await bench.until(lambda e: e["start"], 20, "cold search from the new base")
    await bench.search_result(1, 3333, delay=5)
    mark = (await bench.until(lambda e: e["reseed"], 20, "reseed"))["cycle"]
    bench.samples_on = True
    await bench.cycles(300)
    assert not bench.pulses("step_valid", mark - 1), "a step survived the reseed"
    bench.check()


@cocotb.test()
async def ctrl_warm_order(dut):
    """The warm search, seed and hunting loop use the entry's stored order; cold search keeps M_acq."""
    bench = Bench(dut)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 6)
    dut.frame_locked_i.value = 1

    for order, m_log2 in ((MOD_8PSK, 3), (MOD_BPSK, 1)):
        bench.store[0] = (fcw, order)
        dut.blocked_i.value = 1
        await bench.settle()
        await bench.cycles(60 * TICK_CYCLES)
        dut.blocked_i.value = 0
        entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "warm search start")
        assert entry["warm"] and entry["m_log2"] == m_log2 and entry["m_hunt"] == order, entry
        assert not entry["timing_gear"] and not entry["crec_gear"]

        # locks from before the restart do not count; fresh locks take the tracking gears
        # while the warm search still runs
        entry = await bench.settle()
        assert entry["state"] == WARM and not entry["timing_gear"] and not entry["crec_gear"]
        await bench.locks(timing=0, carrier=0)
        await bench.cycles(RESEED_LOCK_CYCLES)
        entry = await bench.locks()
        assert entry["state"] == WARM and entry["timing_gear"] and entry["crec_gear"], entry
        await bench.search_result(1, 100)
        await bench.locks()
        entry = await bench.until(lambda e: e["state"] == TRACK, 60, "tracking after the warm search")
        assert entry["m_hunt"] == order, "the stored order must hold until frame sync locks"
        fcw = entry["fcw"]

    # a failed warm search goes cold with M_acq
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(60 * TICK_CYCLES)
    dut.blocked_i.value = 0
    await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "warm search start")
    await bench.search_result(0, 0)
    entry = await bench.until(lambda e: e["start"], 60, "cold search after the warm failure")
    assert not entry["warm"] and entry["m_log2"] == 2 and entry["m_hunt"] == MOD_QPSK
    bench.check()


@cocotb.test()
async def ctrl_store_confirm(dut):
    """Confirms reach the store only while the loops run on the searched line of the selected
    carrier; track follows the tracking state; every step away from the line pulses restart."""
    bench = Bench(dut)
    await bench.begin()
    entry = await bench.until(lambda e: e["start"], 100, "cold search start")
    assert entry["store_restart"], "no restart with the cold search start"

    # a confirm during the cold search is not passed on
    await bench.cycles(10)
    await bench.confirm(MOD_QPSK)
    await bench.cycles(5)
    assert not bench.pulses("store_confirm", 0)

    # cold line, then a confirm while settling: passed on with its modulation, track still low
    integrator = 1234
    dut.carrier_integrator_i.value = integrator
    await bench.search_result(1, RS_8 // 3)
    found = await bench.until(lambda e: e["reseed"], 20, "carrier reseed")
    await bench.cycles(5)
    mark = bench.cycle
    await bench.confirm(MOD_8PSK)
    entry = await bench.until(lambda e: e["store_confirm"], 5, "confirm to the store")
    assert entry["store_mod"] == MOD_8PSK and not entry["store_track"]
    assert entry["total"] == wrap32(found["fcw"] + integrator), (entry["total"], found["fcw"])
    assert len(bench.pulses("store_confirm", mark)) == 1

    # tracking: track high; a lock loss drops it with a restart pulse
    await bench.locks()
    entry = await bench.until(lambda e: e["store_track"], 20, "store track")
    assert entry["state"] == TRACK
    mark = bench.cycle
    entry = await bench.locks(timing=1, carrier=0)
    assert entry["state"] == SETTLE and not entry["store_track"]
    assert len(bench.pulses("store_restart", mark)) == 1, "no restart pulse at the lock loss"
    await bench.locks()
    await bench.until(lambda e: e["store_track"], 20, "store track again")

    # a short gap: track drops at the blockage, and neither it nor the resume pulses restart
    dut.frame_locked_i.value = 1
    mark = bench.cycle
    dut.blocked_i.value = 1
    entry = await bench.settle()
    assert not entry["store_track"]
    await bench.cycles(5 * TICK_CYCLES)
    dut.blocked_i.value = 0
    await bench.until(lambda e: e["store_track"], 20, "store track after a short gap")
    assert not bench.pulses("store_restart", mark), "restart pulse at a gap that resumed"

    # no restart pulse while tracking goes on
    mark = bench.cycle
    await bench.cycles(50 * TICK_CYCLES)
    assert not bench.pulses("store_restart", mark)
    assert all(e["store_track"] for e in bench.log if e["cycle"] > mark)

    # a restart starts a search with a restart pulse
    mark = bench.cycle
    bench.write_cfg(restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    entry = await bench.until(lambda e: e["start"], 20, "cold search after restart")
    assert not entry["store_track"] and bench.pulses("store_restart", mark)
    bench.check()


@cocotb.test()
async def ctrl_carrier_select(dut):
    """The entry is CTRL carrier select latched at each search start and return; a new selection
    while tracking takes the return path at once."""
    bench = Bench(dut, carrier_select=3)
    await bench.begin()
    entry = await bench.until(lambda e: e["start"], 100, "cold search start")
    assert entry["carrier"] == 3
    await bench.acquire(RS_8 // 4, started=True)
    dut.frame_locked_i.value = 1

    # a new selection while tracking: the store is asked for the new entry, which misses
    mark = bench.cycle
    bench.write_cfg(carrier_select=5)
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "search on the new carrier")
    assert bench.predictions[-1][1] == 5 and entry["carrier"] == 5
    assert entry["state"] == COLD, "an entry that misses must start a cold search"
    assert not any(e["state"] == TRACK for e in bench.log if e["cycle"] > mark + 3)
    await bench.acquire(RS_8 // 4, started=True)

    # a hit on the new carrier after a gap: warm search from its prediction
    bench.store[5] = (0x0111_0000, MOD_QPSK)
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(60 * TICK_CYCLES)
    dut.blocked_i.value = 0
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "warm search")
    assert entry["warm"] and entry["fcw"] == 0x0111_0000 and entry["carrier"] == 5

    # a restart latches the present selection
    bench.write_cfg(carrier_select=7, restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    entry = await bench.until(lambda e: e["start"], 20, "cold search after restart")
    assert entry["carrier"] == 7
    bench.check()


async def change_carrier(bench, carrier, what):
    """Write CTRL carrier select and check the restart path up to the prediction request: a restart
    pulse, both loops held, no confirm passed, and the entry index latched at the request."""
    mark = bench.cycle
    old = bench.log[-1]["carrier"]
    requests = len(bench.predictions)
    bench.write_cfg(carrier_select=carrier)
    await bench.confirm(MOD_QPSK)
    request = await bench.until(lambda e: len(bench.predictions) > requests, 20, f"prediction after {what}")
    after = [e for e in bench.log if e["cycle"] > mark]
    assert bench.predictions[-1][1] == carrier, f"{what}: prediction for entry {bench.predictions[-1][1]}"
    assert any(e["store_restart"] for e in after), f"{what}: no restart pulse"
    assert not any(e["store_confirm"] for e in after), f"{what}: a confirm was passed after the change"
    assert not any(e["store_track"] for e in after[2:]), f"{what}: track after the change"
    blocked = [e for e in after if e["state"] == BLOCKED]
    assert blocked and all(e["timing_hold"] and e["crec_hold"] for e in blocked), f"{what}: loops not held"
    assert not any(e["events"] >> EV_BLOCKAGE & 1 for e in after), f"{what}: counted as a blockage"
    held_old = [e for e in after if e["cycle"] < request["cycle"] - 1]
    assert all(e["carrier"] == old for e in held_old), f"{what}: index moved before the request"
    return request


@cocotb.test()
async def ctrl_carrier_change(dut):
    """A carrier change takes the restart path from every running state, with the entry latched at
    the prediction request: from tracking onto a stored carrier (warm, its rate loaded, no held
    phase kept beyond the gap rule), in mid cold search, while settling and in a warm search, and
    a change back while the prediction is read."""
    bench = Bench(dut, carrier_select=3)
    await bench.begin()
    await bench.acquire(RS_8 // 4)
    dut.frame_locked_i.value = 1
    bench.store[5] = (0x0222_0000, MOD_8PSK, 4321)
    bench.store[3] = (0x0333_0000, MOD_QPSK, -1234)

    # tracking, onto a stored carrier: warm search from its prediction with its rate
    await change_carrier(bench, 5, "a change while tracking")
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "warm search on the new carrier")
    assert entry["warm"] and entry["fcw"] == 0x0222_0000 and entry["carrier"] == 5
    assert entry["rate_load"] and entry["rate"] == 4321 and entry["m_log2"] == 3
    await bench.search_result(1, 100)
    await bench.locks()
    await bench.until(lambda e: e["state"] == TRACK, 60, "tracking the new carrier")

    # in a warm search
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(60 * TICK_CYCLES)
    dut.blocked_i.value = 0
    await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "warm search")
    await change_carrier(bench, 3, "a change in a warm search")
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "warm search after the change")
    assert entry["warm"] and entry["fcw"] == 0x0333_0000 and entry["carrier"] == 3 and entry["rate"] == -1234

    # while settling: the entry misses, a cold search on the new carrier
    await bench.search_result(1, 0)
    await bench.until(lambda e: e["state"] == SETTLE, 20, "settling")
    await bench.locks(0, 0)
    await change_carrier(bench, 9, "a change while settling")
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "cold search after the change")
    assert entry["state"] == COLD and entry["carrier"] == 9

    # in mid cold search: abandoned for the prediction, then cold again on the new entry
    await bench.cycles(20)
    await change_carrier(bench, 10, "a change in a cold search")
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "cold search on the new carrier")
    assert entry["state"] == COLD and entry["carrier"] == 10

    # a change back during the prediction wait: the next state starts a second restart
    await bench.search_result(1, RS_8 // 5)
    await bench.locks()
    await bench.until(lambda e: e["state"] == TRACK, 60, "tracking")
    await change_carrier(bench, 5, "a change while tracking")
    bench.write_cfg(carrier_select=3)
    first = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "warm search on 5")
    assert first["carrier"] == 5
    entry = await bench.until(lambda e: len(bench.predictions) and bench.predictions[-1][1] == 3, 20,
                              "second prediction")
    entry = await bench.until(lambda e: e["start"] and e["carrier"] == 3, PREDICT_CYCLES + 20,
                              "warm search on 3")
    assert entry["warm"] and entry["fcw"] == 0x0333_0000
    bench.check()


@cocotb.test()
async def ctrl_retry_flapping(dut):
    """M = 8 on a false lock that drops and returns: the retry still comes retry_ticks after the line."""
    bench = Bench(dut)
    await bench.begin(m_acq_log2=3)
    offset = (RS_8 * 3) // 4
    await bench.until(lambda e: e["start"], 100, "cold search start")
    await bench.search_result(1, offset)
    found = await bench.until(lambda e: e["reseed"], 20, "carrier reseed")

    async def flap():
        while True:
            await bench.locks()
            await bench.cycles(15 * TICK_CYCLES)
            await bench.locks(timing=1, carrier=0)
            await bench.cycles(4 * TICK_CYCLES)

    flapping = cocotb.start_soon(flap())
    entry = await bench.until(lambda e: e["reseed"], 130 * TICK_CYCLES, "retry of the other line")
    flapping.cancel()
    changes = sum(1 for a, b in zip(bench.log, bench.log[1:]) if b["cycle"] > found["cycle"] and
                  a["state"] != b["state"])
    assert changes >= 6, f"the lock flapped only {changes} times"
    assert abs(entry["cycle"] - found["cycle"] - 100 * TICK_CYCLES) <= 2 * TICK_CYCLES, \
        entry["cycle"] - found["cycle"]
    assert entry["fcw"] == wrap32(DEFAULT_CFG["base_fcw"] + offset - RS_8)
    assert entry["fs_restart"] and not entry["start"]
    bench.check()


@cocotb.test()
async def ctrl_timing_rate(dut):
    """Cold starts measure the rate; a warm return weights the held phase only up to the gap limit
    and loads the entry's stored rate, on the same carrier and on another one."""
    bench = Bench(dut)
    await bench.begin()
    entry = await bench.until(lambda e: e["timing_restart"], 100, "cold restart")
    assert entry["timing_measure"] and not entry["timing_prior"] and not entry["rate_load"]
    await bench.acquire(RS_8 // 5, started=True)
    dut.frame_locked_i.value = 1
    bench.store[0] = (0x0100_0000, MOD_QPSK, -13000)
    bench.store[5] = (0x0200_0000, MOD_QPSK, 9000)

    async def gap(ticks):
        dut.blocked_i.value = 1
        await bench.settle()
        await bench.cycles(ticks * TICK_CYCLES)
        dut.blocked_i.value = 0
        found = await bench.until(lambda e: e["timing_restart"], PREDICT_CYCLES + 20, "warm restart")
        assert found["state"] == WARM and found["warm"]
        await bench.search_result(1, 0)
        await bench.locks()
        await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
        return found

    # within the gap limit: the held phase and the entry's rate, and the carrier seeds at once
    entry = await gap(DEFAULT_CFG["phase_gap_ticks"] - 10)
    assert entry["timing_prior"] and not entry["timing_measure"] and entry["rate_load"] and entry["rate"] == -13000
    assert not entry["crec_hold"]

    # beyond it: no held phase, the entry's rate, and the carrier held for the seed wait
    entry = await gap(DEFAULT_CFG["phase_gap_ticks"] + 10)
    assert not entry["timing_prior"] and not entry["timing_measure"] and entry["rate_load"]
    assert entry["crec_hold"]

    # onto another carrier: its stored rate is loaded
    bench.write_cfg(carrier_select=5)
    entry = await gap(DEFAULT_CFG["phase_gap_ticks"] - 10)
    assert entry["rate_load"] and entry["rate"] == 9000 and entry["timing_prior"]

    # a restart is a cold start and measures again
    bench.write_cfg(restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    entry = await bench.until(lambda e: e["timing_restart"], 20, "cold restart")
    assert entry["timing_measure"] and not entry["timing_prior"]
    bench.check()


@cocotb.test()
async def ctrl_settle_run_out(dut):
    """With no lock at all, the retry window runs out in settling: M = 8 retries the other line once,
    then searches cold. A blockage during a warm search waits for the next return."""
    bench = Bench(dut)
    await bench.begin(m_acq_log2=3)
    offset = (RS_8 * 3) // 4
    await bench.until(lambda e: e["start"], 100, "search start")
    await bench.search_result(1, offset)
    found = await bench.until(lambda e: e["reseed"], 20, "carrier reseed")
    assert found["state"] == SETTLE

    # first run-out: the other line, still settling
    entry = await bench.until(lambda e: e["reseed"] and e["cycle"] > found["cycle"], 120 * TICK_CYCLES, "retry")
    assert entry["state"] == SETTLE and not entry["start"] and entry["fs_restart"]
    assert abs(entry["cycle"] - found["cycle"] - 100 * TICK_CYCLES) <= 2 * TICK_CYCLES
    assert entry["fcw"] == wrap32(DEFAULT_CFG["base_fcw"] + offset - RS_8)
    assert all(e["state"] == SETTLE for e in bench.log if found["cycle"] <= e["cycle"] <= entry["cycle"])
    retried = entry["cycle"]

    # second run-out: no candidate is left, so a cold search follows
    entry = await bench.until(lambda e: e["start"], 120 * TICK_CYCLES, "cold search after the retry")
    assert entry["state"] == COLD and entry["fcw"] == DEFAULT_CFG["base_fcw"] and not entry["warm"]
    assert abs(entry["cycle"] - retried - 100 * TICK_CYCLES) <= 2 * TICK_CYCLES

    # blocked while a warm search runs: BLOCKED, and the next return asks the store again
    await bench.acquire(RS_8 // 3, m_log2=3, started=True)
    dut.frame_locked_i.value = 1
    bench.store[0] = (DEFAULT_CFG["base_fcw"] + RS_8 // 3, MOD_8PSK)
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(60 * TICK_CYCLES)
    dut.blocked_i.value = 0
    warm = await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "warm search start")
    assert warm["state"] == WARM
    mark = bench.cycle
    dut.blocked_i.value = 1
    entry = await bench.settle()
    assert entry["state"] == BLOCKED and entry["timing_hold"] and entry["crec_hold"]
    assert len([e for e in bench.log if e["cycle"] > mark and e["events"] >> EV_BLOCKAGE & 1]) == 1
    # a result of the abandoned search is not taken
    await bench.search_result(1, 12345, delay=5)
    await bench.cycles(30 * TICK_CYCLES)
    assert bench.log[-1]["state"] == BLOCKED and not bench.pulses("step_valid", mark)
    dut.blocked_i.value = 0
    entry = await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "second warm search")
    assert len(bench.predictions) == 2
    await bench.cycles(30 * TICK_CYCLES)
    assert bench.log[-1]["state"] == WARM, "the new warm search ended without a result"
    bench.check()


@cocotb.test()
async def ctrl_trial_run_out(dut):
    """A trial whose search is still running at the end of its period, and a trial whose retry window
    runs out before lock, are both abandoned, and the controller waits in the blockage again."""
    bench = Bench(dut, trial_delay_ticks=100, trial_period_ticks=50, retry_ticks=20)
    await bench.begin()
    await bench.acquire(RS_8 // 4)
    dut.frame_locked_i.value = 1
    dut.blocked_i.value = 1
    entry = await bench.settle()
    assert entry["state"] == BLOCKED
    dut.frame_locked_i.value = 0
    await bench.locks(0, 0)

    # no search result within the period
    first = await bench.until(lambda e: e["start"], 140 * TICK_CYCLES, "first trial")
    assert first["state"] == COLD and first["trial"]
    entry = await bench.until(lambda e: e["state"] == BLOCKED, 80 * TICK_CYCLES, "first trial abandoned")
    assert abs(entry["cycle"] - first["cycle"] - 50 * TICK_CYCLES) <= 2 * TICK_CYCLES
    assert not entry["trial"] and entry["timing_hold"] and entry["crec_hold"]
    assert all(e["state"] == COLD for e in bench.log if first["cycle"] <= e["cycle"] < entry["cycle"])
    assert not any(e["events"] >> EV_BLOCKAGE & 1 for e in bench.log if e["cycle"] > first["cycle"])

    # a line without lock: the retry window of 20 ticks ends the trial before its period
    second = await bench.until(lambda e: e["start"], 80 * TICK_CYCLES, "second trial")
    assert abs(second["cycle"] - first["cycle"] - 50 * TICK_CYCLES) <= 2 * TICK_CYCLES
    await bench.search_result(1, 3000)
    found = await bench.until(lambda e: e["reseed"], 20, "reseed in the trial")
    assert found["state"] == SETTLE and found["trial"]
    entry = await bench.until(lambda e: e["state"] == BLOCKED, 40 * TICK_CYCLES, "second trial abandoned")
    assert abs(entry["cycle"] - found["cycle"] - 20 * TICK_CYCLES) <= 2 * TICK_CYCLES
    assert not entry["trial"]
    assert not bench.pulses("start", found["cycle"]) and not bench.pulses("reload", first["cycle"])
    assert len(bench.pulses("reseed", found["cycle"])) == 0
    bench.check()


@cocotb.test()
async def ctrl_blocked_in_search(dut):
    """A blockage during a cold search and during settling leaves the state for BLOCKED with both
    loops held, and a return with no stored entry starts a cold search."""
    bench = Bench(dut)
    await bench.begin()
    await bench.until(lambda e: e["start"], 100, "search start")

    async def block_and_return():
        mark = bench.cycle
        dut.blocked_i.value = 1
        entry = await bench.settle()
        assert entry["state"] == BLOCKED and entry["timing_hold"] and entry["crec_hold"]
        assert len([e for e in bench.log if e["cycle"] > mark and e["events"] >> EV_BLOCKAGE & 1]) == 1
        await bench.cycles(60 * TICK_CYCLES)
        assert all(e["state"] == BLOCKED for e in bench.log if e["cycle"] > mark + 3)
        dut.blocked_i.value = 0
        entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "cold search after the return")
        assert entry["state"] == COLD and not entry["warm"] and entry["fcw"] == DEFAULT_CFG["base_fcw"]

    # in the cold search
    await bench.cycles(20)
    await block_and_return()

    # in settling, a line found and no lock yet
    await bench.search_result(1, RS_8 // 6)
    found = await bench.until(lambda e: e["reseed"], 20, "carrier reseed")
    assert found["state"] == SETTLE
    await bench.cycles(20)
    await block_and_return()
    assert len(bench.predictions) == 2
    bench.check()


@cocotb.test()
async def ctrl_short_gap_settling(dut):
    """A short gap while settling after a lock loss resumes settling with the gears it had, and a
    long one takes the prediction with a restart pulse."""
    bench = Bench(dut)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 5)
    await bench.locks(timing=1, carrier=0)
    await bench.until(lambda e: e["state"] == SETTLE, 20, "settling after a lock loss")
    entry = await bench.settle()
    assert entry["state"] == SETTLE and entry["timing_gear"] and not entry["crec_gear"]

    mark = bench.cycle
    dut.blocked_i.value = 1
    entry = await bench.settle()
    assert entry["state"] == BLOCKED and entry["timing_hold"] and entry["crec_hold"]
    await bench.cycles(3 * TICK_CYCLES)
    dut.blocked_i.value = 0
    entry = await bench.until(lambda e: e["state"] == SETTLE, PREDICT_CYCLES + 20, "settling after a short gap")
    entry = await bench.settle()
    assert entry["state"] == SETTLE and entry["timing_gear"] and not entry["crec_gear"]
    assert not entry["timing_hold"] and not entry["crec_hold"] and entry["fcw"] == fcw
    for name in ("start", "fs_restart", "reseed", "timing_restart", "store_restart"):
        assert not bench.pulses(name, mark), f"{name} at a short gap while settling"
    assert not bench.predictions

    await bench.locks()
    entry = await bench.until(lambda e: e["state"] == TRACK, 40, "tracking after the gap")
    assert entry["fcw"] == fcw

    # a long gap from settling still takes the prediction
    await bench.locks(timing=1, carrier=0)
    await bench.until(lambda e: e["state"] == SETTLE, 20, "settling after a lock loss")
    mark = bench.cycle
    dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(220 * TICK_CYCLES)
    dut.blocked_i.value = 0
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "cold search after a long gap")
    assert entry["state"] == COLD and bench.pulses("store_restart", mark)
    bench.check()


async def blockage(bench, ticks):
    """A blockage of the given ticks; returns the log index of its end."""
    bench.dut.blocked_i.value = 1
    await bench.settle()
    await bench.cycles(ticks * TICK_CYCLES)
    bench.dut.blocked_i.value = 0
    return len(bench.log)


async def warm_return(bench, ticks):
    """A gap that ends in a warm search start; returns the outputs of that start."""
    await blockage(bench, ticks)
    return await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "warm search start")


@cocotb.test()
async def ctrl_seed_form(dut):
    """A warm start re-seeds in the warm form with the entry's bound, a warm result steps the FCW
    with no reseed, and every cold result, the one after a failed warm search included, re-seeds
    in the cold form with no step."""
    bench = Bench(dut)
    await bench.begin()
    entry = await bench.until(lambda e: e["start"], 100, "cold search start")
    assert not entry["seed_warm"] and entry["bound"] == 0
    await bench.search_result(1, RS_8 // 5)
    found = await bench.until(lambda e: e["reseed"], 20, "cold reseed")
    assert not found["seed_warm"] and found["bound"] == 0 and not found["step_valid"]
    await bench.locks()
    fcw = (await bench.until(lambda e: e["state"] == TRACK, 40, "tracking"))["fcw"]
    dut.frame_locked_i.value = 1

    # warm start: warm form, the bound held until the next reseed, the result a compensated step
    bound = 0x0012_3456
    bench.store[0] = Entry(fcw + 5000, MOD_QPSK, bound=bound)
    start = await warm_return(bench, 60)
    assert start["reseed"] and start["seed_warm"] and start["bound"] == bound, start
    dut.store_acq_bound_i.value = 7
    await bench.search_result(1, 3000)
    result = await bench.until(lambda e: e["state"] == SETTLE, 20, "warm result")
    assert not result["reseed"] and result["seed_warm"] and result["bound"] == bound
    step = await bench.until(lambda e: e["step_valid"], 60, "warm result step")
    assert step["step"] == 3000
    await bench.locks()
    fcw = (await bench.until(lambda e: e["state"] == TRACK, 40, "tracking after the warm result"))["fcw"]
    assert not bench.pulses("reseed", start["cycle"])

    # a failed warm search: the cold search does not re-seed, its result re-seeds in the cold form
    bench.store[0] = Entry(fcw - 9000, MOD_QPSK, bound=bound)
    start = await warm_return(bench, 60)
    assert start["seed_warm"] and start["bound"] == bound
    await bench.search_result(0, 0)
    cold = await bench.until(lambda e: e["start"], 60, "cold search after the warm failure")
    assert not cold["warm"] and not cold["reseed"] and cold["events"] == 1 << EV_WARM_FAIL
    offset = -(RS_8 // 9)
    mark = bench.cycle
    await bench.search_result(1, offset)
    found = await bench.until(lambda e: e["reseed"], 20, "cold reseed after the warm failure")
    assert found["state"] == SETTLE and not found["seed_warm"] and found["bound"] == 0, found
    assert found["fcw"] == wrap32(DEFAULT_CFG["base_fcw"] + offset)
    await bench.cycles(100)
    # the move to the base FCW at the fallback was sent to the held loop before the result
    assert not bench.pulses("step_valid", found["cycle"] - 1), "a cold result must not be compensated"
    assert len(bench.pulses("reseed", mark)) == 1
    bench.check()


@cocotb.test()
async def ctrl_seed_form_retry(dut):
    """The M = 8 retry re-seeds in the cold form, also after a warm start."""
    bench = Bench(dut)
    await bench.begin(m_acq_log2=3)
    offset = (RS_8 * 3) // 4
    fcw = await bench.acquire(offset, m_log2=3)
    dut.frame_locked_i.value = 1
    bench.store[0] = Entry(fcw, MOD_8PSK, bound=0x4000)
    await warm_return(bench, 60)
    await bench.search_result(1, 0)
    await bench.locks()
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking after the warm result")

    # a failed warm search and a cold line without frame lock: the retry takes the cold form
    await warm_return(bench, 60)
    await bench.search_result(0, 0)
    await bench.until(lambda e: e["start"], 60, "cold search after the warm failure")
    dut.frame_locked_i.value = 0
    await bench.search_result(1, offset)
    await bench.until(lambda e: e["reseed"], 20, "cold reseed")
    retry = await bench.until(lambda e: e["reseed"] and e["state"] == SETTLE and not e["start"],
                              120 * TICK_CYCLES, "retry")
    assert not retry["seed_warm"] and retry["bound"] == 0 and not retry["step_valid"]
    bench.check()


@cocotb.test()
async def ctrl_warm_orders(dut):
    """The warm search, seed and hunting loop follow the entry's order set: with 8PSK in it the
    search alternates M = 4 and M = 8 and hunting starts at M = 8, then takes the M that found the
    line, re-seeding when it changes unless frame sync has locked."""
    bench = Bench(dut)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 6)

    async def result(m_log2, offset=200):
        mark = bench.cycle
        await bench.search_result(1, offset, m_log2=m_log2)
        entry = await bench.until(lambda e: e["state"] == SETTLE, 20, "warm result")
        await bench.locks()
        tracked = await bench.until(lambda e: e["state"] == TRACK, 60, "tracking after the warm result")
        await bench.cycles(60)
        return entry, tracked, mark

    # 8PSK with QPSK: alternate, M = 8; the line found with M = 4 re-seeds at M = 4 in the warm form
    bench.store[0] = Entry(fcw, orders=SET_8PSK | SET_QPSK, bound=0x2222)
    start = await warm_return(bench, 60)
    assert start["alternate"] and start["m_log2"] == 3 and start["m_hunt"] == MOD_8PSK, start
    entry, tracked, mark = await result(2)
    assert entry["m_hunt"] == MOD_QPSK and entry["reseed"] and entry["fs_restart"], entry
    assert entry["seed_warm"] and entry["bound"] == 0x2222 and not entry["step_valid"]
    assert entry["store_restart"] and not entry["crec_gear"], "the reseed withdraws trust and the gear"
    assert entry["fcw"] == wrap32(fcw + 200) and not bench.pulses("step_valid", mark)
    assert tracked["m_hunt"] == MOD_QPSK
    fcw = tracked["fcw"]

    # the same entry with the line found at M = 8: no change of M, a compensated step
    start = await warm_return(bench, 60)
    assert start["alternate"] and start["m_log2"] == 3
    entry, tracked, mark = await result(3, 300)
    assert entry["m_hunt"] == MOD_8PSK and not entry["reseed"] and not entry["store_restart"]
    assert [e["step"] for e in bench.pulses("step_valid", mark)] == [300]
    fcw = tracked["fcw"]

    # found with M = 4 while frame sync is locked: the header gives the modulation, no reseed
    dut.frame_locked_i.value = 1
    start = await warm_return(bench, 60)
    entry, tracked, mark = await result(2, -400)
    assert entry["m_hunt"] == MOD_QPSK and not entry["reseed"] and not entry["fs_restart"]
    assert [e["step"] for e in bench.pulses("step_valid", mark)] == [-400]
    fcw = tracked["fcw"]

    # without 8PSK: no alternation, the highest order of the set
    for orders, m_log2 in ((SET_QPSK | SET_BPSK, 2), (SET_BPSK, 1), (SET_QPSK, 2), (0, 2)):
        bench.store[0] = Entry(fcw, orders=orders)
        start = await warm_return(bench, 60)
        assert not start["alternate"] and start["m_log2"] == m_log2, (orders, start)
        assert start["m_hunt"] == m_log2 - 1
        entry, tracked, mark = await result(m_log2, 0)
        assert not entry["reseed"] and tracked["m_hunt"] == m_log2 - 1
    bench.check()


@cocotb.test()
async def ctrl_cold_alternation(dut):
    """After a return whose entry carried 8PSK, successive cold searches take M_acq and M = 8 in
    turn, from M_acq on, until the next prediction; a restart ends the alternation."""
    bench = Bench(dut)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 6)

    async def cold_searches(count):
        found = []
        for _ in range(count):
            await bench.search_result(0, 0)
            entry = await bench.until(lambda e: e["start"], 60, "next cold search")
            assert not entry["warm"] and not entry["alternate"]
            assert entry["m_hunt"] == entry["m_log2"] - 1
            found.append(entry["m_log2"])
        return found

    # a failed warm search on an entry with 8PSK
    bench.store[0] = Entry(fcw, orders=SET_8PSK | SET_QPSK)
    await warm_return(bench, 60)
    await bench.search_result(0, 0)
    first = await bench.until(lambda e: e["start"], 60, "cold search after the warm failure")
    assert first["m_log2"] == 2
    assert await cold_searches(4) == [3, 2, 3, 2]

    # the line found with M = 8 hunts at M = 8
    await bench.search_result(0, 0)
    await bench.until(lambda e: e["start"] and e["m_log2"] == 3, 60, "cold search with M = 8")
    await bench.search_result(1, RS_8 // 3)
    found = await bench.until(lambda e: e["reseed"], 20, "cold reseed")
    assert found["m_hunt"] == MOD_8PSK and not found["seed_warm"]
    await bench.locks()
    fcw = (await bench.until(lambda e: e["state"] == TRACK, 40, "tracking"))["fcw"]

    # a stale entry with 8PSK: the return's own cold search takes M_acq, the next M = 8
    bench.store[0] = Entry(fcw, orders=SET_8PSK, hit=False)
    await blockage(bench, 60)
    first = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "cold search on the return")
    assert not first["warm"] and first["m_log2"] == 2
    assert await cold_searches(2) == [3, 2]

    # a restart ends it
    bench.write_cfg(restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    entry = await bench.until(lambda e: e["start"], 20, "cold search of the restart")
    assert entry["m_log2"] == 2
    assert await cold_searches(2) == [2, 2]
    await bench.search_result(1, RS_8 // 4)
    await bench.locks()
    fcw = (await bench.until(lambda e: e["state"] == TRACK, 60, "tracking"))["fcw"]

    # the next return without 8PSK ends it as well
    bench.store[0] = Entry(fcw, orders=SET_8PSK)
    await warm_return(bench, 60)
    await bench.search_result(0, 0)
    await bench.until(lambda e: e["start"], 60, "cold search after the warm failure")
    assert await cold_searches(1) == [3]
    await bench.search_result(1, RS_8 // 4)
    await bench.locks()
    fcw = (await bench.until(lambda e: e["state"] == TRACK, 60, "tracking"))["fcw"]
    bench.store[0] = Entry(fcw, orders=SET_QPSK)
    await warm_return(bench, 60)
    await bench.search_result(0, 0)
    await bench.until(lambda e: e["start"], 60, "cold search after the warm failure")
    assert await cold_searches(3) == [2, 2, 2]
    bench.check()


@cocotb.test()
async def ctrl_cold_order(dut):
    """After a return whose entry carried 8PSK, the cold searches begin with M = 8 when the last
    header accepted on that entry carried 8PSK (a reserved code counts as 8PSK), and with M_acq
    otherwise, a header accepted on another entry or before a restart included."""
    bench = Bench(dut)
    await bench.begin()

    async def track(offset):
        await bench.search_result(1, offset)
        await bench.locks()
        return (await bench.until(lambda e: e["state"] == TRACK, 60, "tracking"))["fcw"]

    async def cold_order(count):
        orders = []
        for index in range(count):
            if index:
                await bench.search_result(0, 0)
            entry = await bench.until(lambda e: e["start"] and not e["warm"], PREDICT_CYCLES + 80, "cold search")
            assert not entry["alternate"] and entry["m_hunt"] == entry["m_log2"] - 1
            orders.append(entry["m_log2"])
        return orders

    async def warm_fail(fcw, orders):
        bench.store[bench.cfg["carrier_select"]] = Entry(fcw, orders=orders)
        await warm_return(bench, 60)
        await bench.search_result(0, 0)

    fcw = await bench.acquire(RS_8 // 6)

    # an 8PSK header before the gap: M = 8 first after the failed warm search
    await bench.confirm(MOD_8PSK)
    await bench.cycles(4)
    await warm_fail(fcw, SET_8PSK | SET_QPSK)
    assert await cold_order(4) == [3, 2, 3, 2]
    fcw = await track(RS_8 // 5)

    # a QPSK header after it: M_acq first
    await bench.confirm(MOD_QPSK)
    await bench.cycles(4)
    await warm_fail(fcw, SET_8PSK | SET_QPSK)
    assert await cold_order(3) == [2, 3, 2]
    fcw = await track(RS_8 // 7)

    # the reserved code, and a stale entry: the return's own cold search takes M = 8
    await bench.confirm(3)
    await bench.cycles(4)
    bench.store[0] = Entry(fcw, orders=SET_8PSK, hit=False)
    await blockage(bench, 60)
    assert await cold_order(3) == [3, 2, 3]
    fcw = await track(RS_8 // 3)

    # an 8PSK header on entry 0, then a return onto entry 1: M_acq first
    await bench.confirm(MOD_8PSK)
    await bench.cycles(4)
    bench.store[1] = Entry(fcw, orders=SET_8PSK)
    dut.blocked_i.value = 1
    await bench.settle()
    bench.write_cfg(carrier_select=1)
    await bench.cycles(60 * TICK_CYCLES)
    dut.blocked_i.value = 0
    start = await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "warm search on entry 1")
    assert start["carrier"] == 1
    await bench.search_result(0, 0)
    assert await cold_order(2) == [2, 3]
    fcw = await track(RS_8 // 4)

    # a restart forgets the header
    await bench.confirm(MOD_8PSK)
    await bench.cycles(4)
    bench.write_cfg(restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    assert await cold_order(1) == [2]
    fcw = await track(RS_8 // 4)
    await warm_fail(fcw, SET_8PSK)
    assert await cold_order(2) == [2, 3]
    bench.check()


async def warm_line_without_lock(bench, entry_fcw, offset=4000):
    """A warm return on a QPSK entry whose loops do not lock; returns the outputs at the result."""
    bench.store[0] = Entry(entry_fcw, MOD_QPSK)
    await warm_return(bench, 60)
    await bench.locks(0, 0)
    await bench.search_result(1, offset)
    return await bench.until(lambda e: e["state"] == SETTLE, 20, "warm result")


@cocotb.test()
async def ctrl_warm_lock_wait(dut):
    """A warm line that gives no lock within WARM_LOCK_SAMPLES sample valids of its result falls back
    to a cold search with a warm failure; locks within the wait, or frame lock, end the wait."""
    bench = Bench(dut, retry_ticks=2000)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 6)

    # no lock: the fallback after exactly the wait, counted in sample valids
    result = await warm_line_without_lock(bench, fcw)
    cold = await bench.until(lambda e: e["start"], 3 * WARM_LOCK_SAMPLES, "cold search after the wait")
    samples = sum(e["sample"] for e in bench.log if result["cycle"] <= e["cycle"] < cold["cycle"])
    assert WARM_LOCK_SAMPLES <= samples <= WARM_LOCK_SAMPLES + 1, samples
    assert cold["state"] == COLD and not cold["warm"] and cold["events"] == 1 << EV_WARM_FAIL, cold
    assert cold["fcw"] == DEFAULT_CFG["base_fcw"] and cold["crec_hold"] and cold["store_restart"]
    assert all(e["state"] == SETTLE for e in bench.log if result["cycle"] <= e["cycle"] < cold["cycle"])
    fcw = await bench.acquire(RS_8 // 5, started=True)

    # both locks within the wait: tracking, and no cold search long after it
    result = await warm_line_without_lock(bench, fcw)
    await bench.sample_valids(WARM_LOCK_SAMPLES - 100, result["cycle"])
    await bench.locks()
    tracked = await bench.until(lambda e: e["state"] == TRACK, 40, "tracking after the late lock")
    await bench.sample_valids(2 * WARM_LOCK_SAMPLES - 64, result["cycle"])
    assert not bench.pulses("start", tracked["cycle"]) and bench.log[-1]["state"] == TRACK
    assert not [e for e in bench.log if e["cycle"] > result["cycle"] and e["events"] >> EV_WARM_FAIL & 1]

    # frame lock ends the wait for good; without a lock the line timer still runs from the result
    result = await warm_line_without_lock(bench, tracked["fcw"])
    dut.frame_locked_i.value = 1
    await bench.cycles(400)
    dut.frame_locked_i.value = 0
    await bench.sample_valids(LINE_SAMPLES - 100, result["cycle"])
    assert not bench.pulses("start", result["cycle"]) and bench.log[-1]["state"] == SETTLE
    bench.check()


@cocotb.test()
async def ctrl_gap_from_lock(dut):
    """The gap limits count from the last cycle of both locks in the tracking gears: a blockage
    during the relock after a long gap is as long as both together, and a gap past the phase-gap
    limit restarts the timing window even where it resumes."""
    bench = Bench(dut, short_gap_ticks=60, phase_gap_ticks=20)
    await bench.begin()

    # settling after the first cold result with no tracking lock yet: a short gap takes the
    # prediction, which misses, and the path searches cold again
    await bench.until(lambda e: e["start"], 100, "cold search start")
    await bench.search_result(1, RS_8 // 5)
    await bench.until(lambda e: e["reseed"], 20, "cold reseed")
    await bench.locks(timing=1, carrier=0)
    await bench.cycles(10 * TICK_CYCLES)
    mark = bench.cycle
    await blockage(bench, 3)
    entry = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 20, "search after the short gap")
    assert entry["state"] == COLD and len(bench.predictions) == 1 and bench.predictions[0][0] > mark
    fcw = await bench.acquire(RS_8 // 5, started=True)
    dut.frame_locked_i.value = 1
    bench.store[0] = Entry(fcw, MOD_QPSK)

    # below both limits: back to tracking on the held phase
    mark = bench.cycle
    await blockage(bench, 10)
    entry = await bench.until(lambda e: e["state"] == TRACK, 20, "resume")
    assert not bench.pulses("timing_restart", mark) and not bench.pulses("start", mark)

    # between the limits: no search, the carrier keeps its gear, the timing window restarts (the
    # stand-in's timing lock stays down until the relock below)
    mark = bench.cycle
    dut.blocked_i.value = 1
    await bench.locks(timing=0, carrier=1)
    await blockage(bench, 40)
    entry = await bench.until(lambda e: e["timing_restart"], 20, "timing restart at the resume")
    assert entry["state"] == SETTLE and not entry["timing_prior"] and not entry["timing_measure"]
    assert not entry["rate_load"] and not entry["timing_gear"] and entry["crec_gear"], entry
    assert entry["fcw"] == fcw and not entry["timing_hold"] and not entry["crec_hold"]
    for name in ("start", "reseed", "fs_restart", "store_restart"):
        assert not bench.pulses(name, mark), f"{name} at a resume"
    assert all(e["state"] != TRACK for e in bench.log if e["cycle"] >= entry["cycle"])

    # a short blockage before the relock adds to the gap: the window restarts again
    await bench.cycles(5 * TICK_CYCLES)
    mark = bench.cycle
    await blockage(bench, 3)
    entry = await bench.until(lambda e: e["timing_restart"], 20, "timing restart at the second resume")
    assert entry["state"] == SETTLE and not entry["timing_prior"] and not bench.pulses("start", mark)

    # after the relock the count starts again
    await bench.cycles(2 * TICK_CYCLES)
    await bench.locks()
    entry = await bench.until(lambda e: e["state"] == TRACK, 40, "tracking after the relock")
    mark = bench.cycle
    await blockage(bench, 10)
    await bench.until(lambda e: e["state"] == TRACK, 20, "resume after the relock")
    assert not bench.pulses("timing_restart", mark)

    # a long gap, then a short blockage 5 ticks into the warm search: still no held phase
    start = await warm_return(bench, 70)
    assert not start["timing_prior"] and start["crec_hold"]
    await bench.locks(0, 0)
    await bench.cycles(5 * TICK_CYCLES)
    mark = bench.cycle
    again = await warm_return(bench, 3)
    assert not again["timing_prior"] and again["crec_hold"], "a stale phase taken as fresh"
    assert again["cycle"] > mark
    bench.check()


@cocotb.test()
async def ctrl_warm_window_lock(dut):
    """During a warm search the carrier lock detector is held clear while the loop integrator lies
    past SEARCH_WINDOW (at most Rs/8) from the prediction, so such a lock takes no tracking gear;
    the window edge itself is inside."""
    bench = Bench(dut)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 5)
    dut.frame_locked_i.value = 1

    async def warm_start():
        dut.blocked_i.value = 1
        await bench.settle()
        await bench.cycles(60 * TICK_CYCLES)
        dut.blocked_i.value = 0
        entry = await bench.until(lambda e: e["start"] and e["warm"], PREDICT_CYCLES + 20, "warm search start")
        await bench.locks(timing=0, carrier=0)
        await bench.cycles(RESEED_LOCK_CYCLES)
        return entry

    async def offset(value):
        dut.carrier_integrator_i.value = value & 0xFFFFFFFF
        return await bench.settle()

    bench.store[0] = (fcw, MOD_QPSK)
    entry = await warm_start()
    assert not entry["lock_clear"]
    for value, outside in ((WARM_WINDOW, False), (WARM_WINDOW + 1, True), (-WARM_WINDOW, False),
                           (-WARM_WINDOW - 1, True), (3 * WARM_WINDOW, True), (0, False)):
        entry = await offset(value)
        assert entry["state"] == WARM and entry["lock_clear"] == outside, (value, entry)

    # a lock past the window is cleared and takes no gear, one inside the window does
    await offset(3 * WARM_WINDOW)
    entry = await bench.locks()
    await bench.cycles(20)
    entry = bench.log[-1]
    assert entry["state"] == WARM and entry["lock_clear"] and not entry["crec_gear"], entry
    assert entry["timing_gear"], "the timing lock is not the window's business"
    assert int(dut.carrier_lock_i.value) == 0
    entry = await offset(WARM_WINDOW // 2)
    await bench.cycles(4)
    entry = bench.log[-1]
    assert entry["state"] == WARM and not entry["lock_clear"] and entry["crec_gear"], entry

    # the failed search goes cold, whose held loop keeps the lock clear until its line is found
    await offset(3 * WARM_WINDOW)
    await bench.search_result(0, 0)
    entry = await bench.until(lambda e: e["start"], 60, "cold search after the warm failure")
    assert entry["state"] == COLD and entry["events"] == 1 << EV_WARM_FAIL
    await offset(0)
    await bench.cycles(4)
    assert bench.log[-1]["lock_clear"] and bench.log[-1]["state"] == COLD
    fcw = await bench.acquire(RS_8 // 7, started=True)
    assert not bench.log[-1]["lock_clear"]

    # a window past Rs/8 is searched to Rs/8 only; a warm result ends the clear
    dut.warm_window_i.value = 0xFFFF_FFFF
    bench.store[0] = (fcw, MOD_QPSK)
    await warm_start()
    entry = await offset(RS_8)
    assert entry["state"] == WARM and not entry["lock_clear"], entry
    entry = await offset(RS_8 + 1)
    assert entry["state"] == WARM and entry["lock_clear"], entry
    await bench.search_result(1, 100)
    entry = await bench.until(lambda e: e["state"] == SETTLE, 20, "warm result")
    await bench.cycles(4)
    assert not bench.log[-1]["lock_clear"] and bench.log[-1]["state"] == SETTLE
    bench.check()


# input samples of the line timer: 512 symbols, and 128 symbols above the longest UW spacing
LINE_SAMPLES = 2048
SPACING_MARGIN_SAMPLES = 512
# retry window far past every line in these tests, at 10 cycles per tick
RETRY_OFF = 0xFFFF


def line_samples(bench, since, until):
    """Sample valids seen in settling or tracking from cycle since up to cycle until."""
    return sum(e["sample"] for e in bench.log
               if since <= e["cycle"] < until and e["state"] in (SETTLE, TRACK))


async def line_exit(bench, since, samples, what):
    """The first search start or reseed after cycle since, within twice the samples given."""
    return await bench.until(lambda e: e["cycle"] > since and (e["start"] or e["reseed"]),
                             int(2 * samples / SAMPLE_DENSITY) + 200, what)


async def cold_line(bench, offset, m_log2=2, timing=0, carrier=0, started=False):
    """A cold search start, unless started says it has been seen, its line and the locks given;
    returns the outputs at the reseed."""
    if not started:
        start = await bench.until(lambda e: e["start"] and not e["warm"], 100, "cold search start")
        assert start["m_log2"] == m_log2
    await bench.search_result(1, offset)
    found = await bench.until(lambda e: e["reseed"], 20, "cold reseed")
    assert found["state"] == SETTLE
    bench.timing_lock = timing
    bench.carrier_lock = carrier
    return found


@cocotb.test()
async def ctrl_line_timer(dut):
    """A line without frame lock that is neither held nor awaiting its first verdict with both
    locks is left after 512 symbols of samples, doubling with every exit since the last frame
    lock."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin()

    # no lock at all, M = 4 with the other line outside the window: 2,048, 4,096, 8,192 samples
    for exits in range(3):
        found = await cold_line(bench, RS_8 // 2, started=exits > 0)
        limit = LINE_SAMPLES << exits
        cold = await line_exit(bench, found["cycle"], limit, f"line exit {exits}")
        samples = line_samples(bench, found["cycle"], cold["cycle"])
        assert limit <= samples <= limit + 3, (exits, samples)
        assert cold["start"] and cold["state"] == COLD and cold["fcw"] == DEFAULT_CFG["base_fcw"]
        assert all(e["state"] == SETTLE for e in bench.log if found["cycle"] <= e["cycle"] < cold["cycle"])

    # frame lock clears the backoff, and the count starts when it falls
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1, started=True)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    verdict(bench, "on")
    await bench.sample_valids(3000, found["cycle"])
    dut.frame_locked_i.value = 1
    await bench.cycles(50)
    dut.frame_locked_i.value = 0
    fell = bench.cycle
    cold = await line_exit(bench, fell, LINE_SAMPLES, "line exit after frame lock")
    samples = line_samples(bench, fell, cold["cycle"])
    assert LINE_SAMPLES - 1 <= samples <= LINE_SAMPLES + 3, samples
    assert cold["start"] and cold["state"] == COLD

    # the timing lock alone keeps no line
    found = await cold_line(bench, -RS_8 // 2, timing=1, started=True)
    cold = await line_exit(bench, found["cycle"], 2 * LINE_SAMPLES, "line exit with a timing lock")
    samples = line_samples(bench, found["cycle"], cold["cycle"])
    assert 2 * LINE_SAMPLES <= samples <= 2 * LINE_SAMPLES + 3, samples
    assert cold["start"] and bench.log[-1]["state"] == COLD
    bench.check()


@cocotb.test()
async def ctrl_line_timer_m8(dut):
    """With M = 8 the line timer takes the other line first, counts again from the retry with the
    first line's time (a retry is no backoff), then searches cold; a short RETRY window still ends a
    line first."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(m_acq_log2=3)
    offset = (RS_8 * 3) // 4
    found = await cold_line(bench, offset, m_log2=3, timing=1)
    retry = await line_exit(bench, found["cycle"], LINE_SAMPLES, "retry of the other line")
    samples = line_samples(bench, found["cycle"], retry["cycle"])
    assert LINE_SAMPLES <= samples <= LINE_SAMPLES + 3, samples
    assert retry["reseed"] and not retry["start"] and retry["state"] == SETTLE and retry["fs_restart"]
    assert retry["fcw"] == wrap32(DEFAULT_CFG["base_fcw"] + offset - RS_8)

    cold = await line_exit(bench, retry["cycle"], LINE_SAMPLES, "cold search after the retry")
    samples = line_samples(bench, retry["cycle"], cold["cycle"])
    assert LINE_SAMPLES <= samples <= LINE_SAMPLES + 3, samples
    assert cold["start"] and cold["state"] == COLD and cold["fcw"] == DEFAULT_CFG["base_fcw"]

    # the RETRY window stays an outer limit from the same start, also for a line with both locks
    # that awaits its first verdict
    bench.write_cfg(retry_ticks=40)
    found = await cold_line(bench, offset, m_log2=3, timing=1, carrier=1, started=True)
    retry = await line_exit(bench, found["cycle"], LINE_SAMPLES, "retry on the RETRY window")
    assert abs(retry["cycle"] - found["cycle"] - 40 * TICK_CYCLES) <= 2 * TICK_CYCLES
    assert retry["reseed"] and not retry["start"]
    bench.check()


async def uw_train(bench, spacing, count):
    """count UW pulses of frame sync, spacing sample valids apart, the first at once."""
    dut = bench.dut
    for index in range(count):
        if index:
            await bench.sample_valids(spacing, bench.cycle)
        dut.frame_uw_found_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.frame_uw_found_i.value = 0


@cocotb.test()
async def ctrl_line_confirmed(dut):
    """A line that had frame lock is left for a cold search, never for the other M = 8 line, and
    no sooner than the longest UW spacing seen plus 128 symbols; a restart forgets that spacing."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(m_acq_log2=3)
    offset = (RS_8 * 3) // 4
    spacing = 4000
    found = await cold_line(bench, offset, m_log2=3, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    verdict(bench, "on")
    dut.frame_locked_i.value = 1
    await uw_train(bench, spacing // 2, 2)
    await uw_train(bench, spacing, 2)
    await bench.cycles(100)
    dut.frame_locked_i.value = 0
    fell = bench.cycle
    cold = await line_exit(bench, fell, spacing + SPACING_MARGIN_SAMPLES, "exit of the confirmed line")
    samples = line_samples(bench, fell, cold["cycle"])
    floor = spacing + SPACING_MARGIN_SAMPLES
    assert floor - 2 <= samples <= floor + 4, samples
    assert cold["start"] and cold["state"] == COLD, "a confirmed line must be left for a cold search"
    assert not bench.pulses("reseed", found["cycle"])

    # the floor stays for the next line, above the backoff of one exit
    found = await cold_line(bench, offset, m_log2=3, started=True)
    retry = await line_exit(bench, found["cycle"], floor, "exit of the next line")
    samples = line_samples(bench, found["cycle"], retry["cycle"])
    assert floor - 2 <= samples <= floor + 4, samples
    assert retry["reseed"] and not retry["start"], "an unconfirmed M = 8 line retries the other line"

    # a restart clears the floor and the backoff
    bench.write_cfg(restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    found = await cold_line(bench, -offset, m_log2=3)
    retry = await line_exit(bench, found["cycle"], LINE_SAMPLES, "exit after the restart")
    samples = line_samples(bench, found["cycle"], retry["cycle"])
    assert LINE_SAMPLES <= samples <= LINE_SAMPLES + 3, samples
    bench.check()


@cocotb.test()
async def ctrl_line_framed_lock_loss(dut):
    """Frame lock keeps a line only with the carrier lock. A line that had frame lock and loses the
    carrier lock is seeded again in the warm form with no rate bound at the total frequency of its
    last steady tracking lock, with frame sync restarted, 512 symbols of samples after the loss and
    then every 512 symbols until the lock is back, whatever the UW spacing, while the timing lock
    stays away as in a fade; it is never searched again meanwhile. A lock that comes back sooner
    keeps the line as it is."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(watchdog=300_000)
    bench.carrier_steady = 1
    spacing = 8000
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    verdict(bench, "on")
    integrator = -54321
    dut.carrier_integrator_i.value = integrator
    dut.frame_locked_i.value = 1
    await uw_train(bench, spacing, 3)
    await bench.sample_valids(3 * LINE_SAMPLES, bench.cycle)
    assert not bench.pulses("start", found["cycle"]) and not bench.pulses("reseed", found["cycle"] + 1)
    total = wrap32(found["fcw"] + integrator)

    # a short loss keeps the line, and the count starts again when the lock is back
    entry = await bench.locks(timing=1, carrier=0)
    lost = entry["cycle"] - 2
    assert entry["state"] == SETTLE
    dut.carrier_integrator_i.value = 3 * integrator
    await bench.sample_valids(LINE_SAMPLES * 3 // 4, lost)
    await bench.locks()
    again = await bench.until(lambda e: e["state"] == TRACK, 40, "tracking again")
    dut.carrier_integrator_i.value = integrator
    await bench.sample_valids(3 * LINE_SAMPLES, again["cycle"])
    assert not bench.pulses("start", found["cycle"]) and not bench.pulses("reseed", found["cycle"] + 1)

    # a lasting loss of both locks under frame lock: a re-seed W after it, and again every W without
    # frame lock
    entry = await bench.locks(timing=0, carrier=0)
    lost = entry["cycle"] - 2
    dut.carrier_integrator_i.value = 5 * integrator
    since = lost
    for index in range(3):
        reseed = await line_exit(bench, since, LINE_SAMPLES, f"re-seed {index} on the line")
        samples = line_samples(bench, since, reseed["cycle"])
        assert LINE_SAMPLES - 4 <= samples <= LINE_SAMPLES + 4, (index, samples)
        assert reseed["reseed"] and reseed["seed_warm"] and reseed["bound"] == 0 and not reseed["crec_gear"]
        assert reseed["fs_restart"] and not reseed["start"] and reseed["state"] == SETTLE
        assert reseed["fcw"] == total, (reseed["fcw"], total)
        dut.frame_locked_i.value = 0
        dut.carrier_integrator_i.value = 0
        since = reseed["cycle"]

    # the lock back: tracking on the line, with no search
    await bench.locks()
    back = await bench.until(lambda e: e["state"] == TRACK, 40, "tracking after the re-seeds")
    await bench.sample_valids(2 * LINE_SAMPLES, back["cycle"])
    assert not bench.pulses("start", found["cycle"])
    bench.check()


@cocotb.test()
async def ctrl_line_reseed_missed(dut):
    """A re-seed of a lost framed line that runs its whole W with the timing lock and gives no
    carrier lock ends the re-seeds: the line is left W later for a cold search, with the backoff,
    with RETRY disabled too. A re-seed made without the timing lock, or whose W sees the timing
    lock fall, is followed by another re-seed."""
    bench = Bench(dut, retry_ticks=0)
    await bench.begin(watchdog=400_000)
    bench.carrier_steady = 1
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    verdict(bench, "on")
    integrator = 12345
    dut.carrier_integrator_i.value = integrator
    dut.frame_locked_i.value = 1
    await bench.sample_valids(3 * LINE_SAMPLES, found["cycle"])
    total = wrap32(found["fcw"] + integrator)

    async def reseed(since, what):
        entry = await line_exit(bench, since, LINE_SAMPLES, what)
        samples = line_samples(bench, since, entry["cycle"])
        assert LINE_SAMPLES - 4 <= samples <= LINE_SAMPLES + 4, (what, samples)
        assert entry["reseed"] and not entry["start"] and entry["state"] == SETTLE, what
        assert entry["fcw"] == total, (what, entry["fcw"], total)
        return entry["cycle"]

    # a fade takes both locks: re-seeds without the timing lock go on
    entry = await bench.locks(timing=0, carrier=0)
    since = await reseed(entry["cycle"] - 2, "re-seed in the fade")
    dut.frame_locked_i.value = 0
    dut.carrier_integrator_i.value = 0
    since = await reseed(since, "second re-seed in the fade")

    # the timing lock back within a W: that re-seed is made with it
    await bench.sample_valids(LINE_SAMPLES // 2, since)
    bench.timing_lock = 1
    since = await reseed(since, "re-seed after the timing lock came back")

    # the timing lock falls for a while within the W: one more re-seed
    await bench.sample_valids(LINE_SAMPLES // 2, since)
    bench.timing_lock = 0
    await bench.cycles(100)
    bench.timing_lock = 1
    since = await reseed(since, "re-seed after a timing lock drop")

    # a whole W with the timing lock and no carrier lock: a cold search W after the re-seed
    cold = await line_exit(bench, since, LINE_SAMPLES, "cold search after a missed re-seed")
    samples = line_samples(bench, since, cold["cycle"])
    assert LINE_SAMPLES - 4 <= samples <= LINE_SAMPLES + 4, samples
    assert cold["start"] and cold["state"] == COLD and not cold["warm"], "a missed re-seed must end the line"
    assert cold["fcw"] == DEFAULT_CFG["base_fcw"]

    # the exit counted in the backoff: the next line without a lock gets 2 W
    found = await cold_line(bench, -RS_8 // 2, started=True)
    cold = await line_exit(bench, found["cycle"], 2 * LINE_SAMPLES, "exit of the next line")
    samples = line_samples(bench, found["cycle"], cold["cycle"])
    assert 2 * LINE_SAMPLES <= samples <= 2 * LINE_SAMPLES + 3, samples
    assert cold["start"] and cold["state"] == COLD
    bench.check()


# input samples of a held line: the longest UW spacing (UW, header, 2,040 bytes of BPSK), the next UW
# and header, and 128 symbols
HOLD_SAMPLES = 4 * (64 + 96 + 8 * 2040 + 64 + 96 + 128)


def verdict(bench, value):
    """A line check verdict on the present line, seen by the controller from the next cycle on;
    returns the present cycle."""
    bench.line_verdict = value
    bench.verdict_new = True
    return bench.cycle


@cocotb.test()
async def ctrl_line_held(dut):
    """A line with both locks and a steady carrier lock is not left on the timer while its first
    check verdict is awaited. Once the verdict puts it on the carrier it is held: the count starts
    again and the line is left only after HOLD samples without frame lock."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(watchdog=400_000)

    # steady, no verdict: kept far past W
    bench.carrier_steady = 1
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    await bench.sample_valids(8 * LINE_SAMPLES, found["cycle"])
    assert not bench.pulses("start", found["cycle"]), "a line awaiting its verdict was left"

    # the verdict on the carrier holds the line for HOLD samples from that verdict
    held = verdict(bench, "on")
    cold = await line_exit(bench, held, HOLD_SAMPLES, "exit of the held line")
    samples = line_samples(bench, held, cold["cycle"])
    assert HOLD_SAMPLES - 2 <= samples <= HOLD_SAMPLES + 4, samples
    assert cold["start"] and cold["state"] == COLD
    bench.check()


@cocotb.test()
async def ctrl_line_held_lock_loss(dut):
    """A held line that loses a lock is no longer held: its count starts again and it gets W from
    there; regaining both locks holds it again on the verdict it had."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(watchdog=300_000)
    bench.carrier_steady = 1
    await cold_line(bench, RS_8 // 2, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    mark = verdict(bench, "on")
    await bench.sample_valids(3 * LINE_SAMPLES, mark)

    entry = await bench.locks(timing=0, carrier=1)
    lost = entry["cycle"] - 2
    assert entry["state"] == SETTLE
    await bench.sample_valids(LINE_SAMPLES // 2, lost)
    assert not bench.pulses("start", mark), "the line was left at once when a lock fell"
    await bench.locks()
    again = await bench.until(lambda e: e["state"] == TRACK, 40, "tracking again")
    await bench.sample_valids(3 * LINE_SAMPLES, again["cycle"])
    assert not bench.pulses("start", mark), "the line was left although held again"

    # a lock lost for good: W from the loss
    entry = await bench.locks(timing=0, carrier=1)
    lost = entry["cycle"] - 2
    cold = await line_exit(bench, lost, LINE_SAMPLES, "exit after the lock loss")
    samples = line_samples(bench, lost, cold["cycle"])
    assert LINE_SAMPLES - 4 <= samples <= LINE_SAMPLES + 4, samples
    bench.check()


@cocotb.test()
async def ctrl_line_judged(dut):
    """A line with both locks is not left on the timer before its first verdict, steady or not.
    A verdict on the carrier starts the count again, and a line that is still not steady is left
    W after it unless it becomes steady and so held. Before the verdict, a lock that falls past W
    leaves the line at once."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(watchdog=400_000)

    # both locks without a steady lock: kept far past W, then W from the verdict
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    await bench.sample_valids(4 * LINE_SAMPLES, found["cycle"])
    assert not bench.pulses("start", found["cycle"]), "a locked line awaiting its verdict was left"
    mark = verdict(bench, "on")
    cold = await line_exit(bench, mark, LINE_SAMPLES, "exit W after the verdict")
    samples = line_samples(bench, mark, cold["cycle"])
    assert LINE_SAMPLES - 2 <= samples <= LINE_SAMPLES + 4, samples
    assert cold["start"] and cold["state"] == COLD

    # no verdict yet: a lock that falls past W (now 2 W) ends the line at once
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1, started=True)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    await bench.sample_valids(3 * LINE_SAMPLES, found["cycle"])
    assert not bench.pulses("start", found["cycle"])
    mark = bench.cycle
    await bench.locks(timing=1, carrier=0)
    await bench.cycles(10)
    exits = bench.pulses("start", mark)
    assert exits and exits[0]["cycle"] - mark <= 6 and exits[0]["state"] == COLD, "no exit when the lock fell"

    # a verdict on, then steady within W (now 4 W): held, not left at W
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1, started=True)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    mark = verdict(bench, "on")
    await bench.sample_valids(2 * LINE_SAMPLES, mark)
    bench.carrier_steady = 1
    await bench.sample_valids(8 * LINE_SAMPLES, mark)
    assert not bench.pulses("start", found["cycle"]), "a line that became steady after its verdict was left"
    bench.check()


@cocotb.test()
async def ctrl_line_off_twice(dut):
    """A line that has had a verdict on the carrier is left on the check only on two off verdicts
    in a row: one off verdict leaves a held line held, an on verdict between two off ones keeps
    it, and the second off in a row leaves it at once. The first verdict of a line decides alone
    (ctrl_line_check_off)."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(watchdog=400_000)
    bench.carrier_steady = 1
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    verdict(bench, "on")
    await bench.sample_valids(1000, found["cycle"])

    mark = verdict(bench, "off")
    await bench.sample_valids(3 * LINE_SAMPLES, mark)
    assert not bench.pulses("start", found["cycle"]) and not bench.pulses("reseed", found["cycle"]), \
        "a held line was left on one off verdict"
    verdict(bench, "on")
    await bench.cycles(20)
    verdict(bench, "off")
    await bench.sample_valids(500, bench.cycle)
    assert not bench.pulses("start", found["cycle"]), "an off verdict after an on one left the line"
    mark = verdict(bench, "off")
    cold = await bench.until(lambda e: e["start"] or e["reseed"], 20, "exit on the second off verdict")
    assert cold["cycle"] - mark <= 5 and cold["start"] and cold["state"] == COLD
    bench.check()


@cocotb.test()
async def ctrl_line_check_off(dut):
    """A verdict off the carrier while the carrier lock holds leaves the line at once: the other
    M = 8 line when it may be tried, else a cold search, which backs the timer off. Without carrier
    lock, or with frame lock or a header being read, the verdict leaves nothing."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(m_acq_log2=3)
    bench.carrier_steady = 1
    offset = (RS_8 * 3) // 4
    await cold_line(bench, offset, m_log2=3, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    mark = verdict(bench, "off")
    retry = await bench.until(lambda e: e["reseed"] or e["start"], 10, "retry on the verdict")
    assert retry["cycle"] - mark <= 4, "the verdict did not leave the line at once"
    assert retry["reseed"] and not retry["start"] and retry["fs_restart"]
    assert retry["fcw"] == wrap32(DEFAULT_CFG["base_fcw"] + offset - RS_8)

    # the other line: the verdict left without carrier lock, with a header read and with frame lock
    await bench.until(lambda e: e["cycle"] > retry["cycle"] + 20 and e["state"] == TRACK, 60, "tracking")
    await bench.locks(timing=1, carrier=0)
    mark = verdict(bench, "off")
    await bench.cycles(100)
    assert not bench.pulses("start", mark) and not bench.pulses("reseed", mark)
    dut.frame_header_busy_i.value = 1
    await bench.locks()
    await bench.cycles(100)
    assert not bench.pulses("start", mark), "a line whose header is read was left on the check"
    dut.frame_locked_i.value = 1
    dut.frame_header_busy_i.value = 0
    await bench.cycles(100)
    assert not bench.pulses("start", mark), "a line with frame lock was left on the check"
    dut.frame_locked_i.value = 0
    cold = await bench.until(lambda e: e["start"], 10, "cold search on the verdict")
    assert cold["state"] == COLD and cold["fcw"] == DEFAULT_CFG["base_fcw"]

    # the exit counted for the backoff: a line without lock now gets 2 W
    found = await cold_line(bench, -offset, m_log2=3, started=True)
    exit_entry = await line_exit(bench, found["cycle"], 2 * LINE_SAMPLES, "exit after the backoff")
    samples = line_samples(bench, found["cycle"], exit_entry["cycle"])
    assert 2 * LINE_SAMPLES <= samples <= 2 * LINE_SAMPLES + 3, samples
    bench.check()


@cocotb.test()
async def ctrl_header_busy(dut):
    """The line timer leaves no line while frame sync reads the header of a UW it found."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin()
    found = await cold_line(bench, RS_8 // 2)
    await bench.sample_valids(LINE_SAMPLES - 100, found["cycle"])
    dut.frame_header_busy_i.value = 1
    await bench.sample_valids(LINE_SAMPLES + 400, found["cycle"])
    assert not bench.pulses("start", found["cycle"]), "the line was left while its header was read"
    dut.frame_header_busy_i.value = 0
    released = bench.cycle
    cold = await bench.until(lambda e: e["start"], 10, "exit once the header is decided")
    assert cold["cycle"] - released <= 4
    bench.check()


@cocotb.test()
async def ctrl_line_back(dut):
    """Frame lock on the held loop during a cold search from a line goes back to that line: its FCW
    with a step, the register roll-off, the hunting M, the carrier released, no reseed and no frame
    sync restart, and the line check cleared of the search's samples; the search result that follows
    is dropped and the backoff is cleared."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin()
    offset = RS_8 // 2
    for exits in range(2):
        found = await cold_line(bench, offset, timing=1, started=exits > 0)
        cold = await line_exit(bench, found["cycle"], LINE_SAMPLES << exits, f"line exit {exits}")
        assert cold["start"]
    line = found
    assert cold["fcw"] == DEFAULT_CFG["base_fcw"] and cold["rolloff"] == ROLLOFF_035
    await bench.cycles(60)
    bench.carrier_lock = 1
    dut.frame_locked_i.value = 1
    back = await bench.until(lambda e: e["state"] != COLD, 10, "return to the line")
    assert back["state"] == SETTLE, "the carrier lock was cleared in the search"
    assert back["fcw"] == line["fcw"] and back["rolloff"] == DEFAULT_CFG["rolloff"]
    assert not back["reseed"] and not back["fs_restart"] and not back["crec_hold"]
    assert back["m_hunt"] == line["m_hunt"] and back["check_clear"]
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking on the line")
    await bench.search_result(1, -offset)
    await bench.cycles(20)
    assert not bench.pulses("reseed", back["cycle"] - 1) and not bench.pulses("start", back["cycle"] - 1)
    assert bench.log[-1]["fcw"] == line["fcw"], "the result of the abandoned search was taken"

    # the backoff is cleared and the confirmed line is left for a cold search
    verdict(bench, "on")
    await bench.cycles(4)
    dut.frame_locked_i.value = 0
    fell = bench.cycle
    cold = await line_exit(bench, fell, LINE_SAMPLES, "exit of the line taken back")
    samples = line_samples(bench, fell, cold["cycle"])
    assert LINE_SAMPLES - 1 <= samples <= LINE_SAMPLES + 3, samples
    assert cold["start"]
    bench.check()


async def frame_lock_back(bench, line_fcw, what):
    """Frame lock during the cold search just started takes the path back to the line of line_fcw,
    and the search result that follows is dropped; frame lock falls again afterwards."""
    dut = bench.dut
    start = await bench.until(lambda e: e["start"], PREDICT_CYCLES + 100, f"cold search {what}")
    assert start["state"] == COLD and not start["warm"]
    assert start["fcw"] == DEFAULT_CFG["base_fcw"] and start["fs_restart"]
    await bench.cycles(60)
    dut.frame_locked_i.value = 1
    back = await bench.until(lambda e: e["state"] != COLD, 10, f"return to the line {what}")
    assert back["state"] in (SETTLE, TRACK) and back["fcw"] == line_fcw, back
    assert not back["reseed"] and not back["fs_restart"] and not back["crec_hold"]
    await bench.search_result(1, -RS_8 // 3)
    await bench.cycles(20)
    for name in ("reseed", "fs_restart", "start"):
        assert not bench.pulses(name, back["cycle"] - 1), f"{name} after the return to the line {what}"
    assert bench.log[-1]["fcw"] == line_fcw, f"the result of the abandoned search was taken {what}"
    await bench.until(lambda e: e["state"] == TRACK, 40, f"tracking on the line {what}")
    dut.frame_locked_i.value = 0
    await bench.cycles(10)


@cocotb.test()
async def ctrl_line_back_restart(dut):
    """The cold search after a restart from tracking, and after a disable in tracking and the
    enable, holds the carrier loop on the line the path had, and frame lock during it goes back to
    that line as after a line exit, so frame sync keeps its lock and burst."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin()
    fcw = await bench.acquire(RS_8 // 2)

    bench.write_cfg(restart=1)
    await RisingEdge(dut.clk_i)
    bench.write_cfg(restart=0)
    await frame_lock_back(bench, fcw, "after the restart")

    bench.write_cfg(enable=0)
    await bench.cycles(50)
    bench.write_cfg(enable=1)
    await frame_lock_back(bench, fcw, "after the enable")
    bench.check()


@cocotb.test()
async def ctrl_resume_judging(dut):
    """A resume past the phase-gap limit restarts the count of a line with both locks. A line that
    awaits its first verdict past W is then not left when the timing restart clears its lock, and
    is judged again once both locks are back."""
    bench = Bench(dut, retry_ticks=RETRY_OFF, short_gap_ticks=100, phase_gap_ticks=20)
    await bench.begin(watchdog=300_000)
    found = await cold_line(bench, RS_8 // 2, timing=1, carrier=1)
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    await bench.sample_valids(3 * LINE_SAMPLES, found["cycle"])
    assert not bench.pulses("start", found["cycle"])

    await blockage(bench, 40)
    resume = await bench.until(lambda e: e["timing_restart"], 20, "timing restart at the resume")
    bench.timing_lock = 0
    assert resume["state"] == SETTLE
    await bench.sample_valids(LINE_SAMPLES // 2, resume["cycle"])
    assert not bench.pulses("start", found["cycle"]), "the line was left when the resume cleared its lock"
    await bench.locks()
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking after the relock")
    await bench.sample_valids(3 * LINE_SAMPLES, resume["cycle"])
    assert not bench.pulses("start", found["cycle"]), "a relocked line awaiting its verdict was left"

    # without the relock the line gets W from the resume
    await blockage(bench, 40)
    resume = await bench.until(lambda e: e["timing_restart"], 20, "timing restart at the second resume")
    bench.timing_lock = 0
    cold = await line_exit(bench, resume["cycle"], LINE_SAMPLES, "exit W after the resume")
    samples = line_samples(bench, resume["cycle"], cold["cycle"])
    assert LINE_SAMPLES - 4 <= samples <= LINE_SAMPLES + 4, samples
    assert cold["start"] and cold["state"] == COLD
    bench.check()


@cocotb.test()
async def ctrl_first_sample(dut):
    """From reset, and after enable, the path stays idle until its first sample, and that sample
    starts the cold search with the registers written before it."""
    bench = Bench(dut)
    bench.samples_on = False
    await bench.begin()
    await bench.cycles(200)
    assert all(e["state"] == IDLE and not e["start"] for e in bench.log), "a search started before any sample"
    assert all(e["timing_hold"] and e["crec_hold"] for e in bench.log[2:])

    base = 0x0345_6789
    dut.m_acq_log2_i.value = 3
    bench.write_cfg(base_fcw=base, rolloff=ROLLOFF_005)
    await bench.cycles(20)
    assert bench.log[-1]["rolloff"] == ROLLOFF_005, "the roll-off follows the register while idle"
    bench.samples_on = True
    start = await bench.until(lambda e: e["start"], 100, "cold search at the first sample")
    first = next(e for e in bench.log if e["sample"])
    assert start["cycle"] == first["cycle"] + 1, (first["cycle"], start["cycle"])
    assert start["state"] == COLD and start["m_log2"] == 3 and start["m_hunt"] == MOD_8PSK
    assert start["fcw"] == base and start["rolloff"] == ROLLOFF_035
    await bench.acquire(RS_8 // 4, m_log2=3, started=True)

    # disable, write, enable: still idle until the next sample, which takes the new registers
    bench.write_cfg(enable=0)
    await bench.cycles(10)
    bench.samples_on = False
    await bench.cycles(5)
    dut.m_acq_log2_i.value = 2
    bench.write_cfg(enable=1, base_fcw=-base)
    mark = bench.cycle
    await bench.cycles(100)
    assert all(e["state"] == IDLE for e in bench.log if e["cycle"] > mark)
    bench.samples_on = True
    start = await bench.until(lambda e: e["start"], 100, "cold search after enable")
    first = next(e for e in bench.log if e["cycle"] > mark and e["sample"])
    assert start["cycle"] == first["cycle"] + 1
    assert start["m_log2"] == 2 and start["fcw"] == wrap32(-base)
    bench.check()


@cocotb.test()
async def ctrl_disable_locks(dut):
    """A disable in tracking holds both loops, restarts timing and frame sync and holds the carrier
    lock clear for as long as the path is disabled."""
    bench = Bench(dut)
    await bench.begin()
    await bench.acquire(RS_8 // 5)
    dut.frame_locked_i.value = 1
    await bench.cycles(100)
    mark = bench.cycle
    bench.write_cfg(enable=0)
    await bench.cycles(300)
    after = [e for e in bench.log if e["cycle"] > mark + 1]
    assert after[0]["state"] == IDLE and after[0]["timing_hold"] and after[0]["crec_hold"], after[0]
    assert after[0]["timing_restart"] and after[0]["fs_restart"], "disable must restart timing and frame sync"
    assert all(e["lock_clear"] for e in after), "the carrier lock must stay clear while disabled"
    assert all(e["state"] == IDLE and e["timing_hold"] and e["crec_hold"] for e in after)
    assert sum(e["timing_restart"] for e in after) == 1 and sum(e["fs_restart"] for e in after) == 1
    assert not any(e["start"] or e["reseed"] for e in after)

    # enable again: a cold search at the next sample, whose held loop keeps the lock clear until
    # its line is found
    bench.write_cfg(enable=1)
    start = await bench.until(lambda e: e["start"], 100, "cold search after enable")
    assert start["state"] == COLD
    await bench.cycles(3)
    assert bench.log[-1]["lock_clear"]
    bench.check()


async def restart_cold(bench):
    """A restart and the start of its cold search; returns the outputs at the start."""
    bench.write_cfg(restart=1)
    await RisingEdge(bench.dut.clk_i)
    bench.write_cfg(restart=0)
    return await bench.until(lambda e: e["start"] and not e["warm"], 20, "cold search after restart")


async def read_and_find(bench, reading, found, m_log2):
    """A reading of the cold search and its result; returns the outputs at the reseed."""
    await bench.cycles(5)
    bench.search_reading = reading
    line = await cold_line(bench, found, m_log2=m_log2, started=True)
    assert line["events"] & (1 << EV_COLD)
    return line["fcw"] - DEFAULT_CFG["base_fcw"]


@cocotb.test()
async def ctrl_search_reading(dut):
    """A cold line that the search reading puts more than Rs/(2M) off, with the other candidate
    within Rs/(2M) of the reading, is swapped for that candidate at the result, which counts as its
    retry: an off verdict on it searches cold. A line the reading puts on, or off with the other
    candidate off too, is taken as found, and its off verdict retries the other line."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(m_acq_log2=3, watchdog=400_000)
    base = DEFAULT_CFG["base_fcw"]
    half = RS_8 // 2  # Rs/16, the threshold at M = 8
    step = 1 << READING_SHIFT  # one unit of the reading
    carrier = -(6553 << READING_SHIFT)  # about -0.05 Rs
    wrong = carrier + RS_8
    bin_ = RS_8 // 64  # one M-th power bin at M = 8
    right = RS_8 - RS_8 // 4

    # the wrong line of the customer's case is swapped for the carrier at once
    await bench.until(lambda e: e["start"] and not e["warm"], 100, "cold search start")
    assert await read_and_find(bench, carrier, wrong, 3) == carrier
    bench.timing_lock, bench.carrier_lock = 1, 1
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    mark = verdict(bench, "off")
    cold = await bench.until(lambda e: e["start"] or e["reseed"], 10, "exit on the verdict")
    assert cold["start"] and cold["state"] == COLD, "the swap did not count as the retry"
    bench.timing_lock, bench.carrier_lock = 0, 0

    # a reading on the found line keeps it, and its off verdict retries the other line
    assert await read_and_find(bench, carrier, carrier, 3) == carrier
    bench.timing_lock, bench.carrier_lock = 1, 1
    await bench.until(lambda e: e["state"] == TRACK, 40, "tracking")
    mark = verdict(bench, "off")
    retry = await bench.until(lambda e: e["cycle"] > mark and (e["start"] or e["reseed"]), 10, "retry")
    assert retry["reseed"] and retry["fcw"] == wrap32(base + carrier + RS_8)
    bench.timing_lock, bench.carrier_lock = 0, 0

    # bounds: more than Rs/(2M) from the found line and at most Rs/(2M) from the other, both signs
    cases = [
        (wrong - half, wrong, wrong),  # on the found line's edge
        (wrong - half - step, wrong, carrier),
        (wrong - 3 * half, wrong, carrier),  # on the other's far edge
        (wrong - 3 * half - step, wrong, wrong),  # off both
        (carrier + half, carrier, carrier),
        (carrier + half + step, carrier, carrier + RS_8),
        (carrier + 3 * half, carrier, carrier + RS_8),
        (carrier + 3 * half + step, carrier, carrier),
        (0, 0, 0),  # a line at zero reads on
        (-RS_8 - half, 0, -RS_8),  # at zero the other candidate is Rs/M below
        (RS_8 - half + step, 0, RS_8),  # and the reading may name the one above
        (RS_8 - 6 * step, bin_ // 2, RS_8 + bin_ // 2),  # carrier at Rs/8, the bin-0 alias found
        (RS_8 - 6 * step, bin_, RS_8 + bin_),  # one bin past the window edge is still taken
        (RS_8 - 6 * step, bin_ + 1, bin_ + 1),  # and no more
        ((carrier, carrier + half - step), wrong, carrier),  # halves apart, each near the carrier
        ((carrier, wrong), wrong, wrong),  # the early half on the found line
        ((wrong, carrier), wrong, wrong),  # the recent half on it
        ((carrier, carrier + half + step), wrong, wrong),  # the early half past the bound
        ((carrier - half, carrier), wrong, carrier),  # the recent half on the far bound
        ((right, 0), right, right),  # a right line that came on in the recent half only
    ]
    for reading, found, taken in cases:
        await restart_cold(bench)
        assert await read_and_find(bench, reading, found, 3) == taken, (reading, found, taken)

    # a reading from before the search's clear is stale and swaps nothing
    bench.reading_kept = True
    bench.search_reading = carrier
    await bench.cycles(3)
    await restart_cold(bench)
    assert await read_and_find(bench, carrier, wrong, 3) == wrong
    bench.reading_kept = False
    bench.check()


@cocotb.test()
async def ctrl_search_reading_m4(dut):
    """With M = 4 the other candidate, Rs/4 away, is taken only when it lies inside +-Rs/8 and one
    bin, so the reading swaps a line only at the window edge; without a reading nothing is
    swapped."""
    bench = Bench(dut, retry_ticks=RETRY_OFF)
    await bench.begin(m_acq_log2=2)
    edge = RS_8 + (40 << READING_SHIFT)
    await bench.until(lambda e: e["start"] and not e["warm"], 100, "cold search start")
    assert await read_and_find(bench, edge - 2 * RS_8, edge, 2) == edge - 2 * RS_8
    await restart_cold(bench)
    assert await read_and_find(bench, -edge + 2 * RS_8, -edge, 2) == -edge + 2 * RS_8
    # carrier at +Rs/8 and the alias at -Rs/8 found with a positive interpolation error
    bin_ = RS_8 // 32
    await restart_cold(bench)
    assert await read_and_find(bench, RS_8, -RS_8 + bin_, 2) == RS_8 + bin_
    await restart_cold(bench)
    assert await read_and_find(bench, RS_8, -RS_8 + bin_ + 1, 2) == -RS_8 + bin_ + 1
    # the other candidate of a line at +-Rs/16 lies outside the window
    await restart_cold(bench)
    assert await read_and_find(bench, RS_8 // 2 - 2 * RS_8, RS_8 // 2, 2) == RS_8 // 2
    await restart_cold(bench)
    assert await read_and_find(bench, -RS_8 // 2 + 2 * RS_8, -RS_8 // 2, 2) == -RS_8 // 2
    await restart_cold(bench)
    bench.search_reading = None
    await bench.search_result(1, edge)
    line = await bench.until(lambda e: e["reseed"], 20, "cold reseed")
    assert line["fcw"] == wrap32(DEFAULT_CFG["base_fcw"] + edge)
    bench.check()
