import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from bdm_bench import (CLOCK_NS, Bench, RegisterAccess, build_paths, check_reports, decoder_counter_errors,
                       log_status, log_summary, make_stimulus, register_map)
from bdm_cases import BPSK, CHANNEL, CODE_DEEP, CODE_SHORT, CODE_SINGLE, LOCK_SYMBOLS, PSK8, QPSK, configure, warm_up
from model.bglmodel import channel as chm
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

# REGISTERS (interface specification, Registers)
CTRL = 0x008
COMMAND = 0x00C
SEARCH = 0x018
SEARCH_WINDOW = 0x01C
GAP = 0x044
RETRY = 0x04C
STORE = 0x058
TRIAL_DELAY = 0x050
TRIAL_PERIOD = 0x054
IRQ_STATUS = 0x080
IRQ_ENABLE = 0x084
IRQ_RAW = 0x088
PATH_STATE = 0x100
PATH_SLIPS = 0x12C
PATH_BLOCKAGES = 0x130
PATH_WARM_ACQUISITIONS = 0x138
PHASE_GAP = 0x068
BLOCK_THRESHOLD = 0x010

IRQ_BLOCKAGE = 6
IRQ_SLIP = 7

COMMAND_RESTART = 0x1
COMMAND_CLEAR = 0x2
SLVERR = 2

TICK_CYCLES = 64  # Bench default
BURST_OVERHEAD = tx.UW_LENGTH + tx.HEADER_SYMBOLS

CLEAN = dict(CHANNEL, esn0_db=30.0)

# D = 1, so a burst erased whole (64 of 16) fails and a decoded one shows no erasure
CODE_SOLO = tx.Code(64, 16, 1, 1)
# one 8PSK burst of 1,360 payload symbols, long enough to hold a timing wrap with margin
CODE_WRAP = tx.Code(255, 32, 2, 1)


# STREAM HELPERS
def solo_codes(count):
    """D = 1 codes with a different k each, so that even a failed frame is told apart at the output."""
    return [tx.Code(CODE_SOLO.n + 2 * i, CODE_SOLO.p, 1, 1) for i in range(count)]


def burst_position(schedule, frame_index, b=0):
    return next(i for i, (f, burst) in enumerate(schedule.bursts) if f == frame_index and burst.header.b == b)


def payload_span(schedule, position):
    """First and one-past-last payload symbol of a burst."""
    burst = schedule.bursts[position][1]
    start = schedule.burst_start[position] + BURST_OVERHEAD
    return start, start + tx.payload_symbol_count(len(burst.payload), burst.modulation)


def dry_schedule(specs):
    """Burst positions of a stream; they do not depend on the payload data."""
    return tx.build_schedule(specs, np.random.default_rng(0))


def cut_after_first_header(stimulus, frame_index, extra=96):
    """Drop the samples after the header of a tail frame's first burst, which only gives the verdict."""
    schedule = stimulus.schedule
    symbol = schedule.burst_start[burst_position(schedule, frame_index)] + BURST_OVERHEAD + extra
    stimulus.words = stimulus.words[:int(stimulus.channel.sample_of_symbol(symbol))]


def lenient_frames(schedule, before_symbol, after_frame=None):
    """Frames starting before a symbol, and those after a frame index, need not be delivered."""
    checks = {}
    for index in range(len(schedule.frames)):
        start = schedule.burst_start[burst_position(schedule, index)]
        if start < before_symbol or (after_frame is not None and index > after_frame):
            checks[index] = sb.FrameCheck(strict=False)
    return checks


def expect_lost(schedule, index, bursts, exact=True):
    frame = schedule.frames[index]
    return sb.FrameCheck(True, exact, tx.expected_frame(frame, missing_bursts=bursts))


async def open_bench(dut, rolloff, seed=SEED, data_pause=0.0, report_pause=0.0, setup=None):
    bench = Bench(dut, seed=seed, data_pause=data_pause, report_pause=report_pause, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, rolloff)
    if setup is not None:
        await setup(registers)
    return bench, registers


async def finish_stream(dut, bench, registers, stimulus, checks, last, damaged=(), quiet_cycles=3000):
    """Drain, then the scoreboard, the reports and the decoder counters; returns (scoreboard, codewords, errors)."""
    limit = int(len(stimulus.words) * 1.2) + 20000
    await bench.drain(quiet_cycles, limit)
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(stimulus.schedule, checks)
    scoreboard.compare(codewords, last)
    strict = {i for i in range(len(stimulus.schedule.frames)) if scoreboard.check_for(i).strict}
    errors = list(scoreboard.errors)
    errors += check_reports(bench.reports(), stimulus, strict, damaged, codewords)
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    log_summary(dut, scoreboard, stimulus, bench)
    await log_status(dut, registers)
    return scoreboard, codewords, errors


async def wait_for_sample(bench, sample, limit_cycles, what):
    """Resume within eight cycles of the sample being taken."""
    start = bench.cycle
    while bench.position < sample:
        if bench.cycle - start > limit_cycles:
            raise AssertionError(f"watchdog: {what} not reached in {limit_cycles} cycles")
        await bench.wait_cycles(8)


async def log_states(dut, bench, registers, period=64):
    """Log every change of the acquisition state and lock bits of PATH_STATE."""
    previous = None
    while True:
        value, _ = await registers.read(PATH_STATE)
        if value & 0x7F != previous:
            dut._log.info("sample %d: state %d, timing lock %d, carrier lock %d, frame lock %d", bench.position,
                          value & 7, value >> 4 & 1, value >> 5 & 1, value >> 6 & 1)
            previous = value & 0x7F
        await bench.wait_cycles(period)


def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def expect_register(registers, address, value, what, errors, mask=0xFFFFFFFF):
    read, response = await registers.read(address)
    if response != 0 or read & mask != value:
        errors.append(f"{what}: register {address:#05x} reads {read:#x} resp {response}, expected {value:#x}")
    return read


# CYCLE PROBE
class Probe:
    """irq_o and the AXI4-Lite handshakes cycle by cycle; cycle 0 is the first rising edge after start()."""

    FIELDS = ("irq_o", "s_axil_awvalid", "s_axil_awready", "s_axil_wvalid", "s_axil_wready", "s_axil_bvalid",
              "s_axil_bready", "s_axil_arvalid", "s_axil_arready", "s_axil_rvalid", "s_axil_rready")

    def __init__(self, dut):
        self.dut = dut
        self.rows = []
        self.read_data = {}
        self.task = None

    def start(self):
        self.rows = []
        self.read_data = {}
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        dut = self.dut
        signals = [getattr(dut, name) for name in self.FIELDS]
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            row = {}
            for name, signal in zip(self.FIELDS, signals):
                value = signal.value
                row[name] = int(value) if value.is_resolvable else -1
            if row["s_axil_rvalid"] == 1 and row["s_axil_rready"] == 1:
                self.read_data[len(self.rows)] = int(dut.s_axil_rdata.value)
            self.rows.append(row)

    async def at_cycle(self, cycle):
        """Resume at the falling edge inside the given cycle."""
        await FallingEdge(self.dut.clk_i)
        now = len(self.rows) - 1
        if cycle <= now:
            raise AssertionError(f"probe: cycle {cycle} already passed (now {now})")
        await Timer((cycle - now) * CLOCK_NS, unit="ns")

    def column(self, name):
        return [row[name] for row in self.rows]

    def rises(self, name):
        values = self.column(name)
        return [c for c in range(1, len(values)) if values[c] == 1 and values[c - 1] == 0]

    def falls(self, name):
        values = self.column(name)
        return [c for c in range(1, len(values)) if values[c] == 0 and values[c - 1] == 1]

    def handshakes(self, channel):
        valid, ready = self.column(f"s_axil_{channel}valid"), self.column(f"s_axil_{channel}ready")
        return [c for c in range(len(valid)) if valid[c] == 1 and ready[c] == 1]


def launch_write(bench, address, value, strobe=0xF):
    """Queue one AW and one W beat at once; both are presented from the next cycle."""
    interface = bench.axil.write_if
    aw = interface.aw_channel._transaction_obj()
    aw.awaddr = address
    aw.awprot = 0
    w = interface.w_channel._transaction_obj()
    w.wdata = value
    w.wstrb = strobe
    interface.aw_channel.send_nowait(aw)
    interface.w_channel.send_nowait(w)


def launch_read(bench, address):
    ar = bench.axil.read_if.ar_channel._transaction_obj()
    ar.araddr = address
    ar.arprot = 0
    bench.axil.read_if.ar_channel.send_nowait(ar)


async def collect_responses(bench, writes=0, reads=0):
    for _ in range(writes):
        await bench.axil.write_if.b_channel.recv()
    for _ in range(reads):
        await bench.axil.read_if.r_channel.recv()


# BLOCKAGE EVENTS FOR THE REGISTER RACES
# signal, dead input, signal, dead input: two entries into blockage from a cold search
# The detector takes its first reference from samples 448 to 511 and decides from sample 515, so the
# first gap must start well after both. A gap over the reference window sets the reference to the dead
# level and is never entered.
RACE_SEGMENTS = ((False, 896), (True, 352), (False, 448), (True, 352))
RACE_SAMPLE_START = 48  # cycle after reset at which the samples start


def race_words(seed):
    total = sum(length for _, length in RACE_SEGMENTS)
    rng = np.random.default_rng(seed)
    channel = chm.Channel(rolloff=0.35, esn0_db=20.0, frequency=0.05, level=400.0, seed=seed)
    symbols = tx.k_to_complex(2 * rng.integers(0, 4, total // 4 + 64))
    x = channel.run(symbols, count=total)
    start = 0
    for dead, length in RACE_SEGMENTS:
        if dead:
            x[start:start + length] = 0
        start += length
    re, im, _ = chm.quantize(x)
    return chm.pack_samples(re, im)


class RaceTrials:
    """Reset, then the same samples from the same cycle, so both blockage events fall on fixed cycles.
    The races use the blockage interrupt bit and counter of one path."""

    def __init__(self, dut, bench, registers, words, path=0):
        self.dut = dut
        self.bench = bench
        self.registers = registers
        self.words = words
        self.probe = Probe(dut)
        self.end_cycle = RACE_SAMPLE_START + len(words) + 160
        self.irq_bit = IRQ_BLOCKAGE + 4 * path
        self.counter = PATH_BLOCKAGES + 0x40 * path

    async def run(self, action=None):
        bench = self.bench
        await bench.reset()
        self.probe.start()
        assert await self.registers.write(IRQ_ENABLE, 1 << self.irq_bit) == 0, "IRQ_ENABLE write refused"
        await self.probe.at_cycle(RACE_SAMPLE_START)
        bench.load(self.words)
        task = cocotb.start_soon(action()) if action is not None else None
        await self.probe.at_cycle(self.end_cycle)
        self.probe.stop()
        if task is not None and not task.done():
            task.cancel()
            raise AssertionError("watchdog: a race trial's register accesses did not finish with its samples")
        raw, _ = await self.registers.read(IRQ_RAW)
        blockages, _ = await self.registers.read(self.counter)
        return self.probe, raw >> self.irq_bit & 1, blockages

    async def calibrate(self, clear_after=400):
        """W1C between the two events: gives both set cycles and the write latencies."""
        state = {}

        async def clear_between():
            await RisingEdge(self.dut.irq_o)
            state["launch"] = len(self.probe.rows) + clear_after
            await self.probe.at_cycle(state["launch"])
            launch_write(self.bench, IRQ_STATUS, 1 << self.irq_bit)
            await collect_responses(self.bench, writes=1)

        probe, raw, blockages = await self.run(clear_between)
        rises, falls = probe.rises("irq_o"), probe.falls("irq_o")
        bvalid = probe.rises("s_axil_bvalid")
        if len(rises) != 2 or len(falls) != 1 or len(bvalid) != 2:
            raise AssertionError(f"calibration: irq_o rises {rises}, falls {falls}, B responses {bvalid}; "
                                 "expected two blockage events with a W1C between them")
        # bvalid also rose for the IRQ_ENABLE write during setup
        return dict(set1=rises[0] - 1, set2=rises[1] - 1, fall=falls[0], launch=state["launch"],
                    b=bvalid[1], raw=raw, blockages=blockages)


def expected_irq_after_race(set2, effect, cycles):
    """irq_o per cycle with the bit set before, a hardware set in set2 and a W1C taking effect in effect."""
    status = []
    for c in cycles:
        if effect < set2:
            value = 0 if effect <= c < set2 else 1
        elif effect == set2:
            value = 1
        else:
            value = 1 if c < effect else 0
        status.append(value)
    return status


async def w1c_races(dut, bench, trials, errors, label):
    """W1C of the trials' blockage bit against its hardware set, with reads of the blockage counter
    around the increment. Returns (calibration, set2, B latency, effect lag)."""
    # calibration: status shows event 2 from cycle set2 (irq_o one cycle later); the
    # W1C's effect cycle is taken from irq_o here, and write_effect_cycle checks it
    first = await trials.calibrate()
    dut._log.info("calibration: %s", first)
    if first["blockages"] != 2 or not first["raw"]:
        errors.append(f"{label}calibration: blockage counter {first['blockages']}, IRQ_RAW bit {first['raw']} after "
                      "two blockages")
    set2 = first["set2"]
    b_latency = first["b"] - first["launch"]
    effect_lag = first["fall"] - 1 - first["b"]

    # W1C whose effect lands on the hardware set, and two cycles either side
    read_cycles = {}
    hit_same_cycle = False
    for offset in (-2, -1, 0, 1, 2):
        launch = set2 + offset - effect_lag - b_latency
        read_start = set2 - 14 + (offset + 2)

        async def reads():
            await trials.probe.at_cycle(read_start)
            for _ in range(10):
                launch_read(bench, trials.counter)
                await collect_responses(bench, reads=1)

        async def race():
            reader = cocotb.start_soon(reads())
            await trials.probe.at_cycle(launch)
            launch_write(bench, IRQ_STATUS, 1 << trials.irq_bit)
            await collect_responses(bench, writes=1)
            await reader

        probe, raw, blockages = await trials.run(race)
        bvalid = probe.rises("s_axil_bvalid")
        rises = probe.rises("irq_o")
        if not rises or rises[0] - 1 != first["set1"]:
            errors.append(f"{label}W1C race {offset}: first event in cycle {rises[0] - 1 if rises else None}, "
                          f"calibration {first['set1']}: the trials are not repeatable")
            continue
        effect = bvalid[-1] + effect_lag
        hit_same_cycle |= effect == set2
        window = range(first["set1"] + 8, trials.end_cycle - 8)
        observed = [probe.rows[c]["irq_o"] for c in window]
        # irq_o follows status by one cycle
        expected = expected_irq_after_race(set2, effect, [c - 1 for c in window])
        if observed != expected:
            changes = [c for c, (o, e) in zip(window, zip(observed, expected)) if o != e]
            errors.append(f"{label}W1C race, effect in cycle {effect}, hardware set in {set2}: irq_o differs from the "
                          f"expected in cycles {changes[:6]}")
        expected_bit = 1 if effect <= set2 else 0
        if raw != expected_bit:
            errors.append(f"{label}W1C race, effect in cycle {effect}, hardware set in {set2}: IRQ_RAW bit {raw}, "
                          f"expected {expected_bit}")
        if blockages != 2:
            errors.append(f"{label}W1C race {offset}: blockage counter {blockages} after two blockages")
        ar = [c for c in probe.handshakes("ar")]
        data = [probe.read_data[c] for c in sorted(probe.read_data)]
        # the trailing reads of IRQ_RAW and the counter come after the probe stopped
        for cycle, value in zip(ar, data):
            read_cycles.setdefault(cycle, set()).add(value)
    if not hit_same_cycle:
        errors.append(f"{label}no W1C took effect in the cycle of the hardware set")

    # counter reads around the second increment: old or new only, never back, and kept
    values = [(cycle, read_cycles[cycle]) for cycle in sorted(read_cycles)]
    dut._log.info("%sblockage counter by read cycle: %s", label, [(c, sorted(v)) for c, v in values])
    seen_new = False
    for cycle, value in values:
        if len(value) != 1 or not value <= {1, 2}:
            errors.append(f"{label}counter read accepted in cycle {cycle}: values {sorted(value)} over the trials")
            continue
        if value == {2}:
            seen_new = True
        elif seen_new:
            errors.append(f"{label}counter read accepted in cycle {cycle} returned 1 after an earlier read returned 2")
    if not seen_new or values[0][1] != {1}:
        errors.append(f"{label}the counter reads did not straddle the increment")
    return first, set2, b_latency, effect_lag


@cocotb.test()
async def register_races(dut):
    """W1C against a hardware set, counter reads and clears against an increment, a write and a read
    presented together, and writes to read-only registers."""
    bench, registers = await open_bench(dut, CHANNEL["rolloff"])
    errors = []
    # the W1C and counter read races on every path's blockage bit and counter, the clear race on path 0
    words = race_words(SEED + 20)
    for path in reversed(range(build_paths())):
        trials = RaceTrials(dut, bench, registers, words, path)
        first, set2, b_latency, effect_lag = await w1c_races(dut, bench, trials, errors, f"path {path} ")

    # statistics clear around the increment: 1 while the clear comes first, then 0
    finals = []
    for offset in (-3, -2, -1, 0, 1, 2, 3):
        launch = set2 + offset - effect_lag - b_latency

        async def clear():
            await trials.probe.at_cycle(launch)
            launch_write(bench, COMMAND, COMMAND_CLEAR)
            await collect_responses(bench, writes=1)

        probe, raw, blockages = await trials.run(clear)
        effect = probe.rises("s_axil_bvalid")[-1] + effect_lag
        finals.append((effect - set2, blockages))
    # the clear's own effect cycle is not visible at the ports, so offsets count from the W1C's
    dut._log.info("PATH_BLOCKAGES after a clear written as a W1C taking effect at set2 + offset: %s", finals)
    values = [value for _, value in finals]
    if any(value not in (0, 1) for value in values) or values != sorted(values, reverse=True):
        errors.append(f"statistics clear race: counter after the clear {finals}, expected 1s then 0s")
    if values[0] != 1 or values[-1] != 0:
        errors.append(f"statistics clear race did not straddle the increment: {finals}")

    # a write and a read presented together; the read returns the value before the write
    probe = Probe(dut)
    probe.start()
    saw_new = []
    for offset in (-2, -1, 0, 1, 2, 3, 4):
        old, new = 0x1234_0000 + offset, 0x00AB_CD00 + offset
        assert await registers.write(SEARCH_WINDOW, old) == 0
        base = len(probe.rows) + 4
        write_cycle = base + max(0, -offset)
        read_cycle = write_cycle + offset

        async def launch_both():
            for cycle in sorted({write_cycle, read_cycle}):
                await probe.at_cycle(cycle)
                if cycle == write_cycle:
                    launch_write(bench, SEARCH_WINDOW, new)
                if cycle == read_cycle:
                    launch_read(bench, SEARCH_WINDOW)
            await collect_responses(bench, writes=1, reads=1)

        await launch_both()
        await probe.at_cycle(len(probe.rows) + 2)
        b = [c for c in probe.handshakes("b") if c > write_cycle][0]
        r = [c for c in sorted(probe.read_data) if c > read_cycle][0]
        ar = [c for c in probe.handshakes("ar") if c > read_cycle][0]
        value = probe.read_data[r]
        if offset <= 0 and value != old:
            errors.append(f"read presented {-offset} cycles before a write of the same register returned "
                          f"{value:#x}, expected the old {old:#x}")
        elif ar >= b + 1 and value != new:
            errors.append(f"read accepted in cycle {ar}, after the write took effect in {b + 1}, returned "
                          f"{value:#x}, expected {new:#x}")
        elif value not in (old, new):
            errors.append(f"read beside a write returned {value:#x}, neither {old:#x} nor {new:#x}")
        saw_new.append(value == new)
        await expect_register(registers, SEARCH_WINDOW, new, "after the write", errors)
    probe.stop()
    if saw_new != sorted(saw_new):
        errors.append(f"reads presented -2 to 4 cycles after a write saw the new value as {saw_new}")

    # writes to read-only registers answer SLVERR and change nothing
    for register in register_map():
        if register.access != "RO":
            continue
        before, _ = await registers.read(register.address)
        for value, strobe in ((0xFFFFFFFF, 0xF), (0x5A5A5A5A, 0x3), (0, 0xF)):
            response = await registers.write_strobed(register.address, value, strobe)
            if response != SLVERR:
                errors.append(f"write of {value:#x} strobe {strobe:#x} to read-only {register.name} answered "
                              f"{response}, expected SLVERR")
        after, _ = await registers.read(register.address)
        if register.reset is not None and after != before:
            errors.append(f"read-only {register.name} changed by writes: {before:#x} -> {after:#x}")
    errors += bench.reset_errors
    report(dut, errors)


@cocotb.test()
async def write_effect_cycle(dut):
    """IRQ_ENABLE set and clear and an IRQ_STATUS W1C move irq_o one cycle after bvalid rises: the write
    takes effect at the edge that raises bvalid, and irq_o follows the status one cycle later."""
    bench, registers = await open_bench(dut, CHANNEL["rolloff"])
    errors = []
    bench.load(race_words(SEED + 20))
    probe = Probe(dut)
    probe.start()
    writes = ((IRQ_ENABLE, 1 << IRQ_BLOCKAGE, "IRQ_ENABLE set", "rise"),
              (IRQ_STATUS, 1 << IRQ_BLOCKAGE, "IRQ_STATUS W1C", "fall"),
              (None, None, "second blockage", "rise"),
              (IRQ_ENABLE, 0, "IRQ_ENABLE clear", "fall"))
    for address, value, what, edge in writes:
        if address is None:
            await bench.run_until(lambda: int(dut.irq_o.value) == 1, 4096, what)
            continue
        # the blockage bit must be raised before each write
        for _ in range(64):
            raw, _ = await registers.read(IRQ_RAW)
            if raw >> IRQ_BLOCKAGE & 1:
                break
            await bench.wait_cycles(16)
        else:
            raise AssertionError(f"{what}: no blockage raised in IRQ_RAW")
        launch = len(probe.rows) + 2
        await probe.at_cycle(launch)
        launch_write(bench, address, value)
        await collect_responses(bench, writes=1)
        await probe.at_cycle(len(probe.rows) + 6)
        b = [c for c in probe.rises("s_axil_bvalid") if c > launch][0]
        change = [c for c in (probe.rises if edge == "rise" else probe.falls)("irq_o") if c > launch]
        dut._log.info("%s: bvalid rose in cycle %d, irq_o %s in %s", what, b, edge, change[:1])
        if change[:1] != [b + 1]:
            errors.append(f"{what}: bvalid rose in cycle {b}, irq_o {edge} in {change[:1]}, expected {b + 1}")
    probe.stop()
    errors += bench.reset_errors
    report(dut, errors)


# STROBE SKIP AND INSERT
def wrap_timing(symbol, ppm):
    """Channel timing that puts symbol exactly on a multiple of four samples (the grid phase wraps there)."""
    offset = ppm * 1e-6
    whole = 0
    while whole - (symbol - whole) * offset < 0:
        whole += 1
    return whole - (symbol - whole) * offset


# The interpolator's grid counts matched-filter outputs from reset, and the front end delays a
# symbol peak by 108 samples, a whole number of symbols, so the channel's grid phase is the
# design's. The tracked phase may sit this far from it (tracking lag and noise), so the wrap
# must lie this many samples of phase inside the payload.
WRAP_PHASE_MARGIN = 0.12


async def strobe_wrap(dut, ppm, seed):
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    wrap_frame = len(specs)
    specs += [(CODE_WRAP, [PSK8])]
    tail = [(CODE_SHORT, [QPSK, QPSK])]
    positions = dry_schedule(specs + tail)
    start, end = payload_span(positions, burst_position(positions, wrap_frame))
    wrap_symbol = (start + end) // 2
    channel = dict(CLEAN, clock_ppm=ppm, timing=wrap_timing(wrap_symbol, ppm), frequency=0.07)
    stimulus = make_stimulus(specs, seed, channel, tail_frames=tail)
    cut_after_first_header(stimulus, wrap_frame + 1)

    # the model channel must wrap once, in the right sense, deep inside the payload
    wraps = stimulus.channel.grid_wraps(stimulus.schedule.symbol_count())
    sense = -1 if ppm > 0 else +1
    margin = WRAP_PHASE_MARGIN / (4 * abs(ppm) * 1e-6)
    dut._log.info("grid wraps %s, payload %d..%d, margin %.0f symbols", wraps, start, end, margin)
    assert len(wraps) == 1 and wraps[0][1] == sense, f"stimulus: grid wraps {wraps}"
    assert abs(wraps[0][0] - wrap_symbol) <= 1, f"stimulus: wrap at {wraps[0][0]}, planned {wrap_symbol}"
    assert start + margin < wraps[0][0] < end - margin, "stimulus: the wrap is too near a burst edge"
    assert wraps[0][0] - margin > LOCK_SYMBOLS, "stimulus: the wrap may fall inside the acquisition time"

    checks = lenient_frames(stimulus.schedule, LOCK_SYMBOLS, after_frame=wrap_frame)
    checks[wrap_frame] = sb.FrameCheck(True, True)
    bench, registers = await open_bench(dut, channel["rolloff"], seed=seed)
    bench.load(stimulus.words)
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, wrap_frame,
                                                        quiet_cycles=2000)
    report(dut, errors)


@cocotb.test()
async def strobe_insert_mid_codeword(dut):
    """+50 ppm: the grid phase wraps down through zero in mid-payload of an 8PSK burst; every byte arrives."""
    await strobe_wrap(dut, 50.0, SEED + 21)


@cocotb.test()
async def strobe_skip_mid_codeword(dut):
    """-50 ppm: the grid phase wraps up through four in mid-payload; every byte arrives."""
    await strobe_wrap(dut, -50.0, SEED + 22)


# CYCLE SLIPS
def slip_in_payload(schedule, channel, frame_index, b, fraction, radians=np.pi / 4):
    start, end = payload_span(schedule, burst_position(schedule, frame_index, b))
    symbol = start + int((end - start) * fraction)
    channel.add_slip(channel.sample_of_symbol(symbol), radians)


async def slip_stream(dut, seed, frames, slips, expected_slips):
    """frames: (code, modulations); slips: (frame offset, b, payload fraction); the read side never stalls."""
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += frames
    tail_index = len(specs)

    def inject(schedule, channel):
        for offset, b, fraction in slips:
            slip_in_payload(schedule, channel, first + offset, b, fraction)

    stimulus = make_stimulus(specs, seed, CLEAN, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channel=inject)
    cut_after_first_header(stimulus, tail_index)
    schedule = stimulus.schedule
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=tail_index - 1)
    for offset in range(len(frames)):
        checks[first + offset] = sb.FrameCheck(True, True)
    for offset, b, _ in slips:
        checks[first + offset] = expect_lost(schedule, first + offset, [b])

    async def setup(registers):
        assert await registers.write(IRQ_ENABLE, 1 << IRQ_SLIP) == 0

    bench, registers = await open_bench(dut, CLEAN["rolloff"], seed=seed, setup=setup)
    bench.load(stimulus.words)
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, tail_index - 1,
                                                        quiet_cycles=2000)
    await expect_register(registers, PATH_SLIPS, expected_slips, "PATH_SLIPS", errors)
    await expect_register(registers, IRQ_RAW, 1 << IRQ_SLIP, "IRQ_RAW slip bit", errors, mask=1 << IRQ_SLIP)
    await expect_register(registers, PATH_STATE, 0, "PATH_STATE rotation at the last UW", errors, mask=0x700)
    report(dut, errors)


@cocotb.test()
async def cycle_slips(dut):
    """8PSK slips of pi/4 between unique words, with the read side idle.

    Frame A: a slip in mid-payload of burst 1 is found and counted at the next UW, and burst 1 is
    erased and repaired (ceil(48/4) = 12 <= 16). Frame B: a slip early in the last burst is only
    found at the UW of the next frame, so frame B must wait for that verdict and is repaired the
    same way. Frame C (D = 1): its only burst slips, so it fails with every byte erased (100 > 20).
    Frame D decodes clean, so every rotation was taken back.
    """
    frames = [(CODE_DEEP, [PSK8] * 4), (CODE_DEEP, [PSK8] * 4), (CODE_SINGLE, [PSK8]),
              (CODE_DEEP, [PSK8, QPSK, BPSK, PSK8])]
    await slip_stream(dut, SEED + 23, frames, [(0, 1, 0.5), (1, 3, 0.1), (2, 0, 0.3)], 3)


# REACQUISITION
def decoded_unerased(schedule, index, group):
    """Errors for a delivered frame whose bytes must all have arrived unerased."""
    frame = schedule.frames[index]
    errors = []
    for c, (cw, data) in enumerate(zip(group, frame.data)):
        if cw.failed or cw.erasures or cw.data != data:
            errors.append(f"frame {index} codeword {c}, the first burst after the new UW: {cw.describe()}, "
                          f"data {'right' if cw.data == data else 'wrong'}; expected decoded with no erasure")
    return errors


def check_after(schedule, delivered, first_index, last_index, clean_from, required_from):
    """Frames from first_index on: delivered ones starting at clean_from or later must be unerased,
    and every one starting at required_from or later must be delivered."""
    errors = []
    required = []
    for index in range(first_index, last_index + 1):
        burst_start = schedule.burst_start[burst_position(schedule, index)]
        if burst_start < clean_from:
            continue
        if index in delivered:
            errors += decoded_unerased(schedule, index, delivered[index])
        if burst_start >= required_from:
            required.append(index)
            if index not in delivered:
                errors.append(f"frame {index}, starting at symbol {burst_start}, was not delivered")
    if not required:
        errors.append(f"stimulus: no frame starts after symbol {required_from:.0f}")
    return errors


def lock_time(polls):
    """Cycles from the return to both locks, counted once the restart has cleared them."""
    both = [value >> 4 & 1 and value >> 5 & 1 for _, value in polls]
    cleared = next((i for i, locked in enumerate(both) if not locked), None)
    if cleared is None:
        return None
    return next((polls[i][0] for i in range(cleared, len(polls)) if both[i]), None)


async def reacquire_after_restart(dut, seed):
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    # QPSK bursts of 416 to 480 symbols; cold acquisition takes at most 2,048 symbols
    specs += [(code, [QPSK]) for code in solo_codes(1 + 8)]
    tail_index = len(specs)
    aborted = first
    stimulus = make_stimulus(specs, seed, CLEAN, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    cut_after_first_header(stimulus, tail_index)
    schedule = stimulus.schedule
    start, end = payload_span(schedule, burst_position(schedule, aborted))
    restart_symbol = (start + end) // 2
    restart_sample = int(stimulus.channel.sample_of_symbol(restart_symbol))

    bench, registers = await open_bench(dut, CLEAN["rolloff"], seed=seed)
    bench.load(stimulus.words)
    await wait_for_sample(bench, restart_sample, 2 * restart_sample, "restart point")
    slips_before, _ = await registers.read(PATH_SLIPS)
    assert await registers.write(COMMAND, COMMAND_RESTART) == 0, "COMMAND write refused"
    dut._log.info("restart at sample %d, symbol %d (frame %d)", bench.position, restart_symbol, aborted)

    # the carrier is re-seeded when the new cold search finds its line and leaves ACQ_COLD
    reseed = {}

    async def watch_search():
        seen_cold = False
        while "sample" not in reseed:
            value, _ = await registers.read(PATH_STATE)
            if value & 7 == 1:
                seen_cold = True
            elif seen_cold:
                reseed["sample"] = bench.position
            await bench.wait_cycles(16)

    watcher = cocotb.start_soon(watch_search())

    # the cut burst is erased whole; the frames that start after the re-seed must be unerased, and
    # with time for the carrier seed and lock (two 32-symbol blocks and a 32-symbol window) arrive
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=tail_index - 1)
    checks[aborted] = expect_lost(schedule, aborted, [0])
    for index in range(aborted + 1, tail_index):
        checks[index] = sb.FrameCheck(strict=False)
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, tail_index - 1,
                                                        damaged=[(aborted, 0)], quiet_cycles=2000)
    watcher.cancel()
    if "sample" not in reseed:
        report(dut, errors + ["the cold search after the restart never left ACQ_COLD"])
    reseed_symbol = float(stimulus.channel.symbol_time(reseed["sample"]))
    dut._log.info("cold search left at sample %d, symbol %.0f, %.0f symbols after the restart",
                  reseed["sample"], reseed_symbol, reseed_symbol - restart_symbol)
    delivered = dict(scoreboard.matched)
    errors += check_after(schedule, delivered, aborted + 1, tail_index - 1, reseed_symbol, reseed_symbol + 128)
    # the channel has no slip; the rotation found at the first UW after a re-seed resolves the ambiguity
    slips_after, _ = await registers.read(PATH_SLIPS)
    if slips_after != slips_before:
        errors.append(f"PATH_SLIPS went from {slips_before} to {slips_after} across the restart, no slip was sent")
    dut._log.info("frames delivered after the restart: %s", sorted(i for i in delivered if i > aborted))
    report(dut, errors)


@cocotb.test()
async def first_burst_after_restart(dut):
    """COMMAND[0] in mid-payload: the cut burst is erased whole, and every burst that starts after the
    new cold search re-seeds the carrier is decoded with no erasure (D = 1, so an erased burst fails)."""
    await reacquire_after_restart(dut, SEED + 25)


async def warm_return(dut, seed, modulations, gap_symbols, hunt_order, lock_symbols=256, channel=CLEAN,
                      codes=None, timing_step=None, phase_gap=None, noise_gap=None):
    """A dead input that ends in mid-payload, long enough for a warm search (GAP of 2 ticks).

    Every frame starting after the return that is delivered must be unerased, and every frame
    starting lock_symbols after the return must be delivered. timing_step moves the channel's
    timing phase at the return, and phase_gap is written to PHASE_GAP. noise_gap is the
    BLOCK_THRESHOLD of a gap that takes 30 dB off the signal and leaves the noise, instead of a
    dead input. Returns (errors, lock cycles).
    """
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    before = 3
    codes = codes or solo_codes(before + 8)
    specs += [(code, [int(rng.choice((BPSK, QPSK)))]) for code in codes[:before]]
    specs += [(code, [int(rng.choice(modulations))]) for code in codes[before:]]
    tail_index = len(specs)
    returned = first + before + 1
    state = {}

    def block(schedule, channel):
        start, end = payload_span(schedule, burst_position(schedule, returned))
        state["return_symbol"] = (start + end) // 2
        first_sample = int(channel.sample_of_symbol(state["return_symbol"] - gap_symbols))
        state["return_sample"] = int(channel.sample_of_symbol(state["return_symbol"]))
        if noise_gap is None:
            channel.add_blockage(first_sample, state["return_sample"] - first_sample, zero_noise=True)
        else:
            channel.add_blockage(first_sample, state["return_sample"] - first_sample, attenuation_db=30.0)
        if timing_step is not None:
            channel.add_timing_step(state["return_sample"], timing_step)

    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channel=block)
    cut_after_first_header(stimulus, tail_index)
    schedule = stimulus.schedule
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=tail_index - 1)
    for index in range(first + before, tail_index):
        checks[index] = sb.FrameCheck(strict=False)

    async def setup(registers):
        assert await registers.write(GAP, 2) == 0
        assert await registers.write(CTRL, 1 | (2 << 8) | (hunt_order << 12)) == 0
        # The store writes an entry one update interval after the first accepted UW, and the reset
        # interval of 1,024 ticks is longer than this bench's traffic before the gap, so U is 4 here.
        assert await registers.write(STORE, 0x314) == 0
        if phase_gap is not None:
            assert await registers.write(PHASE_GAP, phase_gap) == 0
        if noise_gap is not None:
            assert await registers.write(BLOCK_THRESHOLD, noise_gap) == 0

    bench, registers = await open_bench(dut, channel["rolloff"], seed=seed, setup=setup)
    bench.load(stimulus.words)
    # one 64-symbol search frame for the warm search, written once the cold search is over
    await wait_for_sample(bench, state["return_sample"] - 4 * gap_symbols - 2048, len(stimulus.words) * 2,
                          "before the blockage")
    assert await registers.write(SEARCH, 0x0200_0001) == 0
    polls = []

    async def watch_locks():
        await wait_for_sample(bench, state["return_sample"], 1 << 20, "return")
        start = bench.cycle
        while bench.cycle - start < 4096:
            value, _ = await registers.read(PATH_STATE)
            polls.append((bench.cycle - start, value))
            await bench.wait_cycles(16)

    watcher = cocotb.start_soon(watch_locks())
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, tail_index - 1,
                                                        damaged=[(returned - 1, 0), (returned, 0)],
                                                        quiet_cycles=2000)
    await watcher
    errors += check_after(schedule, dict(scoreboard.matched), returned, tail_index - 1, state["return_symbol"],
                          state["return_symbol"] + lock_symbols + 32)
    dut._log.info("frames delivered after the blockage: %s",
                  sorted(i for i, _ in scoreboard.matched if i >= returned - 1))
    changes = [(cycle, value & 0x7F) for i, (cycle, value) in enumerate(polls)
               if i == 0 or value & 0x7F != polls[i - 1][1] & 0x7F]
    dut._log.info("PATH_STATE[6:0] after the return (cycle, value): %s", [(c, hex(v)) for c, v in changes])
    cycles = lock_time(polls)
    dut._log.info("both locks %s cycles after the return", cycles)
    warm, _ = await registers.read(PATH_WARM_ACQUISITIONS)
    if warm == 0:
        errors.append("the return after the blockage was not a warm acquisition")
    return errors, cycles


@cocotb.test()
async def first_burst_after_blockage(dut):
    """A 200-symbol dead input ending in mid-payload forces a warm search: every burst after the new UW
    is decoded with no erasure (D = 1, so an erased burst fails)."""
    errors, _ = await warm_return(dut, SEED + 26, (BPSK, QPSK), 200, 2)
    report(dut, errors)


@cocotb.test()
async def warm_return_into_8psk(dut):
    """The blockage ends in 8PSK traffic with M_acq = 4: timing and carrier lock within 256 symbols of the
    return, and the bursts after the next UW decode (requirements, reacquisition target)."""
    errors, cycles = await warm_return(dut, SEED + 27, (PSK8,), 200, 2)
    if cycles is None or cycles > 256 * 4:
        errors.append(f"both locks {cycles} cycles after the return, limit 1024 (256 symbols at one sample "
                      "per cycle)")
    report(dut, errors)


# BLOCK_THRESHOLD for a gap that leaves the noise at Es/N0 14 dB, entry 0.322 and exit 0.661 of the
# unblocked energy
NOISE_GAP_14DB = 0xA92A_5254


@cocotb.test()
async def warm_return_timing_step_8psk(dut):
    """8PSK at 14 dB, a gap past PHASE_GAP that leaves the noise and ends in mid-payload, and the
    timing phase moved by 0.807 symbol at the return: with the carrier held for the seed wait, both
    locks come within 256 symbols and every burst after the next UW decodes with no erasure."""
    codes = [tx.Code(200 + 2 * i, 32, 1, 1) for i in range(3 + 6)]
    errors, cycles = await warm_return(dut, SEED + 29, (PSK8,), 200, 2, channel=dict(CHANNEL, esn0_db=14.0),
                                       codes=codes, timing_step=0.807, phase_gap=4,
                                       noise_gap=NOISE_GAP_14DB)
    if cycles is None or cycles > 256 * 4:
        errors.append(f"both locks {cycles} cycles after the return, limit 1024 (256 symbols at one sample "
                      "per cycle)")
    report(dut, errors)


# BLOCKAGE DETECTOR AFTER A WEAKER RETURN
@cocotb.test()
async def weaker_return_after_blockage(dut):
    """Lock at 16 dB, a dead input, then the signal 9 dB weaker (7 dB): the detector reference is frozen
    above it, so only acquisition trials (TRIAL_DELAY, TRIAL_PERIOD) bring the frames back. The
    frames are BPSK, whose byte error rate at 7 dB (about 0.6 %) stays well inside p = 16."""
    seed = SEED + 28
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(code, [BPSK]) for code in solo_codes(12)]
    tail_index = len(specs)
    dead_symbols = 256
    trial_delay_ticks = 32
    state = {}

    def tunnel(schedule, channel):
        start, _ = payload_span(schedule, burst_position(schedule, first + 2))
        first_sample = int(channel.sample_of_symbol(start + 40))
        channel.add_blockage(first_sample, dead_symbols * 4, zero_noise=True)
        back = first_sample + dead_symbols * 4
        channel.add_blockage(back, 1 << 24, attenuation_db=9.0)
        state["return_symbol"] = start + 40 + dead_symbols

    channel = dict(CHANNEL, esn0_db=16.0)
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channel=tunnel)
    cut_after_first_header(stimulus, tail_index)
    schedule = stimulus.schedule
    longest = BURST_OVERHEAD + 8 * max(code.n for code, _ in specs[first:])
    allowance = trial_delay_ticks * TICK_CYCLES // 4 + 2048 + 2 * longest
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=tail_index - 1)
    for index in range(first + 2, tail_index):
        if schedule.burst_start[burst_position(schedule, index)] < state["return_symbol"] + allowance:
            checks[index] = sb.FrameCheck(strict=False)
    strict = [i for i in range(first + 2, tail_index) if i not in checks]
    assert len(strict) >= 2, "stimulus: too few frames after the trial allowance"

    async def setup(registers):
        assert await registers.write(TRIAL_DELAY, trial_delay_ticks) == 0
        assert await registers.write(TRIAL_PERIOD, 4096 * 4 // TICK_CYCLES) == 0

    bench, registers = await open_bench(dut, channel["rolloff"], seed=seed, setup=setup)
    bench.load(stimulus.words)
    dut._log.info("dead input to symbol %d, then 9 dB weaker", state["return_symbol"])
    states = cocotb.start_soon(log_states(dut, bench, registers, period=256))
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, tail_index - 1,
                                                        damaged=[(first + 2, 0)], quiet_cycles=2000)
    states.cancel()
    report(dut, errors)


# EIGHTH-POWER ACQUISITION
@cocotb.test()
async def m_acq_8_two_lines(dut):
    """M_acq = 8 on 8PSK at +0.124 Rs: the window holds two lines Rs/8 apart, and either choice must end
    in frame lock, a wrong one through the retry (RETRY). The model search picks the wrong line near
    the centre at this offset. Three cold acquisitions (reset and two COMMAND[0] restarts), each
    followed by frames that must decode."""
    seed = SEED + 29
    retry_ticks = 48  # about two bursts of 331 symbols
    retry_symbols = retry_ticks * TICK_CYCLES // 4
    burst_symbols = BURST_OVERHEAD + tx.payload_symbol_count(CODE_SOLO.payload_bytes, PSK8)
    # cold acquisition, one retry after carrier lock, and the search for the next UW
    allowance = 2048 + 2 * retry_symbols + 2 * burst_symbols
    period = allowance + 3 * burst_symbols
    specs = [(CODE_SOLO, [PSK8]) for _ in range(3 * period // burst_symbols + 2)]
    tail_index = len(specs)
    channel = dict(CHANNEL, esn0_db=14.0, frequency=0.12, rolloff=0.35)
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    cut_after_first_header(stimulus, tail_index)
    schedule = stimulus.schedule
    restarts = [period, 2 * period]
    checks = lenient_frames(schedule, allowance, after_frame=tail_index - 1)
    for index in range(tail_index):
        start = schedule.burst_start[burst_position(schedule, index)]
        end = start + burst_symbols
        if any(end > restart and start < restart + allowance for restart in restarts):
            checks[index] = sb.FrameCheck(strict=False)
    strict = [i for i in range(tail_index) if i not in checks]
    assert len(strict) >= 6, f"stimulus: frames {strict} after the allowances"

    async def setup(registers):
        assert await registers.write(CTRL, 1 | (3 << 8) | (3 << 12)) == 0
        assert await registers.write(RETRY, retry_ticks) == 0

    bench, registers = await open_bench(dut, channel["rolloff"], seed=seed, setup=setup)
    bench.load(stimulus.words)
    states = cocotb.start_soon(log_states(dut, bench, registers))
    for restart in restarts:
        sample = int(stimulus.channel.sample_of_symbol(restart))
        await wait_for_sample(bench, sample, 2 * len(stimulus.words), "restart point")
        assert await registers.write(COMMAND, COMMAND_RESTART) == 0
        dut._log.info("restart at symbol %d", restart)
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, tail_index - 1,
                                                        quiet_cycles=2000)
    states.cancel()
    report(dut, errors)
