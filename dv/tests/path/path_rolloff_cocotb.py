import math

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pkg_layout
from path_bench import PathBench, check_tokens
from path_cocotb import (FCW_PER_RS, PSK8, QPSK, TARGET_SYMBOLS, Case, config, delivered_bursts,
                         edited_stimulus, expected_after, psk_symbol_error_rate, stimulus_for)

WARM_TARGET_SYMBOLS = 256
ESN0_QPSK_DB = 8.5  # reacquisition conditions of the interface specification

# register reset values of fields that the shared path configuration may not fill (STORE 0x71A,
# CARRIER_LOCK lock_enter 1 and lock_leave 4)
RESET_FIELDS = {"acq": dict(store_update_log2=10, store_alpha_shift=1, store_beta_shift=7),
                "carrier": dict(lock_enter=1, lock_leave=4)}


def path_config(case, **registers):
    cfg = config(case, **registers)
    for unit, fields in RESET_FIELDS.items():
        for name, value in fields.items():
            cfg[unit].setdefault(name, value)
    return cfg


class LockBench(PathBench):
    """Path bench that also drives tick_count_i from its own ticks and watches both locks at the
    path status port."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.status_layout = pkg_layout.package().layout("path_status_t")
        self.ticks = 0

    async def start(self):
        # inputs the shared path bench leaves undriven start from random values in Verilator
        for name in ("regs_store_write_i", "regs_store_addr_i", "regs_store_wdata_i", "regs_store_wstrb_i",
                     "regs_store_raddr_i"):
            if hasattr(self.dut, name):
                getattr(self.dut, name).value = 0
        # the shared bench drives the tick count itself once it keeps one
        if hasattr(self.dut, "tick_count_i") and not hasattr(self, "tick_count"):
            self.dut.tick_count_i.value = 0
            cocotb.start_soon(self._count_ticks())
        await super().start()

    async def _count_ticks(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            tick = int(dut.tick_i.value)
            await FallingEdge(dut.clk_i)
            if tick:
                self.ticks += 1
                dut.tick_count_i.value = self.ticks & 0xFFFFFFFF

    def status(self):
        return self.status_layout.unpack(int(self.dut.path_stat_status_o.value))

    async def lock_after(self, sample, limit_symbols):
        """Samples from sample to both locks, counted once a lock is seen low from there on; returns
        (symbols or None, total frequency at the lock in FCW)."""
        dropped = False
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if self.holding or self.position < sample:
                continue
            status = self.status()
            both = status["timing_lock"] and status["carrier_lock"]
            if not both:
                dropped = True
            elif dropped:
                total = ((status["fcw"] + status["integrator"] + (1 << 31)) % (1 << 32)) - (1 << 31)
                symbols = (self.position - sample) / 4
                await FallingEdge(self.dut.clk_i)
                return symbols, total
            if self.position - sample > 4 * limit_symbols or self.done:
                await FallingEdge(self.dut.clk_i)
                return None, None


def report(dut, errors):
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def burst_errors(stimulus, tokens, first_symbol, esn0_db):
    """Bursts that start at first_symbol or later and end before the stream does must arrive whole
    and unerased, each with no more wrong bits than four times the theoretical symbol error rate
    allows (plus three)."""
    schedule = stimulus.schedule
    burst_symbols = max(b - a for a, b in zip(schedule.burst_start, schedule.burst_start[1:]))
    expected = expected_after(schedule, first_symbol, schedule.symbol_count() - burst_symbols)
    delivered = delivered_bursts(tokens)
    errors = []
    if not expected:
        errors.append(f"stimulus: no whole burst after symbol {first_symbol}")
    for key, payload, modulation in expected:
        if key not in delivered:
            errors.append(f"burst {key} not delivered")
            continue
        data, erased, _ = delivered[key]
        if erased:
            errors.append(f"burst {key}: {erased} bytes erased")
        wrong = sum(bin(a ^ b).count("1") for a, b in zip(data, payload))
        symbols = len(payload) * 8 / (modulation + 1)
        limit = math.ceil(4 * psk_symbol_error_rate(modulation, esn0_db) * symbols) + 3
        if wrong > limit:
            errors.append(f"burst {key}: {wrong} wrong bits in {symbols:.0f} symbols, at most {limit} at "
                          f"Es/N0 {esn0_db} dB")
    return errors


# COLD TIMING ACQUISITION
async def cold(dut, rolloff, seed):
    """QPSK at Es/N0 8.5 dB, +0.06 Rs, +50 ppm: both locks within 2,048 symbols, and every burst
    starting 512 symbols after the lock delivered unerased."""
    case = Case(f"cold_rolloff_{rolloff}", QPSK, 0.06, 50.0, esn0_db=ESN0_QPSK_DB, rolloff=rolloff, symbols=6000,
                seed=seed)
    stimulus = stimulus_for(case)
    bench = LockBench(dut, stimulus, path_config(case), seed=seed)
    await bench.start()
    watcher = cocotb.start_soon(bench.lock_after(0, 3 * TARGET_SYMBOLS))
    await bench.run(len(stimulus.re) + 20000)
    symbols, total = await watcher
    errors = []
    dut._log.info("roll-off %.2f: both locks after %s symbols, total frequency %s Rs (channel %+.4f)", rolloff,
                  symbols, None if total is None else f"{total / FCW_PER_RS:+.5f}", case.offset)
    if symbols is None or symbols > TARGET_SYMBOLS:
        errors.append(f"both locks after {symbols} symbols, cold target {TARGET_SYMBOLS}")
    else:
        errors += burst_errors(stimulus, bench.observed.tokens, symbols + 512, case.esn0_db)
    errors += check_tokens(bench.observed.tokens, stimulus.schedule).errors
    report(dut, errors)


@cocotb.test()
async def rolloff_005_cold(dut):
    await cold(dut, 0.05, 61)


@cocotb.test()
async def rolloff_010_cold(dut):
    await cold(dut, 0.10, 62)


# WARM TIMING ACQUISITION
async def warm(dut, rolloff, seed, gap_symbols=400):
    """QPSK at Es/N0 8.5 dB: a dead input of 400 symbols ending in mid-payload (GAP 5 ticks, so the
    return is warm). Both locks within 256 symbols of the return, and every burst after it
    delivered unerased with no more wrong bits than the Es/N0 allows."""
    case = Case(f"warm_rolloff_{rolloff}", QPSK, -0.04, 50.0, esn0_db=ESN0_QPSK_DB, rolloff=rolloff, symbols=7000,
                seed=seed)
    marks = {}

    def gap(channel, schedule):
        # the return 200 symbols into the payload of the first burst starting after symbol 4,000
        index = next(i for i, start in enumerate(schedule.burst_start) if start >= 4000)
        back_symbol = schedule.burst_start[index] + 160 + 200
        start = channel.sample_count(back_symbol - gap_symbols)
        back = channel.sample_count(back_symbol)
        channel.add_blockage(start, back - start, zero_noise=True)
        marks.update(back=back, back_symbol=back_symbol)
        return None

    stimulus = edited_stimulus(case, gap)
    # A tick is 64 cycles here, so the 400-symbol gap spans 25 ticks although the timing moves only by
    # 400 symbols of the 50 ppm clock; PHASE_GAP is raised to keep the held phase, as a real gap of
    # 400 symbols would.
    # STORE with an update every 16 ticks (1,024 cycles): an entry is written one interval after the
    # first accepted UW, and the reset interval of 1,024 ticks is longer than the traffic before the gap.
    bench = LockBench(dut, stimulus, path_config(case, GAP=5, PHASE_GAP=64, STORE=0x314), seed=seed)
    await bench.start()
    watcher = cocotb.start_soon(bench.lock_after(marks["back"], 4 * WARM_TARGET_SYMBOLS))
    await bench.run(len(stimulus.re) + 20000)
    symbols, total = await watcher
    errors = []
    dut._log.info("roll-off %.2f: both locks %s symbols after the return", rolloff, symbols)
    if symbols is None or symbols > WARM_TARGET_SYMBOLS:
        errors.append(f"both locks {symbols} symbols after the return, target {WARM_TARGET_SYMBOLS}")
    errors += burst_errors(stimulus, bench.observed.tokens, marks["back_symbol"], case.esn0_db)
    report(dut, errors)


@cocotb.test()
async def rolloff_005_warm(dut):
    await warm(dut, 0.05, 63)


@cocotb.test()
async def rolloff_010_warm(dut):
    await warm(dut, 0.10, 64)


# 8PSK COLD ACQUISITION AGAINST ES/N0 (make acquisition)
SWEEP_OFFSETS = (-0.125, -0.06, 0.0, 0.07, 0.125)
SWEEP_START_DB = 6.0
SWEEP_LAST_DB = 20.0
RIGHT_LINE_RS = 1 / 64  # a lock on the line Rs/8 away is not an acquisition


@cocotb.test()
async def acquisition_8psk_sweep(dut):
    """8PSK with M_acq = 8, roll-off 0.20, +50 ppm, at the five offsets of the cold-acquisition target:
    Es/N0 from 6 dB up in 1 dB steps until every offset reaches both locks on the right line within
    2,048 symbols. Reports that lowest Es/N0."""
    bench = None
    lowest = None
    table = []
    esn0 = SWEEP_START_DB
    while esn0 <= SWEEP_LAST_DB and lowest is None:
        results = []
        for index, offset in enumerate(SWEEP_OFFSETS):
            case = Case("sweep_8psk", PSK8, offset, 50.0, esn0_db=esn0, m_acq_log2=3, symbols=TARGET_SYMBOLS + 512,
                        seed=200 + index)
            stimulus = stimulus_for(case)
            if bench is None:
                bench = LockBench(dut, stimulus, path_config(case), seed=case.seed)
                await bench.start()
            else:
                bench.set_config(path_config(case))
                await bench.reset(stimulus)
            symbols, total = await bench.lock_after(0, TARGET_SYMBOLS)
            right = total is not None and abs(total / FCW_PER_RS - offset) < RIGHT_LINE_RS
            results.append((offset, symbols, right))
        met = all(symbols is not None and right for _, symbols, right in results)
        text = ", ".join(f"{offset:+.3f} Rs: " + ("none" if s is None else f"{s:.0f}{'' if r else ' wrong line'}")
                         for offset, s, r in results)
        dut._log.info("8PSK, M_acq 8, Es/N0 %.0f dB: %s -> %s", esn0, text, "met" if met else "missed")
        table.append((esn0, met, text))
        if met:
            lowest = esn0
        esn0 += 1.0
    dut._log.info("%s", "lowest Es/N0 at which cold 8PSK acquisition with M_acq = 8 meets 2,048 symbols: "
                  + (f"{lowest:.0f} dB" if lowest is not None else f"none up to {SWEEP_LAST_DB:.0f} dB"))
    assert lowest is not None, f"no Es/N0 up to {SWEEP_LAST_DB} dB meets {TARGET_SYMBOLS} symbols"

