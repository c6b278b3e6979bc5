"""cocotb tests of bgl_frame_payload: a payload start that arrives late."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import framing_model as fm
from framing_bench import BURST_DESC, TOKEN


async def start(dut):
    """Clock, every input low through reset, and two cycles after its release."""
    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    dut.rst_ni.value = 0
    for name in ("abort_i", "start_valid_i", "start_seq_i", "start_desc_i", "start_bytes_i",
                 "symbol_valid_i", "symbol_seq_i", "symbol_bits_i", "symbol_erased_i",
                 "symbol_reliability_i", "symbol_blocked_i", "symbol_quality_i", "crec_valid_i", "crec_phase_i",
                 "crec_integrator_i", "walk_threshold_i"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)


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

    await start(dut)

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


WALK_UNIT = 1 << 30  # 2 pi in the walk's units


@cocotb.test(timeout_time=400, timeout_unit="us")
async def payload_walk(dut):
    """The loop walk rule against the VERDICT walk field: the NCO phase from the payload's first symbol
    to its end against the line of the integrator at the first symbol, for each modulation, with walks
    just under and just over the limit, a rate that wraps the phase and a field of 0."""
    rng = random.Random(7)
    await start(dut)

    errors = []
    seq = 1000
    cases = []
    for modulation in (fm.MOD_BPSK, fm.MOD_QPSK, fm.MOD_8PSK):
        for field, fraction in ((64, 0.98), (64, 1.02), (64, -1.02), (200, 0.5), (200, 1.01), (0, 3.0)):
            cases.append((modulation, field, fraction))
    for modulation, field, fraction in cases:
        m = 2 << modulation
        limit = field * WALK_UNIT // (256 * m)
        header = fm.Header(modulation, 12, 4, 1, 1, 0, 5)
        d = header.desc()
        data_symbols = -(-header.payload_bytes() * 8 // (modulation + 1))
        rate = rng.randrange(-(1 << 29), 1 << 29)  # as the integrator, 2 pi = 2**30 per symbol
        walk = int(fraction * limit) if field else int(fraction * WALK_UNIT / (2 * m))

        # the loop runs lead symbols ahead of the payload tap and walks over the payload's first half
        lead = 17
        nco = rng.randrange(WALK_UNIT)
        loop_symbols = data_symbols + lead + 4
        dut.walk_threshold_i.value = field
        await RisingEdge(dut.clk_i)
        dut.start_valid_i.value = 1
        dut.start_seq_i.value = seq & 0xFFFF
        dut.start_desc_i.value = BURST_DESC.pack(fc=d.fc, b=d.b, n=d.n, p=d.p, m_minus1=d.m_minus1,
                                                 d_minus1=d.d_minus1, modulation=d.modulation)
        dut.start_bytes_i.value = header.payload_bytes()
        await RisingEdge(dut.clk_i)
        dut.start_valid_i.value = 0

        # one payload symbol and one loop update every four cycles, the update in the symbol's cycle
        taken, updates, walked = 0, 0, 0
        done_walk_ok = None
        for index in range(loop_symbols):
            step = walk // (data_symbols // 2) if lead < updates <= lead + data_symbols // 2 else 0
            await RisingEdge(dut.clk_i)
            dut.crec_valid_i.value = 1
            dut.crec_phase_i.value = ((nco + (1 << 13)) >> 14) & 0xFFFF
            dut.crec_integrator_i.value = rate & 0xFFFFFFFF
            nco = (nco + rate + step) % WALK_UNIT
            walked += step
            updates += 1
            if index >= lead and taken < data_symbols:
                dut.symbol_valid_i.value = 1
                dut.symbol_seq_i.value = (seq + taken) & 0xFFFF
                dut.symbol_bits_i.value = 0
                taken += 1
            # the NCO register shows the update from the next cycle on
            await RisingEdge(dut.clk_i)
            dut.crec_valid_i.value = 0
            dut.crec_phase_i.value = ((nco + (1 << 13)) >> 14) & 0xFFFF
            dut.symbol_valid_i.value = 0
            for _ in range(2):
                await ReadOnly()
                if dut.done_o.value:
                    done_walk_ok = int(dut.walk_ok_o.value)
                await RisingEdge(dut.clk_i)
        for _ in range(8):
            await ReadOnly()
            if dut.done_o.value:
                done_walk_ok = int(dut.walk_ok_o.value)
            await RisingEdge(dut.clk_i)
        seq += data_symbols + 50

        # the phase is seen rounded to 16 bits, so a walk within a rounding step of the limit is not tested
        expected = int(field == 0 or abs(walked) < limit)
        dut._log.info("modulation %d, field %d: walk %.4f of 2 pi/M, walk_ok_o %s (expected %d)", modulation,
                      field, walked * m / WALK_UNIT, done_walk_ok, expected)
        if done_walk_ok != expected:
            errors.append(f"modulation {modulation}, field {field}, walk {walked}: walk_ok_o {done_walk_ok}, "
                          f"expected {expected}")
    for text in errors:
        dut._log.error(text)
    assert not errors, errors[0]
