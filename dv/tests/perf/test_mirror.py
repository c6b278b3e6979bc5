"""Checks of the floating-point path receiver and the theory curves that the target measurements use."""

import math

import numpy as np
from scipy.special import erfc

from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import transaction as tx


def q_function(x):
    return 0.5 * erfc(x / math.sqrt(2))


def test_psk_ser_closed_forms():
    for esn0_db in (4.0, 8.0, 12.0):
        gamma = 10 ** (esn0_db / 10)
        q = q_function(math.sqrt(gamma))
        assert math.isclose(rx.psk_ser(4, esn0_db), 2 * q - q * q, rel_tol=1e-8)
        assert math.isclose(rx.psk_ser(2, esn0_db), q_function(math.sqrt(2 * gamma)), rel_tol=1e-8)
    # 8PSK near 1e-2 against the nearest-neighbour bound
    bound = 2 * q_function(math.sqrt(2 * 10 ** 1.355) * math.sin(math.pi / 8))
    assert abs(rx.psk_ser(8, 13.55) / bound - 1) < 0.01
    assert abs(rx.psk_ser(4, rx.psk_esn0_at(4, 1e-2)) - 1e-2) < 1e-8


def test_mirror_follows_the_channel():
    """Noise-free QPSK with 50 ppm and a carrier offset: after lock the mirror's symbols sit on the sent
    points to better than -30 dB, with no decision error."""
    rng = np.random.default_rng(5)
    ks = 2 * rng.integers(0, 4, 6000)
    channel = chm.Channel(rolloff=0.20, esn0_db=None, frequency=0.0078125, clock_ppm=50.0, phase=1.1,
                          timing=0.37, level=400.0)
    re, im, _ = chm.quantize(channel.run(tx.k_to_complex(ks)))
    mirror = rx.PathMirror()
    corrected = mirror.run(re, im)
    timing, carrier = mirror.log["timing"], mirror.log["carrier"]
    assert carrier.lock is not None
    # the matched filter puts a symbol peak 32 samples after its input sample
    position = timing.strobes - 2 + timing.applied % 1.0 - (rx.MF_TAPS - 1) // 2
    sent = np.round(channel.symbol_time(position)).astype(int)
    chosen = np.arange(carrier.lock + 500, len(corrected) - 50)
    chosen = chosen[(sent[chosen] >= 0) & (sent[chosen] < len(ks))]
    assert np.all(np.diff(sent[chosen]) == 1), "a symbol was lost or repeated"
    received = corrected[chosen] / np.sqrt(np.mean(np.abs(corrected[chosen]) ** 2))
    ideal = tx.k_to_complex(ks[sent[chosen]])
    best = min(np.mean(np.abs(received * np.exp(1j * r * np.pi / 2) - ideal) ** 2) for r in range(4))
    assert 10 * math.log10(best) < -30
