from dataclasses import dataclass, field

import numpy as np

from . import transaction as tx
from .channel import SAMPLES_PER_SYMBOL, rrc_taps

FFT_LENGTH = 256
FRAME_SYMBOLS = 64
MF_TAPS = 65


def wrap(x, period):
    """Wrap into [-period/2, period/2)."""
    return (np.asarray(x) + period / 2) % period - period / 2


# MATCHED FILTER
def matched_filter(x, rolloff, taps=MF_TAPS):
    """RRC matched filter, output aligned with its input (group delay removed)."""
    h = rrc_taps(rolloff, taps)
    delay = (taps - 1) // 2
    return np.convolve(x, h)[delay:delay + len(x)]


def derotate(x, frequency, phase=0.0, first_sample=0):
    """Remove a carrier of frequency cycles per symbol."""
    n = np.arange(first_sample, first_sample + len(x), dtype=float)
    return x * np.exp(-1j * (2 * np.pi * frequency / SAMPLES_PER_SYMBOL * n + phase))


# FREQUENCY SEARCH
@dataclass
class FrequencyEstimate:
    frequency: float  # cycles per symbol
    peak_over_mean: float
    bin: int
    spectrum: np.ndarray


def search_bins(power):
    """Bins of +-Rs/8 in the M-th power domain, as signed indices."""
    half = 8 * power
    return np.arange(-half, half + 1)


def frequency_search(y, power, frames, first_sample=0, window=None):
    """Non-coherent M-th power FFT search on matched-filter output at 4 samples/symbol.

    window limits the searched bins to +-window (in bins) around 0, for the
    narrow search; the default is the whole +-Rs/8.
    """
    z = y / np.sqrt(np.mean(np.abs(y) ** 2))
    z = z[first_sample:first_sample + frames * FFT_LENGTH] ** power
    spectrum = np.zeros(FFT_LENGTH)
    for frame in range(frames):
        spectrum += np.abs(np.fft.fft(z[frame * FFT_LENGTH:(frame + 1) * FFT_LENGTH])) ** 2
    bins = search_bins(power)
    if window is not None:
        bins = bins[np.abs(bins) <= window]
    values = spectrum[bins % FFT_LENGTH]
    best = bins[int(np.argmax(values))]
    left, centre, right = (spectrum[(best + d) % FFT_LENGTH] for d in (-1, 0, 1))
    denominator = left - 2 * centre + right
    delta = 0.0 if denominator == 0 else 0.5 * (left - right) / denominator
    cycles_per_sample = (best + delta) / FFT_LENGTH / power
    return FrequencyEstimate(cycles_per_sample * SAMPLES_PER_SYMBOL, centre / np.mean(values), int(best),
                             spectrum)


# BLIND TIMING
def timing_segments(y, segment_symbols):
    """Oerder-Meyr segment sums of |y|^2 e^(-j pi n / 2), n counted from sample 0."""
    samples = segment_symbols * SAMPLES_PER_SYMBOL
    count = len(y) // samples
    n = np.arange(count * samples)
    terms = np.abs(y[:count * samples]) ** 2 * np.exp(-1j * np.pi / 2 * n)
    return terms.reshape(count, samples).sum(axis=1)


def oerder_meyr(y):
    """Symbol instant as a fraction of a symbol in [-0.5, 0.5), sample 0 is 0."""
    return float(-np.angle(timing_segments(y, len(y) // SAMPLES_PER_SYMBOL)[0]) / (2 * np.pi))


@dataclass
class TimingTracker:
    """Sliding-window Oerder-Meyr with unwrap and a two-gear phase and rate tracker.

    The window expands from 64 symbols to block after a restart; estimates
    come every block/8 symbols and are applied from the next segment on.
    """

    block: int = 256
    acq_gain: tuple = (1.0, 0.5)
    track_gain: tuple = (0.25, 0.02)
    acq_estimates: int = 4

    def run(self, y):
        segment = self.block // 8
        sums = timing_segments(y, segment)
        first = 64 // segment
        instants = []
        phase = None
        rate = 0.0
        estimates = 0
        previous = None
        for index in range(len(sums)):
            for k in range(segment):
                instants.append(phase + rate * k if phase is not None else np.nan)
            if phase is not None:
                phase += rate * segment
            used = min(index + 1, 8)
            if index + 1 < first:
                continue
            estimate = -np.angle(np.sum(sums[index + 1 - used:index + 1])) / (2 * np.pi)
            reference = previous if phase is None else phase
            if reference is not None:
                estimate = reference + wrap(estimate - reference, 1.0)
            previous = estimate
            if phase is None:
                phase = estimate
                continue
            alpha, beta = self.acq_gain if estimates < self.acq_estimates else self.track_gain
            residual = estimate - phase
            phase += alpha * residual
            rate += beta * residual / segment
            estimates += 1
        return np.array(instants)


def fill_instants(instants):
    """Fill the symbols before the first estimate with the first one."""
    instants = np.array(instants, dtype=float)
    valid = np.flatnonzero(~np.isnan(instants))
    if len(valid):
        instants[: valid[0]] = instants[valid[0]]
    return instants


# INTERPOLATOR
def farrow_cubic(y, position):
    """Cubic Lagrange interpolation of y at fractional sample positions."""
    position = np.asarray(position, dtype=float)
    base = np.floor(position).astype(np.int64)
    mu = position - base
    coefficients = (
        -mu * (mu - 1) * (mu - 2) / 6,
        (mu + 1) * (mu - 1) * (mu - 2) / 2,
        -(mu + 1) * mu * (mu - 2) / 2,
        (mu + 1) * mu * (mu - 1) / 6,
    )
    out = np.zeros(position.shape, dtype=complex)
    for offset, coefficient in zip((-1, 0, 1, 2), coefficients):
        index = np.clip(base + offset, 0, len(y) - 1)
        out += coefficient * y[index]
    return out


def strobe_positions(instants, first_symbol=0):
    """Sample position of symbol k: 4 (k + instant)."""
    k = np.arange(first_symbol, first_symbol + len(instants))
    return SAMPLES_PER_SYMBOL * (k + np.asarray(instants))


# CARRIER RECOVERY
def loop_gains(noise_bandwidth, damping=1 / np.sqrt(2), detector_gain=1.0):
    """Proportional and integral gains of a second-order loop for B_L T."""
    theta = noise_bandwidth / (damping + 1 / (4 * damping))
    scale = 1 + 2 * damping * theta + theta * theta
    return 4 * damping * theta / scale / detector_gain, 4 * theta * theta / scale / detector_gain


def mth_power_seed(r, power):
    """Feedforward phase: angle of the mean r e^(jM theta), divided by M."""
    return float(np.angle(np.sum(np.abs(r) * np.exp(1j * power * np.angle(r)))) / power)


@dataclass
class CarrierLoop:
    """Phase-domain decision-directed second-order loop with an M-th power seed."""

    acq_bandwidth: float = 0.02
    track_bandwidth: float = 0.005
    seed_symbols: int = 32
    lock_symbols: int = 32
    lock_threshold: float = 0.35  # mean |M e| in radians
    phase: float = 0.0
    integrator: float = 0.0
    locked: bool = False

    def seed(self, r, power):
        """Two seed blocks set the phase and the integrator."""
        block = self.seed_symbols
        first = mth_power_seed(r[:block], power)
        second = mth_power_seed(r[block:2 * block], power)
        step = wrap(second - first, 2 * np.pi / power)
        self.integrator = step / block
        # block estimates sit at the block centres; carry the second to the next symbol
        self.phase = second + step / 2
        self.locked = False
        self._errors = []
        return 2 * block

    def step(self, r, power):
        """Correct one symbol, update the loop, return the corrected phase."""
        theta = float(np.angle(r))
        corrected = wrap(theta - self.phase, 2 * np.pi)
        error = float(wrap(corrected, 2 * np.pi / power))
        self._errors.append(abs(power * error))
        if len(self._errors) > self.lock_symbols:
            self._errors.pop(0)
        if not self.locked and len(self._errors) == self.lock_symbols:
            self.locked = np.mean(self._errors) < self.lock_threshold
        kp, ki = loop_gains(self.track_bandwidth if self.locked else self.acq_bandwidth)
        self.integrator += ki * error
        self.phase += self.integrator + kp * error
        return corrected


# DEMAPPER
def decide(phase, modulation):
    """Nearest grid point k of the modulation's subset and the reliability.

    Reliability is the distance to the nearest decision boundary in radians.
    """
    step = 8 >> tx.bits_per_symbol(modulation)
    spacing = step * np.pi / 4
    index = np.round(np.asarray(phase) / spacing)
    k = (index.astype(np.int64) * step) % 8
    reliability = spacing / 2 - np.abs(np.asarray(phase) - index * spacing)
    return k, reliability


def m2m4_esn0(r):
    """M2M4 Es/N0 (linear) from the magnitudes of PSK symbols."""
    magnitude = np.abs(np.asarray(r))
    m2 = np.mean(magnitude ** 2)
    m4 = np.mean(magnitude ** 4)
    signal = np.sqrt(max(2 * m2 * m2 - m4, 0.0))
    noise = m2 - signal
    return np.inf if noise <= 0 else signal / noise


# UNIQUE WORD
def uw_correlation(r):
    """Non-coherent correlation of each 64-symbol window ending at k with the UW."""
    pattern = tx.uw_symbols()
    full = np.correlate(np.asarray(r, dtype=complex), pattern.astype(complex), mode="valid")
    return full  # index i covers symbols i .. i+63


def uw_rotation(correlation):
    """Rotation of the 8PSK grid in pi/4 steps from the correlation angle."""
    return int(np.round(np.angle(correlation) / (np.pi / 4))) % 8


# GENIE-AIDED SYMBOLS
def genie_symbols(x, channel, count, first_symbol=0):
    """Symbols from samples with the channel's own frequency, phase and timing.

    The carrier is removed at sample rate (slips and drift included), then the
    matched filter, then the cubic interpolator at the transmitted symbol
    instants.
    """
    phase = channel.carrier_phase(len(x))
    y = matched_filter(x * np.exp(-1j * phase), channel.rolloff)
    k = np.arange(first_symbol, first_symbol + count)
    r = farrow_cubic(y, channel.sample_of_symbol(k))
    return r / np.sqrt(np.mean(np.abs(r) ** 2))


# RECEIVER
@dataclass
class ReceivedBurst:
    first_symbol: int  # index into the receiver's symbol stream
    header: tx.Header | None
    payload: bytes | None
    erased: np.ndarray | None  # per payload byte
    rotation: int
    esn0_db: float | None


@dataclass
class Receiver:
    """Floating-point receiver from samples to bursts.

    Cold frequency search, derotation, matched filter, blind timing, cubic
    interpolation, M-th power seed and decision-directed loop with M taken
    from the framing (M_acq while hunting, previous M through the UW, 2 for
    the header, the header's modulation for the payload), hard decisions,
    UW correlation and header decoding.
    """

    rolloff: float = 0.20
    power: int = 4  # M_acq
    search_frames: int = 16
    timing_block: int = 256
    uw_threshold: float = 0.6  # fraction of the ideal correlation
    erase_reliability: float = 0.0
    carrier: CarrierLoop = field(default_factory=CarrierLoop)
    log: dict = field(default_factory=dict)

    def symbols(self, x):
        """Samples to interpolated symbols; returns (symbols, frequency estimate)."""
        search = frequency_search(matched_filter(x, 0.35), self.power, self.search_frames)
        y = matched_filter(derotate(x, search.frequency), self.rolloff)
        instants = fill_instants(TimingTracker(block=self.timing_block).run(y))
        positions = strobe_positions(instants)
        positions = positions[positions < len(y) - 2]
        r = farrow_cubic(y, positions)
        self.log.update(frequency=search.frequency, instants=instants)
        return r / np.sqrt(np.mean(np.abs(r) ** 2)), search

    def run(self, x):
        r, _ = self.symbols(x)
        return self.frame_sync(r)

    def frame_sync(self, r):
        """Carrier loop and framing over a symbol stream."""
        loop = self.carrier
        start = loop.seed(r, self.power)
        pattern = tx.uw_symbols()
        bursts = []
        history = np.zeros(tx.UW_LENGTH, dtype=complex)
        rotation = 0
        power = self.power
        k = start
        corrected_phases = np.zeros(len(r))
        hunting = True
        while k < len(r):
            if hunting:
                theta = loop.step(r[k], power)
                corrected_phases[k] = theta
                history = np.roll(history, -1)
                history[-1] = np.abs(r[k]) * np.exp(1j * theta)
                k += 1
                if k - start < tx.UW_LENGTH:
                    continue
                correlation = np.sum(pattern * history)
                if np.abs(correlation) < self.uw_threshold * np.sum(np.abs(history)):
                    continue
                rotation = uw_rotation(correlation)
                loop.phase += rotation * np.pi / 4
                hunting = False
                continue
            burst, k, power = self._burst(r, k, rotation, power, corrected_phases)
            if burst is None:
                hunting = True
                power = self.power
                start = k
                continue
            bursts.append(burst)
            if k + tx.UW_LENGTH > len(r):
                break
            # next UW with the payload's M; measure its rotation
            phases = np.array([loop.step(r[k + i], power) for i in range(tx.UW_LENGTH)])
            correlation = np.sum(pattern * np.abs(r[k:k + tx.UW_LENGTH]) * np.exp(1j * phases))
            k += tx.UW_LENGTH
            if np.abs(correlation) < self.uw_threshold * np.sum(np.abs(r[k - tx.UW_LENGTH:k])):
                hunting = True
                power = self.power
                start = k
                continue
            rotation = uw_rotation(correlation)
            loop.phase += rotation * np.pi / 4
        self.log["phases"] = corrected_phases
        return bursts

    def _burst(self, r, k, rotation, power, corrected_phases):
        """Header and payload after an accepted UW ending at k."""
        loop = self.carrier
        if k + tx.HEADER_SYMBOLS > len(r):
            return None, len(r), power
        phases = np.array([loop.step(r[k + i], 2) for i in range(tx.HEADER_SYMBOLS)])
        corrected_phases[k:k + tx.HEADER_SYMBOLS] = phases
        bits = [int(v) // 4 for v in decide(phases, tx.MOD_BPSK)[0]]
        header, _ = tx.decode_header_bits(bits)
        first = k - tx.UW_LENGTH
        k += tx.HEADER_SYMBOLS
        if header is None or not header.crc_ok() or not tx.header_fields_valid(header):
            return None, k, power
        size = header.m * header.n
        count = tx.payload_symbol_count(size, header.modulation)
        if k + count > len(r):
            return None, len(r), power
        order = 2 ** tx.bits_per_symbol(header.modulation)
        phases = np.array([loop.step(r[k + i], order) for i in range(count)])
        corrected_phases[k:k + count] = phases
        ks, reliability = decide(phases, header.modulation)
        payload = tx.k_to_payload(ks, header.modulation, size)
        symbol_erased = reliability < self.erase_reliability
        bit_erased = np.repeat(symbol_erased, tx.bits_per_symbol(header.modulation))[: 8 * size]
        erased = bit_erased.reshape(size, 8).any(axis=1)
        esn0 = m2m4_esn0(r[k:k + count])
        k += count
        return ReceivedBurst(first, header, payload, erased, rotation,
                             10 * np.log10(esn0) if np.isfinite(esn0) else None), k, order
