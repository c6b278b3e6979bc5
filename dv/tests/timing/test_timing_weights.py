"""Restart weights of the timing tracker against the spread of the floating-point estimator."""

import numpy as np
import pytest

from model.bglmodel.channel import Channel
from model.bglmodel.receiver import matched_filter, timing_envelope

SPS = 4
ESN0_DB = 6.0  # lowest specified Es/N0
HELD_SPREAD = 0.25  # samples, the extrapolation the weights assume
SYMBOLS = 40000
# estimate weight per roll-off for windows of 64, 128 and 256 symbols, as in the tracker
WEIGHTS = {0.05: (1 / 2, 1, 1), 0.10: (1 / 2, 1, 1), 0.20: (1 / 2, 1, 1), 0.35: (1, 1, 1)}
SQUARED_WEIGHTS = {0.05: (1 / 8, 1 / 8, 1 / 4), 0.10: (1 / 8, 1 / 2, 1 / 2)}  # with TIMING.squared


def window_spread(rolloff, window, seed=5, squared=False):
    """Standard deviation in samples of the spectral-line estimate over windows of `window` symbols,
    with the envelope that the estimator takes at this roll-off."""
    rng = np.random.default_rng(seed)
    labels = rng.integers(0, 4, SYMBOLS)
    channel = Channel(rolloff=rolloff, esn0_db=ESN0_DB, timing=0.3, level=1.0, seed=seed + 1000)
    x = channel.run(np.exp(0.5j * np.pi * labels), channel.sample_count(SYMBOLS - 20))
    power = timing_envelope(matched_filter(x, rolloff), rolloff, squared)
    power = power[:len(power) // SPS * SPS].reshape(-1, SPS)[40:-40]
    line = (power[:, 0] - power[:, 2]) + 1j * (power[:, 3] - power[:, 1])
    blocks = line[:len(line) // window * window].reshape(-1, window).sum(axis=1)
    estimate = -np.angle(blocks) / (2 * np.pi) * SPS
    truth = -np.angle(line.sum()) / (2 * np.pi) * SPS
    return float(np.std((estimate - truth + 2) % SPS - 2))


def check_weights(rolloff, weights, squared=False):
    for window, weight in zip((64, 128, 256), weights):
        spread = window_spread(rolloff, window, squared=squared)
        ideal = HELD_SPREAD ** 2 / (HELD_SPREAD ** 2 + spread ** 2)
        print(f"roll-off {rolloff:.2f}, window {window}: spread {spread:.3f} samples, "
              f"ideal weight {ideal:.3f}, weight {weight}")
        assert ideal / 2 <= weight <= min(2 * ideal, 1.0), f"window {window}: weight {weight}, ideal {ideal:.3f}"


@pytest.mark.parametrize("rolloff", sorted(WEIGHTS))
def test_restart_weights(rolloff):
    """Each weight is within a factor of two of held^2 / (held^2 + spread^2), at most one."""
    check_weights(rolloff, WEIGHTS[rolloff])


@pytest.mark.parametrize("rolloff", sorted(SQUARED_WEIGHTS))
def test_restart_weights_squared(rolloff):
    """As test_restart_weights for the weights that TIMING.squared selects, with the squared envelope."""
    check_weights(rolloff, SQUARED_WEIGHTS[rolloff], squared=True)


def line_estimates(envelope, window):
    """Estimates in samples over consecutive windows of the envelope's spectral line."""
    envelope = envelope[:len(envelope) // SPS * SPS].reshape(-1, SPS)[40:-40]
    line = (envelope[:, 0] - envelope[:, 2]) + 1j * (envelope[:, 3] - envelope[:, 1])
    count = len(line) // window
    return -np.angle(line[:count * window].reshape(count, window).sum(axis=1)) / (2 * np.pi) * SPS


@pytest.mark.parametrize("rolloff", [0.05, 0.10, 0.20])
def test_magnitude_envelope(rolloff):
    """At roll-off 0.05 to 0.20 the magnitude spreads less than the squared envelope at every window, and
    the approximation of the magnitude moves the line by less than 0.01 samples against the exact one."""
    rng = np.random.default_rng(7)
    for order, phase in ((2, 0.0), (4, 0.0), (4, 0.4), (8, 0.4)):
        labels = rng.integers(0, order, SYMBOLS)
        channel = Channel(rolloff=rolloff, esn0_db=ESN0_DB, timing=0.3, level=1.0, phase=phase, seed=order + 1000)
        y = matched_filter(channel.run(np.exp(2j * np.pi / order * labels), channel.sample_count(SYMBOLS - 20)),
                          rolloff)
        for window in (64, 128, 256):
            square = line_estimates(np.abs(y) ** 2, window)
            exact = line_estimates(np.abs(y), window)
            approximate = line_estimates(timing_envelope(y, rolloff), window)
            truth = float(np.angle(np.mean(np.exp(0.5j * np.pi * exact))) / (0.5 * np.pi))
            spreads = [float(np.sqrt(np.mean(((e - truth + 2) % SPS - 2) ** 2))) for e in (square, exact, approximate)]
            shift = float(np.mean((approximate - exact + 2) % SPS - 2))
            print(f"roll-off {rolloff:.2f}, {order}PSK, phase {phase}, window {window}: spread squared "
                  f"{spreads[0]:.3f}, magnitude {spreads[1]:.3f}, approximation {spreads[2]:.3f} samples, "
                  f"approximation shift {shift:+.4f}")
            assert spreads[2] < spreads[0], f"window {window}: the magnitude spreads more than the squared envelope"
            assert spreads[2] < 1.1 * spreads[1] + 0.01, f"window {window}: the approximation spreads more"
            assert abs(shift) < 0.01, f"window {window}: the approximation moves the line by {shift:.4f}"
