"""cocotb tests of bgl_frame_header: a header start that arrives late."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import framing_model as fm


class HeaderBench:
    def __init__(self, dut):
        self.dut = dut
        self.results = []     # (ok, header bits, newest seq)
        self.newest = -1

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        dut.rst_ni.value = 0
        for name in ("abort_i", "start_valid_i", "start_anchor_i", "start_rotation_i",
                     "symbol_valid_i", "symbol_seq_i", "symbol_sector_i", "symbol_blocked_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)
        cocotb.start_soon(self.collect())

    async def collect(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.result_valid_o.value:
                self.results.append((bool(dut.result_ok_o.value), int(dut.result_header_o.value),
                                     self.newest))

    async def drive(self, seq, point):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.symbol_valid_i.value = 1
        dut.symbol_seq_i.value = seq
        dut.symbol_sector_i.value = point
        self.newest = seq
        await RisingEdge(dut.clk_i)
        dut.symbol_valid_i.value = 0
        await ClockCycles(dut.clk_i, 1)

    async def pulse_start(self, anchor, rotation=0):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.start_valid_i.value = 1
        dut.start_anchor_i.value = anchor & 0xFFFF
        dut.start_rotation_i.value = rotation
        await RisingEdge(dut.clk_i)
        dut.start_valid_i.value = 0


@cocotb.test(timeout_time=100, timeout_unit="us")
async def header_late_start(dut):
    """A start whose first header symbol has passed collects from the next symbol, once."""
    rng = random.Random(41)
    header = fm.Header(fm.MOD_8PSK, 120, 16, 2, 8, 3, 1234)
    points = fm.header_points(header.bits())
    bench = HeaderBench(dut)
    await bench.start()
    seq0 = 65500       # the header crosses the sequence wrap
    for i in range(20):
        await bench.drive(seq0 + i, rng.randrange(8))
    # the UW ended at seq0 + 16, so header symbol 1 was seq0 + 17, three symbols ago
    await bench.pulse_start(seq0 + 16)
    seq = seq0 + 20
    for point in points:
        await bench.drive(seq & 0xFFFF, point)
        seq += 1
    for _ in range(40):
        await bench.drive(seq & 0xFFFF, rng.randrange(8))
        seq += 1
    dut._log.info("results %s", bench.results)
    assert len(bench.results) == 1, "exactly one header result"
    ok, bits, newest = bench.results[0]
    assert ok and bits == header.bits()
    # ten cycles after the last header symbol, so within four symbols at three cycles each
    assert ((newest - (seq0 + 19 + 96)) & 0xFFFF) <= 4
