"""Restart weights of the timing tracker against the spread of the floating-point estimator."""

import numpy as np
import pytest

from model.bglmodel.channel import Channel
from model.bglmodel.receiver import matched_filter

SPS = 4
ESN0_DB = 6.0  # lowest specified Es/N0
HELD_SPREAD = 0.25  # samples, the extrapolation the weights assume
SYMBOLS = 40000
# estimate weight per roll-off for windows of 64, 128 and 256 symbols, as in the tracker
WEIGHTS = {0.05: (1 / 8, 1 / 8, 1 / 4), 0.10: (1 / 8, 1 / 2, 1 / 2), 0.20: (1 / 2, 1, 1), 0.35: (1, 1, 1)}


def window_spread(rolloff, window, seed=5):
    """Standard deviation in samples of the Oerder-Meyr estimate over windows of `window` symbols."""
    rng = np.random.default_rng(seed)
    labels = rng.integers(0, 4, SYMBOLS)
    channel = Channel(rolloff=rolloff, esn0_db=ESN0_DB, timing=0.3, level=1.0, seed=seed + 1000)
    x = channel.run(np.exp(0.5j * np.pi * labels), channel.sample_count(SYMBOLS - 20))
    power = np.abs(matched_filter(x, rolloff)) ** 2
    power = power[:len(power) // SPS * SPS].reshape(-1, SPS)[40:-40]
    line = (power[:, 0] - power[:, 2]) + 1j * (power[:, 3] - power[:, 1])
    blocks = line[:len(line) // window * window].reshape(-1, window).sum(axis=1)
    estimate = -np.angle(blocks) / (2 * np.pi) * SPS
    truth = -np.angle(line.sum()) / (2 * np.pi) * SPS
    return float(np.std((estimate - truth + 2) % SPS - 2))


@pytest.mark.parametrize("rolloff", sorted(WEIGHTS))
def test_restart_weights(rolloff):
    """Each weight is within a factor of two of held^2 / (held^2 + spread^2), at most one."""
    for window, weight in zip((64, 128, 256), WEIGHTS[rolloff]):
        spread = window_spread(rolloff, window)
        ideal = HELD_SPREAD ** 2 / (HELD_SPREAD ** 2 + spread ** 2)
        print(f"roll-off {rolloff:.2f}, window {window}: spread {spread:.3f} samples, "
              f"ideal weight {ideal:.3f}, weight {weight}")
        assert ideal / 2 <= weight <= min(2 * ideal, 1.0), f"window {window}: weight {weight}, ideal {ideal:.3f}"
