"""Derotator bench: bit-exact against the NCO model, and the spur level."""

import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from frontend_bench import pack_sample, start, unpack_sample, valid_pattern
from nco_model import Derotator, IngestOutputs

LATENCY = 8  # cycles from input valid to output valid
SPUR_LIMIT_DBC = -80.0


async def stream(dut, items, rng, density=1.0, idle_fcw=None):
    """items: [(re, im, blocked, fcw)]; the FCW is presented with its sample.
    Returns outputs and the cycles of inputs and outputs."""
    outputs, input_cycles, output_cycles = [], [], []
    index = 0
    cycle = 0
    idle = 0
    while idle < LATENCY + 4:
        await FallingEdge(dut.clk_i)
        cycle += 1
        if dut.derot_mf_valid_o.value:
            outputs.append(unpack_sample(dut.derot_mf_sample_o.value))
            output_cycles.append(cycle)
        dut.sample_valid_i.value = 0
        if index < len(items) and valid_pattern(rng, density):
            re, im, blocked, fcw = items[index]
            dut.sample_i.value = pack_sample(re, im, blocked)
            dut.fcw_i.value = fcw & 0xFFFFFFFF
            dut.sample_valid_i.value = 1
            input_cycles.append(cycle)
            index += 1
        elif idle_fcw is not None:
            # the FCW only counts in the cycle of a sample
            dut.fcw_i.value = int(idle_fcw(rng)) & 0xFFFFFFFF
        if index == len(items):
            idle += 1
    return outputs, input_cycles, output_cycles


def expected(items):
    model = Derotator()
    return [model.step(re, im, fcw) + (blocked,) for re, im, blocked, fcw in items]


def worst_spur(outputs, fcw):
    """Largest spectral line of the output apart from the carrier, in dBc.

    The exact carrier (least-squares amplitude on the ideal phase n * FCW) is
    subtracted first, so the window's leakage of the carrier, about -92 dB at
    seven bins with this window, does not set the floor.
    """
    y = np.array([complex(re, im) for re, im, _ in outputs])
    n = len(y)
    k = np.arange(n)
    phase = (k.astype(np.uint64) * np.uint64(fcw & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)
    ideal = np.exp(-2j * np.pi * phase.astype(float) / 2**32)
    amplitude = np.vdot(ideal, y) / n
    error = y - amplitude * ideal
    window = 0.35875 - 0.48829 * np.cos(2 * np.pi * k / n) + 0.14128 * np.cos(4 * np.pi * k / n) \
        - 0.01168 * np.cos(6 * np.pi * k / n)
    carrier = np.abs(amplitude * np.sum(window)) ** 2
    lines = np.abs(np.fft.fft(error * window)) ** 2
    peak = int(np.argmax(np.abs(np.fft.fft(y * window))))
    return 10 * np.log10(lines.max() / carrier), peak


@cocotb.test(timeout_time=500, timeout_unit="us")
async def derot_exact(dut):
    """Random samples, tags and FCW changes with sparse valids match the model
    bit for bit, and each FCW moves the phase from the next sample on."""
    rng = np.random.default_rng(21)
    dut.fcw_i.value = 0
    await start(dut)
    count = 6000
    re = rng.integers(-32768, 32768, count)
    im = rng.integers(-32768, 32768, count)
    blocked = (rng.random(count) < 0.1).astype(int)
    fcw = np.repeat(rng.integers(-(1 << 31), 1 << 31, count // 50 + 1), 50)[:count]
    items = [(int(a), int(b), int(c), int(d)) for a, b, c, d in zip(re, im, blocked, fcw)]
    outputs, *_ = await stream(dut, items, rng, density=0.6, idle_fcw=lambda r: r.integers(0, 1 << 32))
    want = expected(items)
    assert len(outputs) == len(want)
    for index, (got, model) in enumerate(zip(outputs, want)):
        assert got == model, f"sample {index}: got {got}, model {model}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def derot_ingest_outputs(dut):
    """The phase for ingest matches the cycle model every cycle, over valid densities from one in eight
    to every cycle and FCW changes."""
    rng = np.random.default_rng(25)
    dut.fcw_i.value = 0
    await start(dut)
    model = IngestOutputs()
    fcw = 0
    density = 1.0
    for cycle in range(12000):
        await FallingEdge(dut.clk_i)
        got = int(dut.derot_ingest_phase_o.value)
        assert got == model.phase_out, f"cycle {cycle}: got {got}, model {model.phase_out}"
        if cycle % 400 == 0:
            density = float(rng.choice([0.125, 0.5, 0.9, 1.0]))
            fcw = int(rng.integers(-(1 << 31), 1 << 31))
        valid = int(rng.random() < density)
        dut.sample_valid_i.value = valid
        dut.sample_i.value = pack_sample(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
        dut.fcw_i.value = fcw & 0xFFFFFFFF
        model.edge(valid, fcw)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def derot_latency(dut):
    """Dense input: each output follows its input by exactly eight cycles."""
    rng = np.random.default_rng(22)
    dut.fcw_i.value = 0
    await start(dut)
    items = [(1000 + n, -n, n & 1, 0x01000000) for n in range(200)]
    outputs, input_cycles, output_cycles = await stream(dut, items, rng, density=1.0)
    assert [b - a for a, b in zip(input_cycles, output_cycles)] == [LATENCY] * len(items)
    assert outputs == expected(items)


async def spur_run(dut, fcws, length):
    rng = np.random.default_rng(23)
    dut.fcw_i.value = 0
    await start(dut)
    results = []
    for fcw in fcws:
        items = [(30000, 0, 0, fcw)] * length
        outputs, *_ = await stream(dut, items, rng, density=1.0)
        spur, peak = worst_spur(outputs, fcw)
        carrier = int(round(-fcw / 2**32 * length)) % length
        dut._log.info(f"FCW 0x{fcw & 0xFFFFFFFF:08X}: carrier bin {peak}, worst spur {spur:.1f} dBc")
        assert abs(peak - carrier) <= 1, f"carrier in bin {peak}, expected {carrier}"
        results.append(spur)
    worst = max(results)
    dut._log.info(f"worst spur over {len(fcws)} FCWs of {length} samples: {worst:.1f} dBc")
    report = os.environ.get("BGL_SPUR_REPORT")
    if report:
        with open(report, "a") as handle:
            handle.write(f"{length} {len(fcws)} {worst:.1f}\n")
    assert worst < SPUR_LIMIT_DBC, f"worst spur {worst:.1f} dBc"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def derot_spurs(dut):
    """Worst spur below -80 dBc at four FCWs over 8192 samples each."""
    await spur_run(dut, [0x01234567, 0x12345679, -0x2468ACE1, 0x7FFF1235], 8192)


@cocotb.test(timeout_time=100000, timeout_unit="us")
async def derot_spurs_long(dut):
    """Worst spur below -80 dBc at eight FCWs over 65536 samples each."""
    rng = np.random.default_rng(24)
    fcws = [0x01234567, 0x12345679, 0x40000001, 0x0000F123, 0x7FFF1235, -0x2468ACE1] + \
        [int(v) for v in rng.integers(-(1 << 31), 1 << 31, 2)]
    await spur_run(dut, fcws, 65536)
