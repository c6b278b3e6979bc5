"""bgl_fft256 against numpy.fft."""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from acq_bench import pack_cplx, start, unpack_cplx

POINTS = 256
SCALE = 16  # the FFT returns the DFT over 16
# Seven requantization points (four butterfly scalings, three twiddles), each
# passed to the output with unit power gain, give 0.87 LSB rms per rail. The
# largest error allowed is about 4.6 times that.
MAX_ERROR = 4.0
RMS_ERROR = 1.0
INPUTS = ("sample_valid_i", "sample_i", "frame_mark_i")


async def drive(dut, frames_re, frames_im, marks, rng, density):
    """Drive frames back to back, the mark sampled at each frame start."""
    for frame, mark in enumerate(marks):
        for n in range(POINTS):
            while density < 1.0 and rng.random() > density:
                dut.sample_valid_i.value = 0
                await RisingEdge(dut.clk_i)
            dut.sample_valid_i.value = 1
            dut.sample_i.value = pack_cplx(frames_re[frame][n], frames_im[frame][n])
            dut.frame_mark_i.value = mark
            await RisingEdge(dut.clk_i)
    dut.sample_valid_i.value = 0


async def collect(dut, out, saturations):
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.saturate_o.value):
            saturations.append(int(dut.saturate_o.value))
        if int(dut.fft_valid_o.value) and int(dut.fft_mark_o.value):
            out.append((int(dut.fft_index_o.value), unpack_cplx(dut.fft_bin_o.value.to_unsigned())))


async def run_frames(dut, frames, density, rng):
    """Frames 1..n-2 are marked; the last frame only pushes the others out."""
    count = len(frames)
    marks = [0] + [1] * (count - 2) + [0]
    re = [np.real(f).astype(int) for f in frames]
    im = [np.imag(f).astype(int) for f in frames]
    out, saturations = [], []
    await start(dut, int(count * POINTS / density * 1.5) + 2000, INPUTS)
    dut.sample_valid_i.value = 0
    dut.frame_mark_i.value = 0
    cocotb.start_soon(collect(dut, out, saturations))
    await drive(dut, re, im, marks, rng, density)
    for _ in range(200):
        await RisingEdge(dut.clk_i)
    assert len(out) == (count - 2) * POINTS, f"{len(out)} marked bins out, expected {(count - 2) * POINTS}"
    errors = []
    for frame in range(1, count - 1):
        chunk = out[(frame - 1) * POINTS:frame * POINTS]
        indices = [k for k, _ in chunk]
        assert sorted(indices) == list(range(POINTS)), f"frame {frame}: bin indices not a permutation"
        reference = np.fft.fft(frames[frame]) / SCALE
        for k, (bre, bim) in chunk:
            errors.append(bre - reference[k].real)
            errors.append(bim - reference[k].imag)
    errors = np.array(errors)
    return errors, saturations


def check(dut, errors):
    worst = np.max(np.abs(errors))
    rms = np.sqrt(np.mean(errors ** 2))
    dut._log.info(f"FFT error: max {worst:.2f} LSB, rms {rms:.3f} LSB over {len(errors)} rails")
    assert worst <= MAX_ERROR, f"largest error {worst:.2f} LSB over {MAX_ERROR}"
    assert rms <= RMS_ERROR, f"rms error {rms:.3f} LSB over {RMS_ERROR}"


def noise_frames(rng, count, rms):
    return [np.round(rng.standard_normal(POINTS) * rms / np.sqrt(2)) +
            1j * np.round(rng.standard_normal(POINTS) * rms / np.sqrt(2)) for _ in range(count)]


@cocotb.test()
async def fft_noise_dense(dut):
    """White noise at one sample per cycle."""
    rng = np.random.default_rng(11)
    errors, saturations = await run_frames(dut, noise_frames(rng, 6, 1500.0), 1.0, rng)
    check(dut, errors)
    assert not saturations, "saturation on white noise"


@cocotb.test()
async def fft_noise_sparse(dut):
    """White noise with random gaps in the valids."""
    rng = np.random.default_rng(12)
    errors, saturations = await run_frames(dut, noise_frames(rng, 5, 1500.0), 0.4, rng)
    check(dut, errors)
    assert not saturations, "saturation on white noise"


@cocotb.test()
async def fft_tones(dut):
    """Tones on and between bins, the largest just under full scale at the output."""
    rng = np.random.default_rng(13)
    n = np.arange(POINTS)
    frames = []
    for bin_position, amplitude in [(0.0, 500), (17.0, 2000), (-101.5, 1200), (64.0, 2040), (-3.25, 900)]:
        tone = amplitude * np.exp(2j * np.pi * bin_position * n / POINTS + 2j * np.pi * rng.random())
        frames.append(np.round(tone.real) + 1j * np.round(tone.imag))
    frames = [frames[0]] + frames + [frames[0]]
    errors, saturations = await run_frames(dut, frames, 1.0, rng)
    check(dut, errors)
    assert not saturations, "saturation below full scale"


@cocotb.test()
async def fft_overload(dut):
    """A tone past full scale saturates and raises the flag."""
    rng = np.random.default_rng(14)
    n = np.arange(POINTS)
    tone = 8000 * np.exp(2j * np.pi * 5 * n / POINTS)
    frames = [np.round(tone.real) + 1j * np.round(tone.imag)] * 4
    out, saturations = [], []
    await start(dut, 4 * POINTS + 2000, INPUTS)
    dut.frame_mark_i.value = 0
    cocotb.start_soon(collect(dut, out, saturations))
    await drive(dut, [np.real(f).astype(int) for f in frames], [np.imag(f).astype(int) for f in frames],
                [0, 1, 1, 0], rng, 1.0)
    for _ in range(100):
        await RisingEdge(dut.clk_i)
    assert saturations, "no saturation flag for an overloaded tone"
    peak = [b for k, b in out if k == 5]
    assert peak and all(abs(re) >= 32767 or abs(im) >= 32767 for re, im in peak), "bin 5 not at full scale"
