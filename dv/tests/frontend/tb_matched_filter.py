"""Matched-filter bench: bit-exact against the fixed-point model for every roll-off."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from frontend_bench import noise, pack_sample, psk, quantize, start, unpack_sample, valid_pattern
from mf_model import ROLLOFFS, TAPS, coefficients, filter_rail, widen_tag

LATENCY = 6  # cycles from input valid to output valid


async def stream(dut, items, rng, density=1.0, switch=None):
    """items: [(re, im, blocked)]; switch = (index, code) changes rolloff_i in
    an idle stretch of eight cycles before input sample index."""
    outputs, saturations = [], 0
    index = 0
    idle = 0
    pause = 0
    while idle < LATENCY + 4:
        await FallingEdge(dut.clk_i)
        if dut.mf_valid_o.value:
            outputs.append(unpack_sample(dut.mf_sample_o.value))
        saturations += bin(int(dut.saturate_o.value)).count("1")
        dut.sample_valid_i.value = 0
        if switch and index == switch[0] and pause < 8:
            pause += 1
            if pause == 3:
                dut.rolloff_i.value = switch[1]
        elif index < len(items) and valid_pattern(rng, density):
            dut.sample_i.value = pack_sample(*items[index])
            dut.sample_valid_i.value = 1
            index += 1
        if index == len(items):
            idle += 1
    return outputs, saturations


def expected(items, codes):
    """codes[n] is the roll-off code in force for output n."""
    re = [item[0] for item in items]
    im = [item[1] for item in items]
    tags = widen_tag([item[2] for item in items])
    rails = {}
    for code in set(codes):
        taps = coefficients(code)
        rails[code] = (filter_rail(re, taps), filter_rail(im, taps))
    return [(rails[code][0][n], rails[code][1][n], int(tags[n])) for n, code in enumerate(codes)]


def compare(outputs, want):
    assert len(outputs) == len(want)
    for n, (got, model) in enumerate(zip(outputs, want)):
        if n < TAPS - 1:
            # the delay line still holds samples from before reset
            assert got[2] == 1, f"output {n} built on a stale window is not blocked"
        else:
            assert got == model, f"output {n}: got {got}, model {model}"


def stimulus(rng, alpha, count):
    """PSK at the AGC target with stretches of full-scale noise and blocked bursts."""
    signal = psk(rng, count // 4, 8192, alpha=alpha)
    for start_index in range(1000, count - 300, 1500):
        signal[start_index:start_index + 300] = noise(rng, 300, 14000)
    samples = quantize(signal, 16)
    blocked = np.zeros(count, dtype=int)
    for start_index in rng.integers(0, count - 20, 6):
        blocked[start_index:start_index + rng.integers(1, 20)] = 1
    return [(re, im, int(flag)) for (re, im), flag in zip(samples, blocked)]


async def rolloff_case(dut, code):
    rng = np.random.default_rng(30 + code)
    dut.rolloff_i.value = code
    await start(dut)
    items = stimulus(rng, ROLLOFFS[code], 6000)
    outputs, _ = await stream(dut, items, rng, density=0.7)
    compare(outputs, expected(items, [code] * len(items)))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def mf_rolloff_005(dut):
    """Roll-off 0.05 against the model, sparse valids, tags widened by the span."""
    await rolloff_case(dut, 0)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def mf_rolloff_010(dut):
    """Roll-off 0.10 against the model."""
    await rolloff_case(dut, 1)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def mf_rolloff_020(dut):
    """Roll-off 0.20 against the model."""
    await rolloff_case(dut, 2)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def mf_rolloff_035(dut):
    """Roll-off 0.35 against the model."""
    await rolloff_case(dut, 3)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def mf_switch(dut):
    """A roll-off change between samples applies whole from the next output on."""
    rng = np.random.default_rng(35)
    dut.rolloff_i.value = 3
    await start(dut)
    items = stimulus(rng, 0.35, 3000)
    switch_at = 1500
    outputs, _ = await stream(dut, items, rng, density=0.8, switch=(switch_at, 0))
    codes = [3] * switch_at + [0] * (len(items) - switch_at)
    compare(outputs, expected(items, codes))


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def mf_scaling(dut):
    """QPSK at RMS 8192 gives symbol-instant magnitude 8192 within 0.2 dB for
    every roll-off with no saturation; white noise loses 6 dB."""
    rng = np.random.default_rng(36)
    dut.rolloff_i.value = 3
    await start(dut)
    for code, alpha in ROLLOFFS.items():
        dut.rolloff_i.value = code
        await FallingEdge(dut.clk_i)
        signal = quantize(psk(rng, 1500, 8192, alpha=alpha), 16)
        outputs, saturations = await stream(dut, [(re, im, 0) for re, im in signal], rng)
        y = np.array([complex(re, im) for re, im, _ in outputs[2 * TAPS:]])
        phase_power = [np.mean(np.abs(y[phase::4]) ** 2) for phase in range(4)]
        best = int(np.argmax(phase_power))
        symbol_db = 10 * np.log10(phase_power[best]) - 20 * np.log10(8192)
        all_db = 10 * np.log10(np.mean(np.abs(y) ** 2)) - 20 * np.log10(8192)
        dut._log.info(f"roll-off {alpha}: symbol instants {symbol_db:+.2f} dB, all samples {all_db:+.2f} dB"
                      f" re the input RMS, peak rail {np.max(np.abs(np.concatenate([y.real, y.imag]))):.0f},"
                      f" {saturations} saturations")
        assert abs(symbol_db) < 0.2
        assert saturations == 0
    white = quantize(noise(rng, 6000, 8192), 16)
    outputs, saturations = await stream(dut, [(re, im, 0) for re, im in white], rng)
    y = np.array([complex(re, im) for re, im, _ in outputs[2 * TAPS:]])
    gain_db = 10 * np.log10(np.mean(np.abs(y) ** 2)) - 20 * np.log10(8192)
    dut._log.info(f"white noise gain {gain_db:+.2f} dB")
    assert abs(gain_db + 6.02) < 0.3
