"""Clock, reset, packing and signal helpers shared by the front-end benches."""

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from fixed_point import signed
from mf_model import rrc_taps

CLOCK_NS = 2.5


async def start(dut, cycles=5):
    """Clock and a reset of a few cycles with every input idle."""
    dut.rst_ni.value = 0
    dut.sample_valid_i.value = 0
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
    await reset(dut, cycles)


async def reset(dut, cycles=5):
    dut.rst_ni.value = 0
    dut.sample_valid_i.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def pack_sample(re, im, blocked=0):
    """sample_t: blocked in bit 32, im in [31:16], re in [15:0]."""
    return (blocked << 32) | ((im & 0xFFFF) << 16) | (re & 0xFFFF)


def unpack_sample(value):
    value = int(value)
    return signed(value, 16), signed(value >> 16, 16), (value >> 32) & 1


def pack_adc(re, im):
    """adc_sample_t: im in [23:12], re in [11:0]."""
    return ((im & 0xFFF) << 12) | (re & 0xFFF)


def valid_pattern(rng, density):
    """True when a sample is offered in this cycle."""
    return density >= 1.0 or rng.random() < density


def psk(rng, symbols, rms, alpha=0.35, order=4, sps=4):
    """Pulse-shaped PSK at four samples per symbol, complex float with the given RMS."""
    phases = rng.integers(0, order, symbols) * (2 * np.pi / order)
    upsampled = np.zeros(symbols * sps, dtype=complex)
    upsampled[::sps] = np.exp(1j * phases)
    shaped = np.convolve(upsampled, rrc_taps(alpha), mode="same")
    return shaped * (rms / np.sqrt(np.mean(np.abs(shaped) ** 2)))


def noise(rng, count, rms):
    return (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * (rms / np.sqrt(2))


def constant_envelope(rng, count, amplitude):
    return amplitude * np.exp(2j * np.pi * rng.random(count))


def quantize(signal, width):
    """Round to integers and clip to a signed width; returns a list of (re, im)."""
    top = (1 << (width - 1)) - 1
    re = np.clip(np.round(signal.real), -top - 1, top).astype(int)
    im = np.clip(np.round(signal.imag), -top - 1, top).astype(int)
    return list(zip(re.tolist(), im.tolist()))


def rms_db(values):
    power = np.mean([re * re + im * im for re, im in values])
    return 10 * np.log10(power)
