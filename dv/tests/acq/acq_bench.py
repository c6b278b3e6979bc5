"""Clock, reset, packing and stimulus shared by the acquisition benches."""

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from model.bglmodel.channel import rrc_taps

CLOCK_NS = 2.5
SAMPLES_PER_SYMBOL = 4


def pack_cplx(re, im):
    """cplx_t: im in [31:16], re in [15:0]."""
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def unpack_cplx(word):
    word = int(word)
    re = word & 0xFFFF
    im = (word >> 16) & 0xFFFF
    re -= (re & 0x8000) << 1
    im -= (im & 0x8000) << 1
    return re, im


async def start(dut, watchdog_cycles, inputs=()):
    """Clock, watchdog and an active-low reset of a few cycles.

    The named inputs are driven low before reset is released.
    """
    import cocotb

    dut.rst_ni.value = 0
    for name in inputs:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
    cocotb.start_soon(watchdog(dut, watchdog_cycles))
    await ClockCycles(dut.clk_i, 4)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def watchdog(dut, cycles):
    await ClockCycles(dut.clk_i, cycles)
    raise AssertionError(f"watchdog: test still running after {cycles} cycles")


def mf_output(rng, symbols, bits_per_symbol, esn0_db, offset_rs, level, tx_rolloff=0.20,
              rx_rolloff=0.35):
    """Matched-filter output at 4 samples per symbol: shaped PSK, offset, AWGN.

    offset_rs is the carrier offset in units of the symbol rate, applied
    before the receive filter as the channel would. The result is scaled to an
    RMS of level and rounded to integers.
    """
    order = 1 << bits_per_symbol
    points = np.exp(2j * np.pi * rng.integers(0, order, symbols) / order)
    upsampled = np.zeros(symbols * SAMPLES_PER_SYMBOL, complex)
    upsampled[::SAMPLES_PER_SYMBOL] = points
    shaped = np.convolve(upsampled, rrc_taps(tx_rolloff), "same")
    n = np.arange(len(shaped))
    shaped *= np.exp(2j * np.pi * offset_rs / SAMPLES_PER_SYMBOL * n + 2j * np.pi * rng.random())
    # unit symbol energy, so N0 per sample is the noise variance at 4 samples per symbol
    n0 = 10.0 ** (-esn0_db / 10.0)
    noise = np.sqrt(n0 / 2) * (rng.standard_normal(len(shaped)) + 1j * rng.standard_normal(len(shaped)))
    received = np.convolve(shaped + noise, rrc_taps(rx_rolloff), "same")
    received *= level / np.sqrt(np.mean(np.abs(received) ** 2))
    return np.round(received.real).astype(int), np.round(received.imag).astype(int)
