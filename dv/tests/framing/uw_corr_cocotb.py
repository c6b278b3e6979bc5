"""cocotb tests of bgl_uw_corr: hunting picks and windows against a correlation model."""

import cmath
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import framing_model as fm

THRESHOLD = 40


def correlation(points, valid, end):
    """|C|^2 in Q16 and the rotation for the window ending at end.

    The phasor of a point k is exp(j k pi/4) with 1/sqrt(2) taken as 181/256.
    """
    a = b = c = d = 0
    for i in range(fm.UW_LENGTH):
        position = end - 63 + i
        if position < 0 or not valid[position]:
            continue
        k = (points[position] + fm.uw_points()[i]) % 8
        a += {0: 1, 4: -1}.get(k, 0)
        c += {2: 1, 6: -1}.get(k, 0)
        b += {1: 1, 7: 1, 3: -1, 5: -1}.get(k, 0)
        d += {1: 1, 3: 1, 5: -1, 7: -1}.get(k, 0)
    re = 256 * a + 181 * b
    im = 256 * c + 181 * d
    angle = math.atan2(im, re)
    rotation = round(angle / (math.pi / 4)) % 8
    return re * re + im * im, rotation


class CorrBench:
    def __init__(self, dut, rng, length, uw_ends, rotations, blocked=()):
        self.dut = dut
        self.points = [rng.randrange(8) for _ in range(length)]
        self.valid = [True] * length
        for end, rotation in zip(uw_ends, rotations):
            for i, k in enumerate(fm.uw_points()):
                self.points[end - 63 + i] = (k + rotation) % 8
        for position in blocked:
            self.valid[position] = False
        self.reports = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        dut.rst_ni.value = 0
        for name in ("clear_i", "symbol_valid_i", "symbol_seq_i", "symbol_point_i",
                     "symbol_blocked_i", "hunt_i", "window_valid_i", "window_first_i", "window_last_i"):
            getattr(dut, name).value = 0
        dut.threshold_i.value = THRESHOLD
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)
        cocotb.start_soon(self.collect())

    async def collect(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.peak_valid_o.value:
                self.reports.append((bool(dut.peak_found_o.value), int(dut.peak_seq_o.value),
                                     int(dut.peak_rotation_o.value), int(dut.peak_power_o.value)))

    async def drive(self, position, before=None):
        dut = self.dut
        if before is not None:
            before(position)
        await RisingEdge(dut.clk_i)
        dut.symbol_valid_i.value = 1
        dut.symbol_seq_i.value = position
        dut.symbol_point_i.value = self.points[position]
        dut.symbol_blocked_i.value = int(not self.valid[position])
        await RisingEdge(dut.clk_i)
        dut.symbol_valid_i.value = 0
        await ClockCycles(dut.clk_i, 1)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def uw_hunt(dut):
    """Hunting finds each UW at its end with its rotation, partial blockage and threshold."""
    rng = random.Random(31)
    ends = [300, 620, 900, 1250, 1600, 1900]
    rotations = [0, 3, 6, 1, 4, 7]
    blocked = list(range(900 - 63, 900 - 53)) + list(range(1600 - 40, 1600 - 10))
    bench = CorrBench(dut, rng, 2100, ends, rotations, blocked)
    await bench.start()
    dut.hunt_i.value = 1
    for position in range(len(bench.points)):
        await bench.drive(position)
    await ClockCycles(dut.clk_i, 20)

    expected = []
    for end, rotation in zip(ends, rotations):
        power, angle = correlation(bench.points, bench.valid, end)
        if power >= (THRESHOLD ** 2) << 16:
            assert angle == rotation
            expected.append((True, end, rotation, power))
    assert len(expected) == 5, "the UW with 30 blocked symbols must stay under the threshold"
    dut._log.info("reports %s", bench.reports)
    assert bench.reports == expected


@cocotb.test(timeout_time=200, timeout_unit="us")
async def uw_windows(dut):
    """Windows report the best crossing inside them, or nothing found at their last position."""
    rng = random.Random(32)
    ends = [400, 700, 1000]
    rotations = [2, 0, 5]
    bench = CorrBench(dut, rng, 1200, ends, rotations)
    windows = [(398, 402), (450, 454), (700, 704), (996, 1000), (1100, 1104)]
    await bench.start()

    def control(position):
        # each window is loaded a few symbols before its first position
        for first, last in windows:
            if position == first - 5:
                dut.window_valid_i.value = 1
                dut.window_first_i.value = first
                dut.window_last_i.value = last

    for position in range(len(bench.points)):
        await bench.drive(position, control)
    await ClockCycles(dut.clk_i, 20)

    expected = []
    for first, last in windows:
        best = None
        for position in range(first, last + 1):
            power, angle = correlation(bench.points, bench.valid, position)
            if power >= (THRESHOLD ** 2) << 16 and (best is None or power > best[3]):
                best = (True, position, angle, power)
        expected.append(best if best else (False,))
    got = [report if report[0] else (False,) for report in bench.reports]
    dut._log.info("reports %s", got)
    assert got == expected
    assert [g[0] for g in got] == [True, False, True, True, False]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def uw_late_window(dut):
    """A window loaded after its last position reports nothing found once, at the next position."""
    rng = random.Random(33)
    ends = [300]
    bench = CorrBench(dut, rng, 420, ends, [1])
    late_at = 150   # load a window whose last position is 140
    await bench.start()
    reported_at = []

    def control(position):
        if position == late_at:
            dut.window_valid_i.value = 1
            dut.window_first_i.value = late_at - 12
            dut.window_last_i.value = late_at - 10
        if position == late_at + 60:
            # the late window stays loaded this long; then a timely one
            dut.window_valid_i.value = 0
        if position == late_at + 62:
            dut.window_valid_i.value = 1
            dut.window_first_i.value = 298
            dut.window_last_i.value = 302

    for position in range(len(bench.points)):
        count = len(bench.reports)
        await bench.drive(position, control)
        if len(bench.reports) != count:
            reported_at.append(position)
    await ClockCycles(dut.clk_i, 20)

    power, angle = correlation(bench.points, bench.valid, 300)
    got = [report if report[0] else (False,) for report in bench.reports]
    dut._log.info("reports %s at %s", got, reported_at)
    assert got == [(False,), (True, 300, angle, power)]
    # the pick lags the input by under three symbols at this spacing
    assert late_at <= reported_at[0] <= late_at + 3
