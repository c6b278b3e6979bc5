import numpy as np

from model.bglmodel import receiver as rx
from model.bglmodel import transaction as tx


def psk_symbols(modulation, count, esn0_db, rng, gains=None, points=None):
    order = 2 ** tx.bits_per_symbol(modulation)
    points = rng.integers(0, order, count) if points is None else points
    gains = np.ones(count) if gains is None else gains
    sigma = np.sqrt(0.5 / 10 ** (esn0_db / 10))
    noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return points, gains * np.exp(2j * np.pi * points / order) + noise


def decisions(r, modulation):
    order = 2 ** tx.bits_per_symbol(modulation)
    return np.round(np.angle(r) / (2 * np.pi / order)).astype(int) % order


def test_running_quality_tracks_esn0():
    """The running estimate reads Es/N0 within 0.5 dB at the working points, whatever the scale."""
    rng = np.random.default_rng(1)
    for modulation, esn0_db in ((tx.MOD_BPSK, 6.0), (tx.MOD_QPSK, 10.0), (tx.MOD_8PSK, 16.0)):
        _, r = psk_symbols(modulation, 6000, esn0_db, rng)
        order = 2 ** tx.bits_per_symbol(modulation)
        readings = []
        for scale in (1.0, 5000.0):
            quality = rx.RunningQuality()
            values = []
            for value in r * scale:
                error = np.angle(value) - np.round(np.angle(value) / (2 * np.pi / order)) * (2 * np.pi / order)
                quality.update(abs(value), error)
                values.append(10 * np.log10(quality.esn0()))
            readings.append(np.mean(values[200:]))
        assert abs(readings[0] - readings[1]) < 1e-6
        assert abs(readings[0] - esn0_db) < 0.5, f"{modulation}: {readings[0]:.2f} dB at {esn0_db} dB"


def test_reliability_code_scale():
    assert rx.reliability_code(1.0) == 128
    assert rx.reliability_code(2.0) == 136
    assert rx.reliability_code(0.5) == 120
    assert rx.reliability_code(0.0) == 0
    assert rx.reliability_code(2.0 ** 20) == 255


def test_neutral_weight_before_fill():
    """The first 64 symbols after a restart are weighted with the neutral weight of 10 dB at magnitude 8192."""
    quality = rx.RunningQuality()
    for _ in range(63):
        quality.update(8000.0, 0.01)
        assert quality.weight() == rx.neutral_weight()
    quality.update(8000.0, 0.01)
    assert quality.filled and quality.weight() != rx.neutral_weight()


def test_selection_by_likelihood_beats_the_better_path():
    """Byte choice by the larger weighted reliability beats the better path alone where the choice by
    raw distance after the AGC does not (QPSK at 6 and 10 dB), and follows a 6 dB fade of one path."""
    rng = np.random.default_rng(3)
    count = 16000
    modulation = tx.MOD_QPSK
    for esn0, gains in (((6.0, 10.0), (None, None)),
                        ((14.0, 8.0), (np.where((np.arange(count) // 500) % 4 == 1, 0.5, 1.0), None))):
        points = rng.integers(0, 4, count)
        copies = []
        for path in range(2):
            sent, r = psk_symbols(modulation, count, esn0[path], rng, gains[path], points)
            r = r / np.sqrt(np.mean(np.abs(r) ** 2)) * 8192  # the AGC
            codes = rx.weighted_reliabilities(r, [modulation] * count)
            wrong = (decisions(r, modulation) != sent).reshape(-1, 4).any(axis=1)
            raw = (np.abs(r) * np.sin(np.pi / 4 - np.abs(np.angle(r) - np.round(np.angle(r) / (np.pi / 2))
                                                         * (np.pi / 2)))).reshape(-1, 4).min(axis=1)
            copies.append((wrong, codes.reshape(-1, 4).min(axis=1), raw))
        better = min(copies[0][0].sum(), copies[1][0].sum())
        weighted = np.where(copies[0][1] >= copies[1][1], copies[0][0], copies[1][0]).sum()
        raw = np.where(copies[0][2] >= copies[1][2], copies[0][0], copies[1][0]).sum()
        assert weighted < better, f"{esn0}: weighted choice {weighted}, better path {better}, raw choice {raw}"


def test_byte_reliabilities_take_the_lowest_symbol():
    codes = np.arange(24)[::-1]
    assert list(rx.byte_reliabilities(codes, tx.MOD_QPSK, 6)) == [20, 16, 12, 8, 4, 0]
    # 8PSK bytes straddle symbols: byte 0 is symbols 0 to 2, byte 1 symbols 2 to 5
    assert list(rx.byte_reliabilities(codes, tx.MOD_8PSK, 3)) == [21, 18, 16]


def test_first_payload_weighted_with_the_filled_estimate():
    """With the UW and header summed, the first payload bytes carry the path's own weight, which does
    not depend on the symbol scale, and not the neutral weight, which does."""
    rng = np.random.default_rng(4)
    size = 16
    lead = tx.UW_LENGTH + tx.HEADER_SYMBOLS
    count = lead + tx.payload_symbol_count(size, tx.MOD_QPSK)
    # BPSK points (0 and pi) in the UW and header, QPSK in the payload
    points = np.concatenate([2 * rng.integers(0, 2, lead), rng.integers(0, 4, count - lead)])
    _, r = psk_symbols(tx.MOD_QPSK, count, 25.0, rng, points=points)
    readings = [rx.payload_byte_reliabilities(r * scale, tx.MOD_QPSK, tx.MOD_QPSK, size, 0) for scale in (500, 8192)]
    assert np.array_equal(readings[0], readings[1])
    neutral = rx.byte_reliabilities(rx.weighted_reliabilities(r[-64:] * 8192, [tx.MOD_QPSK] * 64), tx.MOD_QPSK, size)
    # 25 dB against the neutral 10 dB is about 8 log2(30) = 39 codes
    assert np.all(readings[1] - neutral > 30), f"{readings[1]} against {neutral}"
