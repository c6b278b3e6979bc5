"""Reference of the line check: the angle of the lag-one autocorrelation of each block against the loop integrator,
and the readings of a cold search."""

from dataclasses import dataclass

import numpy as np

from acq_bench import SAMPLES_PER_SYMBOL
from model.bglmodel.channel import rrc_taps

BLOCK_SAMPLES = 4096
SKIP_SAMPLES = 128
QUARTER_SAMPLES = 512  # a cold search is read in quarters
HALF_QUARTERS = 4
SEARCH_MIN_QUARTERS = 5  # first reading of a cold search
ANGLE_TURN = 1 << 20  # search angles, 2*pi = 2**20
PHASE_TURN = 1 << 16  # 2*pi in phase units
FCW_PER_PHASE = 1 << 17  # integrator units per phase unit
SAMPLE_MAX = (1 << 15) - 1
OPERAND_SHIFT = 6  # the products take the samples rounded to 11 bits


@dataclass
class Step:
    """What the unit sees in one cycle."""

    valid: bool = False
    re: int = 0
    im: int = 0
    blocked: bool = False
    run: bool = True
    clear: bool = False
    search: bool = False


@dataclass
class Block:
    cycle: int  # cycle of the block's last counted sample
    sum: complex  # exact integer sum of y[n] conj(y[n-1])
    theta: float  # angle in phase units, 2*pi = 2**16
    search: bool = False  # a quarter of a cold search
    samples: int = BLOCK_SAMPLES  # counted samples in it


def scan(steps, seen=True):
    """Every whole block and every quarter of a cold search from a cycle list, with the blocks cut
    short by a clear dropped.

    A sample counts while run is high, it is not blocked and the first 128
    samples with run high after a clear (or reset) have passed. The blocked tag
    counts only once a valid sample has come without it since reset (seen). A
    product needs the sample before it to have counted as well. Both factors
    are the samples over 64, rounded half to even. A sample counted with search
    high that ends a quarter of 512 counted samples adds that quarter's sum.
    """
    found = []
    skip = 0
    count = 0
    total = 0
    previous = None  # the last valid sample, if it counted
    for cycle, step in enumerate(steps):
        if step.clear:
            skip, count, total, previous = 0, 0, 0, None
            continue
        if not step.valid:
            continue
        seen = seen or not step.blocked
        counted = step.run and not (step.blocked and seen) and skip == SKIP_SAMPLES
        if step.run and skip < SKIP_SAMPLES:
            skip += 1
        sample = complex(operand(step.re), operand(step.im))
        if counted and previous is not None:
            product = sample * previous.conjugate()
            total += int(product.real) + 1j * int(product.imag)
        previous = sample if counted else None
        if counted:
            count += 1
            if step.search and count % QUARTER_SAMPLES == 0:
                found.append(Block(cycle, total, phase_of(total), True, QUARTER_SAMPLES))
                total = 0
            elif count == BLOCK_SAMPLES:
                found.append(Block(cycle, total, phase_of(total)))
                total = 0
            count %= BLOCK_SAMPLES
    return found


def blocks(steps, seen=True):
    """Every whole block outside a cold search, each of which gets a verdict."""
    return [block for block in scan(steps, seen) if not block.search]


def search_quarters(steps, seen=True):
    return [block for block in scan(steps, seen) if block.search]


def signed_angle(angle):
    """A search angle (2*pi = 2**20) as a signed value."""
    angle %= ANGLE_TURN
    return angle - ANGLE_TURN if angle >= ANGLE_TURN // 2 else angle


def search_outputs(angles):
    """The reading after each quarter of a search, from the quarter angles so far: (valid, recent,
    early) with the halves as the mean of four quarter angles rounded down. The recent half is the
    last four quarters; the early half is the four before them, or the first four while fewer than
    eight quarters have been read."""
    outputs = []
    early = 0
    for taken in range(1, len(angles) + 1):
        history = [signed_angle(a) for a in angles[:taken]]
        recent = sum(history[-HALF_QUARTERS:]) // HALF_QUARTERS
        if taken >= 2 * HALF_QUARTERS:
            early = sum(history[-2 * HALF_QUARTERS:-HALF_QUARTERS]) // HALF_QUARTERS
        elif taken == HALF_QUARTERS:
            early = recent
        outputs.append((taken >= SEARCH_MIN_QUARTERS, recent % ANGLE_TURN, early % ANGLE_TURN))
    return outputs


def operand(value):
    """value / 2**6 rounded half to even, as Python's round does."""
    return round(value / (1 << OPERAND_SHIFT))


def phase_of(value):
    return float(np.angle(value)) * PHASE_TURN / (2 * np.pi)


def wrap_phase(value):
    return (value + PHASE_TURN / 2) % PHASE_TURN - PHASE_TURN / 2


def threshold(m_log2):
    """Rs/(2M) in phase units; an M of 0 acts as M = 2."""
    return 4096 >> max(m_log2, 1)


def distance(theta, integrator):
    """Angle less the integrator's expected angle, in phase units."""
    return wrap_phase(theta - integrator / FCW_PER_PHASE)


def verdict(theta, integrator, m_log2):
    return abs(distance(theta, integrator)) > threshold(m_log2)


def fcw_of(offset_rs):
    """Offset in FCW units, cycles per sample times 2**32."""
    return int(round(offset_rs / SAMPLES_PER_SYMBOL * 2.0 ** 32))


def mf_samples(rng, symbols, bits_per_symbol, esn0_db, offset_rs, rolloff, level):
    """Matched-filter output at four samples per symbol with the same roll-off at both ends.

    The offset is the residual left after derotation, applied before the
    receive filter. The output has an RMS of level and is rounded and clipped
    to the 16-bit rail.
    """
    order = 1 << bits_per_symbol
    points = np.exp(2j * np.pi * rng.integers(0, order, symbols) / order)
    upsampled = np.zeros(symbols * SAMPLES_PER_SYMBOL, complex)
    upsampled[::SAMPLES_PER_SYMBOL] = points
    taps = rrc_taps(rolloff)
    shaped = np.convolve(upsampled, taps, "same")
    n = np.arange(len(shaped))
    shaped *= np.exp(2j * np.pi * (offset_rs / SAMPLES_PER_SYMBOL * n + rng.random()))
    n0 = 10.0 ** (-esn0_db / 10.0)
    noise = np.sqrt(n0 / 2) * (rng.standard_normal(len(shaped)) + 1j * rng.standard_normal(len(shaped)))
    received = np.convolve(shaped + noise, taps, "same")
    received *= level / np.sqrt(np.mean(np.abs(received) ** 2))
    re = np.clip(np.round(received.real), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(int)
    im = np.clip(np.round(received.imag), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(int)
    return re, im


def tone(samples, angle, level):
    """A complex tone advancing by angle phase units per sample, rounded to integers."""
    phase = 2 * np.pi * angle / PHASE_TURN * np.arange(samples)
    return (np.round(level * np.cos(phase)).astype(int), np.round(level * np.sin(phase)).astype(int))
