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


def test_mirror_dc_gears():
    """A constant offset at the ingest input: with the start-up gears under 0.01 of it is left after 100
    samples, against over 0.9 at shift 14 without them. A later jump of the offset decays to 1/e after
    2^dc_shift samples, so the gears have reached the register's shift."""
    offset, jump = 300 - 200j, 100 + 50j
    x = np.full(40000, offset)
    x[20000:] += jump
    for gears, shift in ((False, 14), (True, 14), (True, 10)):
        estimate = []
        rx.path_ingest(x, rx.PathSettings(dc_gears=gears, dc_shift=shift), trace=estimate)
        residual = np.abs(x - np.array(estimate))
        if not gears:
            assert residual[100] > 0.9 * abs(offset)
            continue
        assert residual[100] < 0.01 * abs(offset), f"gears at shift {shift}: {residual[100]:.2f} LSB left"
        decay = residual[20000 + (1 << shift)] / abs(jump)
        assert abs(decay - math.exp(-1)) < 0.005, f"gears at shift {shift}: {decay:.4f} of the jump left"


def dc_bursts(frequency):
    """QPSK bursts of RS(48,32) at 20 dB over an offset of (60, -40) LSB: samples, offset, signal RMS."""
    rng = np.random.default_rng(3)
    schedule = tx.build_schedule([(tx.Code(48, 16, 2, 2), tx.MOD_QPSK)] * 12, rng)
    channel = chm.Channel(rolloff=0.20, esn0_db=20.0, frequency=frequency, clock_ppm=50.0, phase=0.7,
                          timing=0.37, level=400.0, seed=3)
    clean = channel.run(tx.k_to_complex(schedule.symbols_k()))
    re, im, _ = chm.quantize(clean)
    return re + 60, im - 40, 60 - 40j, float(np.sqrt(np.mean(np.abs(clean) ** 2)))


def test_mirror_dc_decisions():
    """The bursts of dc_bursts with the carrier at -3e-5 Rs. With the gears alone the estimate learns the
    signal's own mean (over 0.015 of the RMS on average over the second half). With the decision steps
    its error there has a mean under 0.005 and an RMS under 0.015 of the RMS, and the steps start after
    the carrier lock."""
    re, im, offset, rms = dc_bursts(-3e-5)
    errors = {}
    for decisions in (False, True):
        mirror = rx.PathMirror(rx.PathSettings(dc_gears=True, dc_decisions=decisions))
        mirror.run(re, im)
        late = mirror.log["dc"][len(re) // 2:] - offset
        errors[decisions] = (abs(np.mean(late)) / rms, math.sqrt(np.mean(np.abs(late) ** 2)) / rms)
    steps, timing, carrier = mirror.log["dc_decisions"], mirror.log["timing"], mirror.log["carrier"]
    assert errors[False][0] > 0.015, f"without the steps the estimate is only {errors[False][0]:.4f} off"
    assert errors[True][0] < 0.005 and errors[True][1] < 0.015, f"with the steps mean and RMS {errors[True]}"
    assert carrier.lock is not None and len(steps.at) > 0
    assert steps.starts[0] > timing.strobes[carrier.lock] - (rx.MF_TAPS - 1) // 2


def test_mirror_dc_decisions_gate():
    """The bursts of dc_bursts with the carrier at the window edge (2^23 FCW): the steps follow the lock
    and not the frequency, so they start after the carrier lock, drop the gear once, and leave the estimate
    as close to the offset as at DC. With the carrier at -3e-5 Rs and a DC loop shift of 0 no step is
    taken."""
    re, im, offset, rms = dc_bursts(0.0078125)
    mirror = rx.PathMirror(rx.PathSettings(dc_gears=True, dc_decisions=True))
    mirror.run(re, im)
    steps, timing, carrier = mirror.log["dc_decisions"], mirror.log["timing"], mirror.log["carrier"]
    assert abs(mirror.log["fcw"]) >= 1 << 20
    assert carrier.lock is not None and len(steps.at) > 0
    assert steps.starts[0] > timing.strobes[carrier.lock] - (rx.MF_TAPS - 1) // 2
    assert len(steps.starts) == 1
    late = mirror.log["dc"][len(re) // 2:] - offset
    mean, spread = abs(np.mean(late)) / rms, math.sqrt(np.mean(np.abs(late) ** 2)) / rms
    assert mean < 0.005 and spread < 0.015, f"at the window edge mean and RMS {mean:.4f} and {spread:.4f}"

    re, im, _, _ = dc_bursts(-3e-5)
    held = rx.PathMirror(rx.PathSettings(dc_shift=0, dc_gears=True, dc_decisions=True))
    held.run(re, im)
    assert len(held.log["dc_decisions"].at) == 0 and held.log["passes"] == 1
    assert np.all(held.log["dc"] == 0)


def test_mirror_dc_decisions_burst_lines():
    """The bursts of dc_bursts (544 symbols from UW to UW) with the carrier on the first and the fifth
    burst-rate line, 1/544 and 5/544 Rs. The repeated UW and header put a mean at DC there as they do with
    the carrier at DC, so with the gears alone the estimate is over 0.01 of the RMS off on average over the
    second half. With the decision steps its error there has a mean under 0.005 and an RMS under 0.015 of
    the RMS. The fifth line also checks the phase of the steps: a direction taken with the derotator phase
    of a sample 74 samples after the symbol's centre would be 1.07 rad off there."""
    burst = tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(96, tx.MOD_QPSK)
    for line in (1, 5):
        re, im, offset, rms = dc_bursts(line / burst)
        errors = {}
        for decisions in (False, True):
            mirror = rx.PathMirror(rx.PathSettings(dc_gears=True, dc_decisions=decisions))
            mirror.run(re, im)
            late = mirror.log["dc"][len(re) // 2:] - offset
            errors[decisions] = (abs(np.mean(late)) / rms, math.sqrt(np.mean(np.abs(late) ** 2)) / rms)
        assert errors[False][0] > 0.01, f"line {line}: without the steps the estimate is {errors[False][0]:.4f} off"
        assert errors[True][0] < 0.005 and errors[True][1] < 0.015, \
            f"line {line}/{burst} Rs: with the steps mean and RMS {errors[True][0]:.4f} and {errors[True][1]:.4f}"
