import numpy as np
import pytest

from model.bglmodel.channel import Channel
from model.bglmodel.receiver import matched_filter

SPS = 4
SEGMENTS = 8
ESN0_DB = 6.0  # lowest specified Es/N0
PPM = 4e-6  # samples per symbol slot per ppm
CLOCK_PPM = 50.0
SLOPE_LIMIT_PPM = CLOCK_PPM / 3  # three standard deviations inside the error of starting from zero
SYMBOLS = 60000
SEEDS = (5, 6, 7)
SPAN = 2048  # recommended slope span, symbols
WINDOWS = {0.05: 512, 0.10: 256, 0.20: 256, 0.35: 128}  # recommended block length per roll-off


def full_window_estimates(rolloff, window, seed):
    """Unwrapped estimates over sliding windows of `window` symbols, one per segment, and the true rate."""
    rng = np.random.default_rng(seed)
    labels = rng.integers(0, 4, SYMBOLS)
    channel = Channel(rolloff=rolloff, esn0_db=ESN0_DB, clock_ppm=CLOCK_PPM, timing=0.3, level=1.0,
                      seed=seed + 1000)
    x = channel.run(np.exp(0.5j * np.pi * labels), channel.sample_count(SYMBOLS - 20))
    power = np.abs(matched_filter(x, rolloff)) ** 2
    power = power[:len(power) // SPS * SPS].reshape(-1, SPS)[40:-40]
    line = (power[:, 0] - power[:, 2]) + 1j * (power[:, 3] - power[:, 1])
    segment = window // SEGMENTS
    sums = line[:len(line) // segment * segment].reshape(-1, segment).sum(axis=1)
    windows = np.convolve(sums, np.ones(SEGMENTS))[SEGMENTS - 1:len(sums)]
    estimates = np.unwrap(-np.angle(windows) / (2 * np.pi) * SPS, period=SPS)
    k = np.arange(100, SYMBOLS - 100)
    rate = float(np.mean(np.diff(channel.sample_of_symbol(k)))) - SPS
    return estimates, rate


def slope_errors(estimates, rate, segment, span):
    """Errors in ppm of the mean of the second span's estimates less the first's, over the span."""
    half = span // segment
    starts = range(0, len(estimates) - 2 * half, max(half // 4, 1))
    slopes = np.array([(estimates[a + half:a + 2 * half].mean() - estimates[a:a + half].mean()) / span
                       for a in starts])
    return (slopes - rate) / PPM


def two_point_errors(estimates, rate, segment, span):
    """Errors in ppm of the slope between two estimates a span apart."""
    step = span // segment
    starts = range(0, len(estimates) - step, max(step // 8, 1))
    slopes = np.array([(estimates[a + step] - estimates[a]) / span for a in starts])
    return (slopes - rate) / PPM


def rms(errors):
    return float(np.sqrt(np.mean(errors ** 2)))


@pytest.mark.parametrize("rolloff", sorted(WINDOWS))
def test_cold_slope_spread(rolloff):
    """The slope at the recommended span stays within a third of the clock offset (RMS)."""
    window, span = WINDOWS[rolloff], SPAN
    segment = window // SEGMENTS
    spreads, errors, short, two_point = [], [], [], []
    for seed in SEEDS:
        estimates, rate = full_window_estimates(rolloff, window, seed)
        k = np.arange(len(estimates))
        spreads.append(np.std(estimates - np.polyval(np.polyfit(k, estimates, 1), k)))
        errors.append(slope_errors(estimates, rate, segment, span))
        short.append(slope_errors(estimates, rate, segment, span // 2))
        # two estimates that land with the slope over the recommended span
        two_point.append(two_point_errors(estimates, rate, segment, 2 * span))
    spread = float(np.mean(spreads))
    errors, short, two_point = np.concatenate(errors), np.concatenate(short), np.concatenate(two_point)
    predicted = {}
    for n in (span // 2, span, span * 2):
        ratio = segment / n
        predicted[n] = 4 * spread * np.sqrt(ratio * (1 - 3.9375 * ratio)) / n / PPM
    print(f"roll-off {rolloff:.2f}, window {window}: spread {spread:.3f} samples; slope over {span}: "
          f"{rms(errors):.1f} ppm RMS, largest {np.max(np.abs(errors)):.1f}; over {span // 2}: "
          f"{rms(short):.1f} ppm RMS, largest {np.max(np.abs(short)):.1f}; two estimates {2 * span} apart: "
          f"{rms(two_point):.1f} ppm RMS; predicted "
          + ", ".join(f"{v:.1f} ppm over {n}" for n, v in predicted.items()))
    assert rms(errors) <= SLOPE_LIMIT_PPM, f"slope spread {rms(errors):.1f} ppm over {span} symbols"
