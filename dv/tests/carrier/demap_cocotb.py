import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import carrier_model as cm
from carrier_cocotb import CREC_FIELDS, DEMAP_FIELDS, pack, unpack

SPACING = 4
ESN0_LATENCY = 45
QUARTER = 0x4000


class DemapBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seq = 0
        self.sent = []
        self.outputs = []
        self.estimates = []  # (cycle, value)
        self.payload_ends = []  # cycle of the first symbol after each payload section
        self.section = cm.SEC_UW
        self.cycle = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.cfg_i.value = 0
        dut.acq_demap_restart_i.value = 0
        dut.symbol_valid_i.value = 0
        dut.symbol_i.value = 0
        Clock(dut.clk_i, 2500, unit="ps").start(start_high=False)
        for _ in range(6):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if int(dut.demap_fs_valid_o.value):
                self.outputs.append(unpack(DEMAP_FIELDS, int(dut.demap_fs_symbol_o.value)))
            if int(dut.demap_fs_esn0_valid_o.value):
                self.estimates.append((self.cycle, dut.demap_fs_esn0_o.value.to_signed()))

    async def send(self, section, phase, magnitude, modulation=cm.MOD_QPSK, blocked=False):
        dut = self.dut
        for _ in range(SPACING - 1):
            await FallingEdge(dut.clk_i)
        if self.section == cm.SEC_PAYLOAD and section != cm.SEC_PAYLOAD:
            self.payload_ends.append(self.cycle + 1)
        self.section = section
        self.seq = (self.seq + 1) & 0xFFFF
        symbol = dict(seq=self.seq, blocked=int(blocked), unconfirmed=0, section=section,
                      modulation=modulation, phase=phase & 0xFFFF, magnitude=magnitude)
        self.sent.append(symbol)
        dut.symbol_i.value = pack(CREC_FIELDS, symbol)
        dut.symbol_valid_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.symbol_valid_i.value = 0

    async def noisy(self, section, count, esn0_db=14.0, modulation=cm.MOD_QPSK, amplitude=8000):
        order = {cm.MOD_BPSK: 2, cm.MOD_QPSK: 4, cm.MOD_8PSK: 8}[modulation]
        sigma = amplitude * 10 ** (-esn0_db / 20) / 2 ** 0.5
        for _ in range(count):
            point = self.rng.randrange(order) * 65536 // order
            re = amplitude + self.rng.gauss(0, sigma)
            im = self.rng.gauss(0, sigma)
            magnitude = min(int(round((re * re + im * im) ** 0.5)), 65535)
            offset = int(round(cm.np.arctan2(im, re) / (2 * cm.np.pi) * 65536))
            await self.send(section, point + offset, magnitude, modulation)

    async def flush(self):
        for _ in range(ESN0_LATENCY + 20):
            await FallingEdge(self.dut.clk_i)

    def check_symbols(self):
        """Every output against the fixed-point model, in order (no restart in these runs)."""
        model = cm.DemapQuality()
        errors = []
        if len(self.outputs) != len(self.sent):
            errors.append(f"{len(self.outputs)} outputs for {len(self.sent)} symbols")
        for number, (symbol, got) in enumerate(zip(self.sent, self.outputs)):
            want = model.step(symbol)[0]
            fields = {name: got[name] for name in want}
            if fields != want or got["seq"] != symbol["seq"]:
                errors.append(f"symbol {number} (phase {symbol['phase']:#06x}, magnitude {symbol['magnitude']}, "
                              f"modulation {symbol['modulation']}): {fields}, model {want}")
        return errors


@cocotb.test()
async def demap_decision_edges(dut):
    """Symbols on the BPSK decision boundary and at the quarter turn of every order, and the reserved
    modulation code, which runs as 8PSK, against the fixed-point model."""
    bench = DemapBench(dut, 3)
    await bench.start()
    await bench.noisy(cm.SEC_PAYLOAD, 80)
    for modulation in (cm.MOD_BPSK, cm.MOD_QPSK, cm.MOD_8PSK, 3):
        for phase in (QUARTER, -QUARTER, QUARTER - 1, -QUARTER + 1, QUARTER + 1, 0x8000, 0x2000, 0x1000, 0x0FFF):
            await bench.send(cm.SEC_PAYLOAD, phase, 8000 + bench.rng.randint(-500, 500), modulation)
        await bench.noisy(cm.SEC_PAYLOAD, 8, modulation=modulation if modulation != 3 else cm.MOD_8PSK)
    await bench.flush()
    errors = bench.check_symbols()
    for text in errors[:10]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} mismatches"


@cocotb.test()
async def demap_esn0_limits(dut):
    """The M2M4 sequence at its limits. X <= 0 for a heavy-tailed section gives -32768 and a constant
    envelope (a - q = 0) gives +32767, both earlier than the estimate of an ordinary section, which
    matches the fixed-point sequence exactly."""
    bench = DemapBench(dut, 4)
    await bench.start()
    sections = []

    async def payload(magnitudes):
        await bench.noisy(cm.SEC_UW, 16)
        for magnitude in magnitudes:
            await bench.send(cm.SEC_PAYLOAD, bench.rng.randrange(4) * QUARTER + bench.rng.randint(-300, 300),
                             magnitude)
        sections.append(cm.esn0_fixed(*cm.moment_sums(magnitudes)))
        await bench.send(cm.SEC_UW, 0, 8000)
        await bench.flush()

    # one strong symbol among weak ones: N S4 far above 2 S2^2
    await payload([30000] + [100] * 49)
    # exactly constant envelope with powers of two: Q equals S2
    await payload([8192] * 64)
    # noise around a signal at about 12 dB
    await payload([int(abs(complex(8000 + bench.rng.gauss(0, 1400), bench.rng.gauss(0, 1400))))
                   for _ in range(300)])
    # heavy tail again, over a longer section
    await payload([20000, 25000] + [300] * 398)

    errors = []
    if sections[0] != -32768 or sections[1] != 32767 or sections[3] != -32768:
        errors.append(f"model sequence {sections}: the stimulus misses the limits")
    values = [value for _cycle, value in bench.estimates]
    if values != sections:
        errors.append(f"estimates {values}, expected {sections}")
    delays = [cycle - end for (cycle, _value), end in zip(bench.estimates, bench.payload_ends)]
    full = delays[2] if len(delays) > 2 else ESN0_LATENCY
    for number, delay in enumerate(delays):
        limit = sections[number] in (-32768, 32767)
        if delay > ESN0_LATENCY or (limit and delay >= full):
            errors.append(f"section {number}: estimate {delay} cycles after the next section's first symbol, "
                          f"{full} for the ordinary section")
    assert not errors, "\n".join(errors)
