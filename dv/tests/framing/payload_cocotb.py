"""cocotb tests of bgl_frame_payload: a payload start that arrives late."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import framing_model as fm
from framing_bench import BURST_DESC, TOKEN


@cocotb.test(timeout_time=100, timeout_unit="us")
async def payload_late_start(dut):
    """A start whose first payload symbol has passed takes the next symbol as the first, once."""
    rng = random.Random(42)
    header = fm.Header(fm.MOD_QPSK, 12, 4, 1, 2, 1, 77)
    data = bytes(rng.randrange(256) for _ in range(header.payload_bytes()))
    points = fm.payload_points(data, fm.MOD_QPSK)
    labels = [fm.K_TO_GRAY[fm.MOD_QPSK][k] << 1 for k in points]
    reliability = [rng.randrange(40, 256) for _ in points]
    erased = [rng.random() < 0.1 for _ in points]
    expected = [(fm.TOK_START, header.desc())]
    for value, gone, rel in fm.descramble_payload(labels, fm.MOD_QPSK, len(data), erased, reliability):
        expected.append((fm.TOK_BYTE, value, int(gone), rel))
    expected.append((fm.TOK_END, header.desc()))

    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    dut.rst_ni.value = 0
    for name in ("abort_i", "start_valid_i", "start_seq_i", "start_desc_i", "start_bytes_i",
                 "symbol_valid_i", "symbol_seq_i", "symbol_bits_i", "symbol_erased_i",
                 "symbol_reliability_i", "symbol_blocked_i", "symbol_quality_i"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)

    tokens = []

    async def collect():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.token_valid_o.value:
                word = TOKEN.unpack(int(dut.token_o.value))
                if word["kind"] == fm.TOK_BYTE:
                    tokens.append((fm.TOK_BYTE, word["data"], word["erased"], word["reliability"]))
                else:
                    tokens.append((word["kind"], fm.BurstDesc(**BURST_DESC.unpack(word["desc"]))))

    cocotb.start_soon(collect())

    async def drive(seq, bits=0, gone=False, rel=200):
        await RisingEdge(dut.clk_i)
        dut.symbol_valid_i.value = 1
        dut.symbol_seq_i.value = seq & 0xFFFF
        dut.symbol_bits_i.value = bits
        dut.symbol_erased_i.value = int(gone)
        dut.symbol_reliability_i.value = rel
        await RisingEdge(dut.clk_i)
        dut.symbol_valid_i.value = 0
        await ClockCycles(dut.clk_i, 1)

    for seq in range(300, 310):
        await drive(seq, rng.randrange(8), rel=rng.randrange(256))
    # the payload should have started at 308, two symbols ago
    d = header.desc()
    await RisingEdge(dut.clk_i)
    dut.start_valid_i.value = 1
    dut.start_seq_i.value = 308
    dut.start_desc_i.value = BURST_DESC.pack(fc=d.fc, b=d.b, n=d.n, p=d.p, m_minus1=d.m_minus1,
                                             d_minus1=d.d_minus1, modulation=d.modulation)
    dut.start_bytes_i.value = len(data)
    await RisingEdge(dut.clk_i)
    dut.start_valid_i.value = 0
    seq = 310
    for label, gone, rel in zip(labels, erased, reliability):
        await drive(seq, label, gone, rel)
        seq += 1
    for _ in range(20):
        await drive(seq, rng.randrange(8), rel=rng.randrange(256))
        seq += 1
    dut._log.info("%d tokens, %d expected", len(tokens), len(expected))
    assert tokens == expected
