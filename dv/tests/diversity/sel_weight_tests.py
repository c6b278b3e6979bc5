import random

import cocotb
import numpy as np

from model.bglmodel import receiver as rx
from model.bglmodel import selector as sm
from model.bglmodel import transaction as tx
from sel_tests import predict, run_streams, usable

SEED = cocotb.RANDOM_SEED

TIMEOUT = 128
SPACING = 8  # cycles per byte
CODE = (120, 16, 1, 4)  # n, p, m, D
AGC_SYMBOLS = 32


def agc(r):
    """Each symbol scaled by the RMS of the 32 symbols up to it, to magnitude 8192, as a fast AGC does."""
    power = np.convolve(np.abs(r) ** 2, np.ones(AGC_SYMBOLS) / AGC_SYMBOLS)[:len(r)]
    power[:AGC_SYMBOLS] = np.mean(np.abs(r[:AGC_SYMBOLS]) ** 2)
    return r / np.sqrt(power) * 8192


def path_bytes(sent, modulations, esn0_db, gains, restarts, rng):
    """Per burst the (data, erased, reliability) of each byte as a path delivers it: symbols through AWGN
    with the signal scaled by gains, the AGC, hard decisions, and the reliability codes of the floating-
    point model with the running estimate carried from burst to burst and restarted before the bursts in
    restarts."""
    quality = rx.RunningQuality()
    out = []
    for index, (payload, modulation) in enumerate(zip(sent, modulations)):
        bits = tx.bits_per_symbol(modulation)
        order = 2 ** bits
        count = -(-8 * len(payload) // bits)
        points = rng.integers(0, order, count)
        sigma = np.sqrt(0.5 / 10 ** (esn0_db / 10))
        r = gains[index] * np.exp(2j * np.pi * points / order)
        r = agc(r + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count)))
        if index in restarts:
            quality.restart()
        codes = rx.weighted_reliabilities(r, [modulation] * count, quality=quality)
        wrong = np.round(np.angle(r) / (2 * np.pi / order)).astype(int) % order != points
        values = []
        for i, data in enumerate(payload):
            first, last = 8 * i // bits, (8 * i + 7) // bits
            bad = bool(wrong[first:last + 1].any())
            values.append((data ^ (1 + int(rng.integers(255))) if bad else data, 0,
                           int(codes[first:last + 1].min())))
        out.append(values)
    return out


def copy(desc, start, values, spacing=SPACING):
    tokens = [(start, sm.Token(sm.START, desc))]
    t = start
    for data, erased, reliability in values:
        t += spacing
        tokens.append((t, sm.Token(sm.BYTE, desc, data, erased, reliability)))
    tokens.append((t + 1, sm.Token(sm.END, desc)))
    tokens.append((t + 20, sm.Token(sm.CLEAN, desc)))
    return tokens, t + 20


@cocotb.test()
async def weighted_fade_restart_code_change(dut):
    """Bursts whose bytes carry the floating-point model's weighted reliabilities: both paths at 9 dB,
    path 0 fading by 6 dB over half of the bursts without any erasure, path 0's estimate restarted
    before burst 6 (neutral weight for its first 64 symbols), and QPSK changing to 8PSK at burst 8. The
    selector's output is checked token by token against the selector model, the selected copy has
    fewer wrong bytes than either path, and in the faded bursts most bytes come from path 1."""
    rng = np.random.default_rng(SEED + 7)
    n, p, m, d = CODE
    bursts = 12
    modulations = [tx.MOD_QPSK] * 8 + [tx.MOD_8PSK] * 4
    faded = {1, 3, 5, 7, 9, 11}
    sent = [[int(v) for v in rng.integers(0, 256, m * n)] for _ in range(bursts)]
    gains = [np.full(-(-8 * m * n // tx.bits_per_symbol(mod)), 1.0) for mod in modulations]
    for index in faded:
        half = len(gains[index]) // 2
        gains[index][half // 2:half // 2 + half] = 10 ** (-6 / 20)
    paths = [path_bytes(sent, modulations, 9.0, gains, {6}, rng),
             path_bytes(sent, modulations, 9.0, [np.ones_like(g) for g in gains], set(), rng)]

    streams = [[], []]
    t = 0
    for index in range(bursts):
        desc = sm.Desc(index // d, index % d, n, p, m, d, modulations[index])
        for path in range(2):
            tokens, end = copy(desc, t + 5 * path, paths[path][index])
            streams[path] += tokens
        t = end + 40
    model, expected = predict(streams, TIMEOUT)
    assert usable(model, expected), "stimulus: the model cannot call every decision"
    await run_streams(dut, streams, expected, TIMEOUT, SEED)

    wrong = [0, 0, 0]
    from_path1 = {True: [0, 0], False: [0, 0]}
    for index in range(bursts):
        for a, b, data in zip(paths[0][index], paths[1][index], sent[index]):
            first = sm.better(sm.Token(sm.BYTE, data=a[0], erased=a[1], reliability=a[2]),
                              sm.Token(sm.BYTE, data=b[0], erased=b[1], reliability=b[2]))
            chosen = a if first else b
            wrong[0] += a[0] != data
            wrong[1] += b[0] != data
            wrong[2] += chosen[0] != data
            from_path1[index in faded][0] += not first
            from_path1[index in faded][1] += 1
    share = {key: value[0] / value[1] for key, value in from_path1.items()}
    dut._log.info("wrong bytes: path 0 %d, path 1 %d, selected %d; share from path 1: faded bursts %.2f, "
                  "others %.2f", *wrong, share[True], share[False])
    assert wrong[2] < min(wrong[0], wrong[1]), f"selected {wrong[2]} wrong bytes, paths {wrong[:2]}"
    assert share[True] > share[False] + 0.15, f"share from path 1 {share}"
