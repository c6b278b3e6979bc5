"""bgl_acq_line_check against the block reference in line_check_model.py."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

import line_check_model as model
from acq_bench import start
from line_check_model import BLOCK_SAMPLES, SKIP_SAMPLES, Step

INPUTS = ("sample_valid_i", "sample_i", "run_i", "search_i", "clear_i", "m_log2_i", "carrier_integrator_i")

LEVEL = 4000.0  # RMS of the matched-filter output
# The CORDIC works on sums rounded to 17 bits after a common shift and turns
# through 16 table angles, which leaves well under one phase unit of error.
THETA_TOLERANCE = 1.0  # phase units, 2*pi = 2**16
# the verdict of a block is taken this many cycles after its last counted sample
VERDICT_LATENCY = (22, 55)
ANGLE_TURN = 1 << 20  # z_q, 2*pi = 2**20
BLOCKED_BIT = 32


def pack_sample(re, im, blocked=False):
    """sample_t: blocked [32], im [31:16], re [15:0]."""
    return (int(blocked) << BLOCKED_BIT) | ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def stream(re, im, run=True, search=False):
    return [Step(True, int(r), int(i), False, run, search=search) for r, i in zip(re, im)]


class Bench:
    """Drives one Step per cycle and records every verdict and search reading the unit takes."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.verdicts = []  # (cycle, theta in phase units, off, valid)
        self.readings = []  # (cycle, quarter angle, valid, recent, early) of each search quarter
        self.seen = False  # a valid sample without the blocked tag since reset

    async def start(self):
        await start(self.dut, 50_000_000, INPUTS)
        self.dut.run_i.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.verdict_strobe.value):
                cycle = self.cycle
                theta = (int(dut.z_q.value) % ANGLE_TURN) / 16.0
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                self.verdicts.append((cycle, theta, int(dut.off_o.value), int(dut.verdict_valid_o.value)))
            elif int(dut.search_strobe.value):
                cycle = self.cycle
                angle = int(dut.z_q.value) % ANGLE_TURN
                for _ in range(2):
                    await RisingEdge(dut.clk_i)
                await ReadOnly()
                self.readings.append((cycle, angle, int(dut.search_valid_o.value),
                                      int(dut.search_recent_o.value), int(dut.search_early_o.value)))

    async def drive(self, steps, integrator=None, m_log2=None):
        """Drive one step per cycle and return the cycle of the first; None keeps an input as it is."""
        dut = self.dut
        if integrator is not None:
            dut.carrier_integrator_i.value = integrator & 0xFFFFFFFF
        if m_log2 is not None:
            dut.m_log2_i.value = m_log2
        first = self.cycle
        run = None
        search = None
        clear = None
        for step in steps:
            dut.sample_valid_i.value = int(step.valid)
            if step.valid:
                dut.sample_i.value = pack_sample(step.re, step.im, step.blocked)
                self.seen = self.seen or not step.blocked
            if step.run != run:
                run = step.run
                dut.run_i.value = int(run)
            if step.search != search:
                search = step.search
                dut.search_i.value = int(search)
            if step.clear != clear:
                clear = step.clear
                dut.clear_i.value = int(clear)
            await RisingEdge(dut.clk_i)
            self.cycle += 1
        dut.sample_valid_i.value = 0
        dut.clear_i.value = 0
        dut.search_i.value = 0
        return first

    async def idle(self, cycles):
        await self.drive([Step(False)] * cycles)


def expected_blocks(steps, first_cycle, seen=True):
    return [model.Block(block.cycle + first_cycle, block.sum, block.theta) for block in model.blocks(steps, seen)]


def check_blocks(bench, blocks, integrator, m_log2, verdicts=None, theta_log=None):
    """Each block has exactly one verdict at the right time, with theta and the verdict of the reference."""
    verdicts = bench.verdicts if verdicts is None else verdicts
    assert len(verdicts) == len(blocks), f"{len(verdicts)} verdicts for {len(blocks)} blocks"
    errors = []
    for block, (cycle, theta, off, valid) in zip(blocks, verdicts):
        delay = cycle - block.cycle
        assert VERDICT_LATENCY[0] <= delay <= VERDICT_LATENCY[1], f"verdict {delay} cycles after its block"
        assert valid == 1
        error = model.wrap_phase(theta - block.theta)
        errors.append(abs(error))
        assert abs(error) <= THETA_TOLERANCE, f"theta {theta:.2f} against {block.theta:.2f}"
        distance = abs(model.distance(block.theta, integrator))
        # a reference verdict within the tolerance of the threshold may go either way
        if abs(distance - model.threshold(m_log2)) > THETA_TOLERANCE:
            assert off == model.verdict(block.theta, integrator, m_log2), (
                f"off {off} at theta {block.theta:.1f}, integrator {integrator}, M {1 << m_log2}")
        if theta_log is not None:
            theta_log.append(block.theta)
    return max(errors) if errors else 0.0


async def run_case(bench, steps, integrator, m_log2):
    bench.verdicts.clear()
    seen = bench.seen
    first = await bench.drive(steps, integrator, m_log2)
    await bench.idle(VERDICT_LATENCY[1] + 2)
    blocks = expected_blocks(steps, first, seen)
    return blocks, check_blocks(bench, blocks, integrator, m_log2)


def signal_steps(rng, blocks, bits, esn0_db, offset_rs, rolloff=0.20, level=LEVEL):
    symbols = (blocks * BLOCK_SAMPLES + SKIP_SAMPLES) // 4 + 2
    re, im = model.mf_samples(rng, symbols, bits, esn0_db, offset_rs, rolloff, level)
    return stream(re, im)


def clear_step():
    return Step(False, clear=True)


@cocotb.test()
async def line_check_carrier(dut):
    """On the carrier with small residuals and matching integrators: theta and verdict as the reference."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(3)
    worst = 0.0
    for bits, offset_rs, m_log2, rolloff in ((2, 0.0, 2, 0.20), (1, 0.004, 2, 0.35), (3, -0.01, 3, 0.05),
                                            (2, 0.03, 1, 0.10)):
        integrator = model.fcw_of(offset_rs)
        steps = [clear_step()] + signal_steps(rng, 2, bits, 22.0, offset_rs, rolloff)
        blocks, error = await run_case(bench, steps, integrator, m_log2)
        worst = max(worst, error)
        assert len(blocks) == 2
        assert not any(off for _, _, off, _ in bench.verdicts), f"off on the carrier at {offset_rs} Rs"
    dut._log.info(f"largest theta error {worst:.3f} phase units")


@cocotb.test()
async def line_check_alias(dut):
    """Aliases k Rs/M off with the integrator near zero are off; the sign of k does not matter."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(5)
    for bits, k, m_log2 in ((3, 1, 3), (3, -1, 3), (2, 1, 2), (1, -1, 1)):
        offset_rs = k / (1 << m_log2)
        integrator = int(rng.integers(-20_000, 20_000))
        steps = [clear_step()] + signal_steps(rng, 2, bits, 22.0, offset_rs)
        await run_case(bench, steps, integrator, m_log2)
        assert all(off for _, _, off, _ in bench.verdicts), f"alias at {offset_rs} Rs not off"


@cocotb.test()
async def line_check_threshold(dut):
    """Tones just inside and just outside Rs/(2M) from the integrator, for every M and both signs."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(7)
    for m_log2 in (0, 1, 2, 3):
        for sign in (1, -1):
            for margin in (-6, 6):
                integrator = int(rng.integers(-(1 << 26), 1 << 26))
                angle = integrator / model.FCW_PER_PHASE + sign * (model.threshold(m_log2) + margin)
                re, im = model.tone(SKIP_SAMPLES + BLOCK_SAMPLES, angle, 20_000)
                await run_case(bench, [clear_step()] + stream(re, im), integrator, m_log2)
                assert bench.verdicts[0][2] == (margin > 0)


@cocotb.test()
async def line_check_levels(dut):
    """Normalization over the whole range: full-scale tones, a weak signal and an all-zero block."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(9)
    # angles past a quarter turn take the CORDIC's half-turn start
    for level, angle in ((32_000, 3000.0), (32_767 * 1.41, -1200.0), (3, 700.0), (40, -15_000.0),
                         (20_000, 25_000.0), (20_000, -30_000.0), (5_000, 32_760.0)):
        re, im = model.tone(SKIP_SAMPLES + BLOCK_SAMPLES, angle, level)
        re = np.clip(re, -32768, 32767)
        im = np.clip(im, -32768, 32767)
        await run_case(bench, [clear_step()] + stream(re, im), 0, 2)
    # a constant at the negative rail limit, the largest products
    re = np.full(SKIP_SAMPLES + BLOCK_SAMPLES, -32768)
    await run_case(bench, [clear_step()] + stream(re, re), 0, 3)
    # an all-zero block reads 0, so it is off only against an integrator away from 0
    zeros = np.zeros(SKIP_SAMPLES + BLOCK_SAMPLES, int)
    await run_case(bench, [clear_step()] + stream(zeros, zeros), model.fcw_of(0.1), 3)
    assert bench.verdicts[0][1] == 0.0 and bench.verdicts[0][2] == 1
    await run_case(bench, [clear_step()] + signal_steps(rng, 1, 2, 22.0, 0.02, level=30.0), model.fcw_of(0.02), 2)


@cocotb.test()
async def line_check_gaps(dut):
    """Blocked stretches, run gaps and thinned sample valids inside blocks; blocked samples carry garbage."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(11)
    offset_rs = 0.125
    steps = [clear_step()] + signal_steps(rng, 4, 3, 22.0, offset_rs)
    # blocked stretches of 1 to 300 samples with full-scale noise in them
    for _ in range(12):
        first = int(rng.integers(1, len(steps) - 400))
        for index in range(first, first + int(rng.integers(1, 300))):
            step = steps[index]
            if step.valid:
                step.blocked = True
                step.re, step.im = (int(v) for v in rng.integers(-32768, 32768, 2))
    # run gaps, one inside the skip and one across a block boundary
    for first, length in ((50, 30), (700, 40), (BLOCK_SAMPLES + SKIP_SAMPLES - 20, 60), (9000, 1)):
        for step in steps[first:first + length]:
            step.run = False
    # idle cycles between samples, as at a lower symbol rate
    thinned = []
    for step in steps:
        thinned.append(step)
        if rng.random() < 0.3:
            thinned.extend([Step(False, run=step.run)] * int(rng.integers(1, 4)))
    blocks, _ = await run_case(bench, thinned, 0, 3)
    assert len(blocks) == 3
    assert all(off for _, _, off, _ in bench.verdicts)


@cocotb.test()
async def line_check_clear(dut):
    """A clear mid-block drops the partial block, and one during a verdict drops that verdict."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(13)
    steps = signal_steps(rng, 3, 2, 22.0, 0.25)
    # a clear 1,000 samples into the second block, so the count and skip start again
    second = SKIP_SAMPLES + BLOCK_SAMPLES + 1000
    steps = [clear_step()] + steps[:second] + [clear_step()] + steps[second:]
    blocks, _ = await run_case(bench, steps, 0, 2)
    assert len(blocks) == 2
    assert all(off for _, _, off, _ in bench.verdicts)
    assert int(dut.verdict_valid_o.value) == 1

    # a clear 20 cycles after a block end, while its verdict is computed
    bench.verdicts.clear()
    steps = [clear_step()] + signal_steps(rng, 1, 2, 22.0, 0.25)
    steps = steps[:1 + SKIP_SAMPLES + BLOCK_SAMPLES] + [Step(False)] * 20 + [clear_step()]
    await bench.drive(steps, 0, 2)
    await bench.idle(100)
    assert not bench.verdicts, "a verdict survived the clear"
    assert int(dut.verdict_valid_o.value) == 0 and int(dut.off_o.value) == 0

    # a clear in the cycle of a block's last sample drops that sample and the block
    steps = [clear_step()] + signal_steps(rng, 1, 2, 22.0, 0.25)
    last = steps[SKIP_SAMPLES + BLOCK_SAMPLES]
    steps[SKIP_SAMPLES + BLOCK_SAMPLES] = Step(last.valid, last.re, last.im, clear=True)
    await bench.drive(steps, 0, 2)
    await bench.idle(100)
    assert not bench.verdicts, "a block completed on a cleared sample"


def check_readings(bench, quarters, readings_seen=None):
    """Each search quarter read once, at the right time, with theta of the reference, and the outputs
    after it as the reference takes them from the quarter angles."""
    seen = bench.readings if readings_seen is None else readings_seen
    assert len(seen) == len(quarters), f"{len(seen)} search readings for {len(quarters)} quarters"
    outputs = model.search_outputs([angle for _, angle, _, _, _ in seen])
    for quarter, (cycle, angle, valid, recent, early), expected in zip(quarters, seen, outputs):
        delay = cycle - quarter.cycle
        assert VERDICT_LATENCY[0] <= delay <= VERDICT_LATENCY[1], f"reading {delay} cycles after its quarter"
        error = model.wrap_phase(angle / 16.0 - quarter.theta)
        assert abs(error) <= THETA_TOLERANCE, f"quarter {angle / 16.0:.2f} against {quarter.theta:.2f}"
        assert valid == expected[0]
        if valid:
            assert (recent, early) == expected[1:], f"halves {recent}, {early} against {expected[1:]}"


def search_steps(rng, quarters, bits, esn0_db, offset_rs, rolloff=0.20):
    steps = [clear_step()] + signal_steps(rng, 1 + quarters // 8, bits, esn0_db, offset_rs, rolloff)
    steps = steps[:1 + SKIP_SAMPLES + quarters * model.QUARTER_SAMPLES]
    for step in steps:
        step.search = True
    return steps


async def search_case(bench, steps):
    bench.verdicts.clear()
    bench.readings.clear()
    seen = bench.seen
    first = await bench.drive(steps)
    await bench.idle(VERDICT_LATENCY[1] + 3)
    quarters = [model.Block(q.cycle + first, q.sum, q.theta, True, q.samples)
                for q in model.search_quarters(steps, seen)]
    check_readings(bench, quarters)
    return quarters


def half_rs(angle):
    """A search angle (2*pi = 2**20) as an offset in Rs."""
    return model.signed_angle(angle) / model.ANGLE_TURN * 8.0


@cocotb.test()
async def line_check_search(dut):
    """A cold search is read every 512 samples for as long as it runs, with no verdict; both halves
    tell the carrier's offset from an alias Rs/M away, and they follow the end of a long search."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(17)
    for bits, offset_rs, m_log2 in ((3, 0.075, 3), (3, -0.05, 3), (2, 0.11, 2), (1, -0.02, 1)):
        steps = search_steps(rng, 12, bits, 14.0, offset_rs)
        quarters = await search_case(bench, steps)
        assert len(quarters) == 12
        assert not bench.verdicts and int(dut.verdict_valid_o.value) == 0
        assert int(dut.search_valid_o.value) == 1
        found = model.fcw_of(offset_rs)
        alias = found - (1 if offset_rs >= 0 else -1) * model.fcw_of(1.0 / (1 << m_log2))
        for half in (int(dut.search_recent_o.value), int(dut.search_early_o.value)):
            theta = model.signed_angle(half) / 16.0
            assert not model.verdict(theta, found, m_log2)
            assert model.verdict(theta, alias, m_log2)

    # the carrier moves 0.1 Rs after eight quarters: the early half straddles it, the recent one
    # reads only the new offset
    steps = search_steps(rng, 8, 3, 22.0, -0.04)
    steps += search_steps(rng, 8, 3, 22.0, 0.06)[1:]
    steps = steps[:1 + SKIP_SAMPLES + 14 * model.QUARTER_SAMPLES]
    await search_case(bench, steps)
    recent = half_rs(int(dut.search_recent_o.value))
    early = half_rs(int(dut.search_early_o.value))
    assert abs(recent - 0.06) < 0.02 and abs(early - 0.06) > 0.03, f"halves {recent:.4f}, {early:.4f}"

    # a clear drops the reading, and blocks after it outside a search get verdicts again
    steps = [clear_step()] + signal_steps(rng, 1, 2, 22.0, 0.0)
    bench.readings.clear()
    await run_case(bench, steps, 0, 2)
    assert int(dut.search_valid_o.value) == 0 and not bench.readings
    assert len(bench.verdicts) == 1 and bench.verdicts[0][2] == 0


@cocotb.test()
async def line_check_search_short(dut):
    """A search of fewer than five quarters leaves no reading; blocked samples and run gaps inside a
    search are not counted, and a clear during a reading drops it."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(19)
    steps = search_steps(rng, 5, 3, 14.0, 0.06)[:-1]
    await search_case(bench, steps)
    assert len(bench.readings) == 4 and int(dut.search_valid_o.value) == 0

    # blocked stretches and run gaps move the marks, thinned valids do not
    steps = search_steps(rng, 16, 3, 14.0, -0.09)
    for first, length in ((300, 200), (2000, 150)):
        for step in steps[first:first + length]:
            step.blocked = True
    for first, length in ((60, 20), (3500, 90)):
        for step in steps[first:first + length]:
            step.run = False
    thinned = []
    for step in steps:
        thinned.append(step)
        if rng.random() < 0.2:
            thinned.extend([Step(False, run=step.run, search=True)] * int(rng.integers(1, 3)))
    quarters = await search_case(bench, thinned)
    assert len(quarters) == 15

    # a clear 10 cycles after a mark drops the reading being computed and the ones before it
    steps = search_steps(rng, 6, 3, 14.0, 0.02)
    bench.readings.clear()
    await bench.drive(steps + [Step(False, search=True)] * 10 + [clear_step()])
    await bench.idle(100)
    assert len(bench.readings) == 5, "only the first five quarters are read before the clear"
    assert int(dut.search_valid_o.value) == 0


@cocotb.test()
async def line_check_search_startup(dut):
    """Samples tagged blocked from reset until the first clear one count, as ingest's start-up tag
    carries the signal; a blocked sample after that does not."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(23)
    steps = search_steps(rng, 6, 3, 14.0, 0.08)
    for step in steps[1:516]:
        step.blocked = True
    for step in steps[1500:1600]:
        step.blocked = True
    quarters = await search_case(bench, steps)
    assert len(quarters) == 5
    assert int(dut.search_valid_o.value) == 1


async def rate_case(dut, bits, esn0_db, offset_rs, integrator, m_log2, blocks, seed, rolloff=0.20):
    """Verdict rate over blocks back to back, each block's theta checked against the reference."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed)
    steps = [clear_step()] + signal_steps(rng, blocks, bits, esn0_db, offset_rs, rolloff)
    thetas = []
    bench.verdicts.clear()
    first = await bench.drive(steps, integrator, m_log2)
    await bench.idle(VERDICT_LATENCY[1] + 2)
    reference = expected_blocks(steps, first)
    error = check_blocks(bench, reference, integrator, m_log2, theta_log=thetas)
    offs = sum(off for _, _, off, _ in bench.verdicts)
    degrees = np.array(thetas) * 360.0 / model.PHASE_TURN
    dut._log.info(f"RATE {1 << bits}PSK {esn0_db} dB offset {offset_rs} Rs M {1 << m_log2}: off in {offs} of "
                  f"{len(reference)} blocks, theta mean {degrees.mean():.2f} deg, std {degrees.std():.2f} deg, "
                  f"largest theta error {error:.3f} units")
    return offs, len(reference)


def rate_blocks():
    return int(os.environ.get("LINE_CHECK_BLOCKS", "8"))


# bits per symbol, residual or alias offset in Rs, log2 M of the loop, alias
RATE_CASES = {
    "bpsk_carrier": (1, 0.004, 2, False),
    "qpsk_carrier": (2, -0.004, 2, False),
    "qpsk_carrier_m8": (2, 0.004, 3, False),
    "8psk_carrier": (3, 0.002, 3, False),
    "8psk_alias": (3, 0.125, 3, True),
    "qpsk_alias_m8": (2, -0.125, 3, True),
    "qpsk_alias": (2, 0.25, 2, True),
}


def rate_test(name, bits, offset_rs, m_log2, alias, esn0_db, seed):
    async def case(dut):
        integrator = 0 if alias else model.fcw_of(offset_rs)
        offs, total = await rate_case(dut, bits, esn0_db, offset_rs, integrator, m_log2, rate_blocks(), seed)
        if alias and bits == 3 and esn0_db >= 22.0:
            assert offs == total, f"alias read on the carrier in {total - offs} of {total} blocks"
        if not alias and bits < 3 and m_log2 < 3:
            assert offs == 0, f"carrier read off in {offs} of {total} blocks"

    case.__name__ = f"rate_{name}_{int(esn0_db)}db"
    case.__qualname__ = case.__name__
    case.__doc__ = f"Verdict rate of {name} at {esn0_db} dB."
    return cocotb.test()(case)


for _seed, (_name, (_bits, _offset, _m_log2, _alias)) in enumerate(RATE_CASES.items()):
    for _esn0 in (6.0, 22.0):
        _test = rate_test(_name, _bits, _offset, _m_log2, _alias, _esn0, 100 + 2 * _seed + int(_esn0 > 10))
        globals()[f"rate_{_name}_{int(_esn0)}db"] = _test
