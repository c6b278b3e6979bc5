"""Fixed-point model of the root-raised-cosine matched filter.

The 65 taps at four samples per symbol are scaled so that their squares sum to
1/4, then rounded to Q0.15. For a pulse-shaped PSK input of RMS A, the output
at the symbol instants has magnitude A, and white noise loses 6 dB.
"""

import numpy as np

from fixed_point import round_sat

TAPS = 65
SAMPLES_PER_SYMBOL = 4
ROLLOFFS = {0: 0.05, 1: 0.10, 2: 0.20, 3: 0.35}


def rrc_taps(alpha, taps=TAPS, sps=SAMPLES_PER_SYMBOL):
    """Floating-point root-raised-cosine taps (peak 1 - alpha + 4 alpha / pi)."""
    t = (np.arange(taps) - (taps - 1) / 2) / sps
    h = np.empty(taps)
    for i, tt in enumerate(t):
        if tt == 0:
            h[i] = 1 - alpha + 4 * alpha / np.pi
        elif np.isclose(abs(4 * alpha * tt), 1.0):
            h[i] = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                         + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
        else:
            h[i] = ((np.sin(np.pi * tt * (1 - alpha)) + 4 * alpha * tt * np.cos(np.pi * tt * (1 + alpha)))
                    / (np.pi * tt * (1 - (4 * alpha * tt) ** 2)))
    return h


def coefficients(code):
    """Q0.15 integer taps of roll-off code 0..3 (rolloff_e)."""
    h = rrc_taps(ROLLOFFS[code])
    h = h / (2 * np.sqrt(np.sum(h * h)))
    return [int(v) for v in np.round(h * (1 << 15))]


def filter_rail(samples, coeffs):
    """Integer outputs y[n] = round_sat(sum c[k] x[n-k] / 2^15), from n = TAPS - 1 on.

    Returns a list aligned with samples; entries before the window fills are None.
    """
    x = np.asarray(samples, dtype=np.int64)
    acc = np.convolve(x, np.asarray(coeffs, dtype=np.int64))[: len(x)]
    out = [None] * len(x)
    for n in range(TAPS - 1, len(x)):
        out[n] = round_sat(int(acc[n]), 15, 16)[0]
    return out


def widen_tag(blocked):
    """Output n is blocked if any of inputs n-64..n was, or the window is not full."""
    out = []
    last = -(10**9)
    for n, flag in enumerate(blocked):
        if flag:
            last = n
        out.append(n < TAPS - 1 or n - last < TAPS)
    return out
