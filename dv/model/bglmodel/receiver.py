from dataclasses import dataclass, field

import numpy as np
from scipy import integrate, optimize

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
MAGNITUDE_ROLLOFFS = (0.05, 0.10, 0.20)  # roll-offs whose timing line comes from |y| instead of |y|^2


def timing_envelope(y, rolloff, squared=False):
    """Envelope whose spectral line gives the timing: |y|^2, or at roll-off 0.05 to 0.20 the
    magnitude approximation max(a, 7/8 a + 1/2 b) of the larger and smaller rail magnitude.

    squared takes |y|^2 at every roll-off (TIMING.squared)."""
    y = np.asarray(y)
    if squared or rolloff not in MAGNITUDE_ROLLOFFS:
        return np.abs(y) ** 2
    larger = np.maximum(np.abs(y.real), np.abs(y.imag))
    smaller = np.minimum(np.abs(y.real), np.abs(y.imag))
    return np.maximum(larger, 7 / 8 * larger + smaller / 2)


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


# LIKELIHOOD
QUALITY_SPAN = 64  # symbols of the running estimate
WEIGHT_DELAY = 4  # symbol n is weighted with the estimate after symbol n - 4
NEUTRAL_ESN0 = 10.0  # linear Es/N0 of the weight used before the estimate has filled
NEUTRAL_MAGNITUDE = 8192.0


class RunningQuality:
    """Running means of the amplitude along the decided point and of the squared error across it.

    Plain means over the first 64 symbols after a restart, then a leak of 1/64 per symbol; blocked
    symbols are left out. The weight 2 A / sigma^2 turns a distance to the decision boundary into a
    log-likelihood ratio, and A^2 / (2 sigma^2) is Es/N0.
    """

    def __init__(self, span=QUALITY_SPAN):
        self.span = span
        self.restart()

    def restart(self):
        self.amplitude = 0.0
        self.energy = 0.0
        self.count = 0

    def update(self, magnitude, error):
        """One unblocked symbol: its magnitude and its angle to the decided point (radians)."""
        amplitude = magnitude * np.cos(error)
        energy = (magnitude * np.sin(error)) ** 2
        self.count += 1
        rate = 1.0 / min(self.count, self.span)
        self.amplitude += rate * (amplitude - self.amplitude)
        self.energy += rate * (energy - self.energy)

    @property
    def filled(self):
        return self.count >= self.span

    def esn0(self):
        return self.amplitude ** 2 / (2 * self.energy) if self.energy > 0 else np.inf

    def weight(self):
        if not self.filled:
            return neutral_weight()
        return 2 * self.amplitude / self.energy if self.energy > 0 else np.inf


def neutral_weight():
    """2 A / sigma^2 of a signal at Es/N0 10 dB whose symbols have magnitude 8192."""
    amplitude = NEUTRAL_MAGNITUDE * np.sqrt(NEUTRAL_ESN0 / (1 + NEUTRAL_ESN0))
    variance = NEUTRAL_MAGNITUDE ** 2 / (2 * (1 + NEUTRAL_ESN0))
    return 2 * amplitude / variance


def boundary_llr(distance, modulation, weight):
    """Log-likelihood ratio of the decision against the nearest point across the boundary, for a euclidean
    distance to the boundary, 2 d delta / sigma^2 with delta = A sin(pi/M)."""
    order = 2 ** tx.bits_per_symbol(modulation)
    return distance * np.sin(np.pi / order) * weight


def reliability_code(llr):
    """The token's 8-bit reliability: 128 + 8 log2 of the log-likelihood ratio, rounded and clipped."""
    llr = np.asarray(llr, dtype=float)
    with np.errstate(divide="ignore"):
        code = 128 + np.round(8 * np.log2(llr))
    return np.clip(np.nan_to_num(code, neginf=0, posinf=255), 0, 255).astype(int)


def weighted_reliabilities(r, modulations, blocked=None, quality=None):
    """Reliability codes of a symbol stream (complex, at any scale) with the running estimate carried
    through it; quality carries the estimate from a stream before, and is updated in place."""
    quality = quality if quality is not None else RunningQuality()
    r = np.asarray(r)
    blocked = np.zeros(len(r), bool) if blocked is None else np.asarray(blocked)
    weights = [quality.weight()] * WEIGHT_DELAY
    codes = np.zeros(len(r), dtype=int)
    for n, (value, modulation) in enumerate(zip(r, modulations)):
        step = 8 >> tx.bits_per_symbol(modulation)
        spacing = step * np.pi / 4
        error = np.angle(value) - np.round(np.angle(value) / spacing) * spacing
        distance = np.abs(value) * np.sin(spacing / 2 - abs(error))
        codes[n] = reliability_code(boundary_llr(distance, modulation, weights[-WEIGHT_DELAY]))
        if not blocked[n]:
            quality.update(np.abs(value), error)
        weights.append(quality.weight())
    return codes


def byte_reliabilities(codes, modulation, size):
    """Lowest code of the symbols under each of size payload bytes."""
    bits = tx.bits_per_symbol(modulation)
    first = 8 * np.arange(size) // bits
    last = (8 * np.arange(size) + 7) // bits
    codes = np.asarray(codes)
    return np.array([codes[a:b + 1].min() for a, b in zip(first, last)], dtype=int)


def section_modulations(previous, modulation, lead, payload_symbols):
    """Modulation each symbol is demapped with, from lead symbols before a UW to the end of its payload.

    The symbols before the UW and the UW itself run with the previous payload's modulation (or M_acq
    while hunting), the header with BPSK and the payload with the header's modulation.
    """
    return [previous] * (lead + tx.UW_LENGTH) + [tx.MOD_BPSK] * tx.HEADER_SYMBOLS + [modulation] * payload_symbols


def payload_byte_reliabilities(r, previous, modulation, size, lead, blocked=None):
    """Byte reliability codes of a payload whose UW starts lead symbols into r.

    The running estimate starts at r[0] and sums every unblocked symbol, the UW and header included,
    so it has filled before the payload whenever at least 64 unblocked symbols precede it.
    """
    count = tx.payload_symbol_count(size, modulation)
    modulations = section_modulations(previous, modulation, lead, count)
    span = len(modulations)
    codes = weighted_reliabilities(r[:span], modulations, None if blocked is None else blocked[:span])
    return byte_reliabilities(codes[span - count:], modulation, size)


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
    timing_squared: bool = False  # squared envelope at every roll-off
    uw_threshold: float = 0.6  # fraction of the ideal correlation
    erase_threshold: int = 0  # reliability code below which a symbol is erased
    carrier: CarrierLoop = field(default_factory=CarrierLoop)
    quality: RunningQuality = field(default_factory=RunningQuality)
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
        ks, _ = decide(phases, header.modulation)
        payload = tx.k_to_payload(ks, header.modulation, size)
        corrected = np.abs(r[k:k + count]) * np.exp(1j * phases)
        codes = weighted_reliabilities(corrected, [header.modulation] * count, quality=self.quality)
        symbol_erased = codes < self.erase_threshold
        bit_erased = np.repeat(symbol_erased, tx.bits_per_symbol(header.modulation))[: 8 * size]
        erased = bit_erased.reshape(size, 8).any(axis=1)
        esn0 = m2m4_esn0(r[k:k + count])
        k += count
        return ReceivedBurst(first, header, payload, erased, rotation,
                             10 * np.log10(esn0) if np.isfinite(esn0) else None), k, order


# PATH MIRROR
# Floating-point copy of one path from the ingest to the carrier loop, with
# the design's structure, gains and event timing but none of its word lengths,
# the reference of the error-vector target. Samples are counted from reset at
# the ingest output, which is also the matched-filter index, and symbols from
# the first interpolator strobe, which is also the design's seq.
MF_FLUSH_OUTPUTS = 64  # matched-filter outputs on the stale delay line, tagged blocked
SEARCH_FFT = 256
SEARCH_GUARD = 96
SEARCH_CLIP = 1023
SEARCH_DRAIN = 255 + 29 + 5 + 181  # last frame sample to done: FFT, peak, interpolation
SEARCH_POWER_LATENCY = 13  # normalization and squaring stages ahead of the FFT
FCW_LATENCY = 16  # done to the first derotator sample with the new FCW
ROLLOFF_LATENCY = 9  # done to the first matched-filter output with the new set
RESEED_LATENCY = 2  # done to the reseed pulse at carrier recovery
TIMING_LATENCY = 36  # last sample of a segment to the phase seen by the interpolator
ADVANCE_LATENCY = 9  # last sample of a symbol slot to its phase advance at the interpolator
ENVELOPE_LEAD = 1  # samples before the search's done whose envelope follows the new roll-off
INTERP_LATENCY = 12  # strobe sample to the symbol at carrier recovery
CARRIER_GEAR_LATENCY = 5  # symbols from the end of a lock window to the gear change
SEED_DELAY_SYMBOLS = 24
SEED_APPLY_SYMBOLS = 8
LOCK_WINDOW = 32
DC_GEAR_FIRST = 2
DC_GEAR_LAST = 15
DC_DECISION_GEAR = 10  # gear limit where the decision steps start
DC_DECISION_DELAY = 83  # samples from a symbol's centre sample step to its decision step
DC_DECISION_PHASE_DELAY = 74  # samples from a symbol's centre sample to the derotator's phase lead
DC_DECISION_PASSES = 6


def gain_value(mantissa, shift):
    return mantissa * 2.0 ** -shift


def path_mf_taps(rolloff):
    """Matched-filter taps before quantization: sum of squares 1/4, unity gain at the symbol peak."""
    return rrc_taps(rolloff, MF_TAPS) / 2


@dataclass
class PathSettings:
    """Register values that the mirror uses, as mantissa and shift pairs where they are gains."""

    rolloff: float = 0.20
    m_acq: int = 4
    base_fcw: int = 0
    search_frames: int = 16
    peak_threshold: float = 2.0
    agc_target: int = 8192
    agc_shift: int = 2
    dc_shift: int = 14
    dc_gears: bool = False  # DC loop start-up gears as the design runs them
    dc_decisions: bool = False  # decision-directed DC steps and their gate
    timing_block: int = 256
    timing_squared: bool = False  # squared envelope at every roll-off
    timing_acq_kp: tuple = (8, 3)
    timing_acq_ki: tuple = (0, 0)
    timing_track_kp: tuple = (8, 6)
    timing_track_ki: tuple = (8, 11)
    timing_rate_clamp_ppm: int = 64
    timing_rate_span: int = 1024  # symbols, the cold slope compares the means over two such spans
    carrier_acq_kp: tuple = (14, 8)
    carrier_acq_ki: tuple = (12, 13)
    carrier_track_kp: tuple = (14, 10)
    carrier_track_ki: tuple = (12, 17)
    seed_symbols: int = 16
    lock_threshold: float = 0.25


@dataclass
class DcDecisions:
    """Decision steps of the DC loop, each joining the sample step taken at input sample `at`."""

    at: np.ndarray  # input sample index, ascending
    direction: np.ndarray  # radians, the decided point's direction at the ingest input
    starts: np.ndarray  # input sample index of the step that drops the gear, the first one


def path_ingest(x, settings, decisions=None, trace=None):
    """DC loop and AGC on complex ADC samples; output in the AGC's units.

    The DC estimate steps by 2^-dc_shift of the DC-free sample with a delay
    of two samples. With dc_gears the shift of a step is min(gear, dc_shift),
    the gear starting at 2 and moving up one after 2^gear steps. Each of the
    decisions steps the estimate back by 4 A exp(j direction) 2^-shift, A the
    input RMS that the AGC gain gives, and a gear above 10 drops to 10 after
    the step at each of decisions.starts, which still takes the old shift. The AGC gain is 2^int(L) * (1 + frac(L)) and L
    steps by the normalised power error of the output eight samples back,
    clipped to [-4, 4) as in the design. A trace list receives the DC
    estimate of every sample.
    """
    target = min(settings.agc_target, 32767)
    msb = max(int(target).bit_length() - 1, 8)
    scale = 2.0 ** (-2 * msb)
    agc_mu = 2.0 ** -(settings.agc_shift + 7)
    x = np.asarray(x, dtype=complex)
    free = np.empty(len(x), dtype=complex)
    out = np.empty(len(x), dtype=complex)
    dc = 0j
    gear = DC_GEAR_FIRST if settings.dc_gears else DC_GEAR_LAST
    gear_steps = 0
    level = 0.0
    target_power = float(target) ** 2
    steps = {}
    starts = set()
    if decisions is not None and settings.dc_shift:
        for at, direction in zip(decisions.at, decisions.direction):
            steps[int(at)] = steps.get(int(at), 0j) + np.exp(1j * direction)
        starts = {int(at) for at in decisions.starts}
    for s in range(len(x)):
        free[s] = 8.0 * (x[s] - dc)
        gain = 2.0 ** np.floor(level) * (1.0 + level - np.floor(level))
        if s >= 1 and settings.dc_shift:
            mu = 2.0 ** -min(gear, settings.dc_shift)
            dc += mu * free[s - 1] / 8.0
            if s in steps:
                dc -= mu * 4.0 * target / (8.0 * gain) * steps[s]
            if s in starts and gear > DC_DECISION_GEAR:
                gear, gear_steps = DC_DECISION_GEAR, 0
            elif gear < DC_GEAR_LAST:
                gear_steps += 1
                if gear_steps == 1 << gear:
                    gear, gear_steps = gear + 1, 0
        if trace is not None:
            trace.append(dc)
        if s >= 8:
            y = out[s - 8]
            normal = min(max((target_power - (y.real * y.real + y.imag * y.imag)) * scale, -4.0), 4.0 - 2.0 ** -14)
            level = min(max(level + normal * agc_mu, -4.0), 12.0 - 2.0 ** -15)
        whole = np.floor(level)
        out[s] = free[s] * (2.0 ** whole * (1.0 + level - whole))
    return out


def path_derotate(x, fcw_before, fcw_after, switch):
    """NCO at fcw_before (FCW units) and fcw_after from sample switch on; sample 0 has phase 0."""
    increments = np.full(len(x), float(fcw_before))
    increments[switch:] = float(fcw_after)
    cycles = np.concatenate([[0.0], np.cumsum(increments[:-1])]) / 2.0**32
    return x * np.exp(-2j * np.pi * cycles)


def path_filter(x, rolloff_before, rolloff_after, switch):
    """Causal 65-tap matched filter, output n built from x[n-64..n]; the set changes at output switch."""
    first = np.convolve(x, path_mf_taps(rolloff_before))[:len(x)]
    second = np.convolve(x, path_mf_taps(rolloff_after))[:len(x)]
    return np.concatenate([first[:switch], second[switch:]])


@dataclass
class PathSearch:
    found: bool
    offset: int  # FCW units
    done: int  # matched-filter sample index of the done pulse
    ratio: float


def path_search(y, power, frames, threshold):
    """Cold search as the design runs it after reset, on the 0.35-filtered output y.

    The level exponent comes from the second block of 256 samples, the guard
    follows, and the frames start at the next multiple of 256 samples.
    """
    block = y[SEARCH_FFT:2 * SEARCH_FFT]
    total = float(np.sum(np.abs(block.real) + np.abs(block.imag)))
    exponent = int(min(max(np.floor(np.log2(max(total, 1.0))) - 8, 0), 15))
    first = -(-(2 * SEARCH_FFT + SEARCH_GUARD) // SEARCH_FFT) * SEARCH_FFT
    z = y[first:first + frames * SEARCH_FFT] * 2.0 ** (10 - exponent)
    # squaring stages drop 12, 8 and 8 LSBs: x^2/2^12, x^4/2^32, x^8/2^72
    drops = {2: 12, 4: 32, 8: 72}
    z = z ** power / 2.0 ** drops[power] * 4
    z = np.clip(z.real, -SEARCH_CLIP, SEARCH_CLIP) + 1j * np.clip(z.imag, -SEARCH_CLIP, SEARCH_CLIP)
    spectrum = np.zeros(SEARCH_FFT)
    for frame in range(frames):
        spectrum += np.abs(np.fft.fft(z[frame * SEARCH_FFT:(frame + 1) * SEARCH_FFT])) ** 2
    bins = np.arange(-8 * power, 8 * power + 1)
    values = spectrum[bins % SEARCH_FFT]
    best = int(bins[int(np.argmax(values))])
    mean = float(np.mean(values))
    peak = float(spectrum[best % SEARCH_FFT])
    done = first + frames * SEARCH_FFT - 1 + SEARCH_DRAIN + SEARCH_POWER_LATENCY
    ratio = peak / mean if mean > 0 else 0.0
    if ratio < threshold or peak <= 0:
        return PathSearch(False, 0, done, ratio)
    a, p, c = (np.sqrt(max(spectrum[(best + d) % SEARCH_FFT] - mean, 0.0)) for d in (-1, 0, 1))
    if c >= a:
        fraction = c / (p + c) if p + c > 0 else 0.0
    else:
        fraction = -a / (p + a) if p + a > 0 else 0.0
    offset = int(round((best + fraction) * 2.0 ** 24 / power))
    return PathSearch(True, offset, done, ratio)


@dataclass
class TimingTrace:
    symbols: np.ndarray  # interpolated symbol n, n = design seq
    strobes: np.ndarray  # matched-filter index of the strobe of symbol n
    applied: np.ndarray  # applied phase in samples
    estimates: list  # (segment end index, unwrapped estimate, error, gear)
    lock: int | None  # matched-filter index at which the timing lock rose


def path_timing(y, settings, tracking_from, envelope_from=0):
    """Oerder-Meyr window, tracker and interpolator strobe over matched-filter output y.

    tracking_from is the matched-filter index from which a locked tracker
    runs its tracking gear (the acquisition controller's settling state), and
    envelope_from the one from which the envelope follows the configured roll-off
    (the cold search runs with the 0.35 set).
    """
    spb = SAMPLES_PER_SYMBOL
    segment = settings.timing_block // 8
    needed = max(8 * 64 // settings.timing_block, 1)
    kp = {0: gain_value(*settings.timing_acq_kp), 1: gain_value(*settings.timing_track_kp)}
    ki = {0: gain_value(*settings.timing_acq_ki), 1: gain_value(*settings.timing_track_ki)}
    power = np.abs(y) ** 2
    power[envelope_from:] = timing_envelope(y[envelope_from:], settings.rolloff, settings.timing_squared)
    count = len(y) // spb
    p = power[:count * spb].reshape(count, spb)
    terms = (p[:, 0] - p[:, 2]) + 1j * (p[:, 3] - p[:, 1])
    first_symbol = MF_FLUSH_OUTPUTS // spb

    # tracker events, at the matched-filter index from which the interpolator sees them
    phase = 0.0
    rate = 0.0
    phase_valid = False
    reference = None
    slope_terms = []
    slope_done = False
    locked = False
    agree = disagree = 0
    lock_index = None
    ring = []
    estimates = []
    events = []
    for k in range(first_symbol, count):
        events.append((spb * k + spb - 1 + ADVANCE_LATENCY, 0, k))
    for index, start in enumerate(range(first_symbol, count - segment + 1, segment)):
        end = start + segment - 1
        events.append((spb * end + spb - 1 + TIMING_LATENCY, 1, index))
    events.sort()
    segments = [np.sum(terms[start:start + segment])
                for start in range(first_symbol, count - segment + 1, segment)]

    # interpolator state
    applied = 0.0
    emit = 2
    symbols, strobes, applied_trace = [], [], []
    event_position = 0
    while emit + 1 < len(y):
        while event_position < len(events) and events[event_position][0] <= emit:
            _, kind, index = events[event_position]
            event_position += 1
            if kind == 0:
                phase += rate
                continue
            ring = ([segments[index]] + ring)[:8]
            if len(ring) < needed:
                continue
            estimate = (-np.angle(np.sum(ring)) / (2 * np.pi) * spb) % spb
            base = reference if reference is not None else phase
            unwrapped = base + wrap(estimate - base % spb, spb)
            reference = unwrapped
            end_index = spb * (first_symbol + (index + 1) * segment) - 1
            # the gains are picked six cycles before the phase reaches the interpolator
            gear = int(locked and end_index + TIMING_LATENCY - 6 >= tracking_from)
            # cold rate: the mean of the full-window estimates over the second span less the
            # mean over the first, divided by the span, replaces the rate, and the loop step
            # of the last estimate still adds to it
            half = settings.timing_rate_span // segment
            if len(ring) == 8 and not slope_done:
                slope_terms.append(unwrapped)
            if not phase_valid:
                phase = unwrapped
                phase_valid = True
                estimates.append((end_index, unwrapped, None, gear))
                continue
            error = unwrapped - phase
            phase += kp[gear] * error
            rate += ki[gear] * error / segment
            if not slope_done and len(slope_terms) == 2 * half:
                clamp = settings.timing_rate_clamp_ppm * 4e-6
                slope = (np.mean(slope_terms[half:]) - np.mean(slope_terms[:half])) / settings.timing_rate_span
                rate = min(max(slope, -clamp), clamp) + ki[gear] * error / segment
                slope_done = True
            estimates.append((end_index, unwrapped, error, gear))
            if locked:
                disagree = disagree + 1 if abs(error) >= 0.5 else 0
                if disagree == 2:
                    locked, disagree = False, 0
            else:
                agree = agree + 1 if abs(error) < 0.25 else 0
                if agree == 2:
                    locked, agree = True, 0
                    if lock_index is None:
                        lock_index = end_index + TIMING_LATENCY
        # symbol at m + mu from samples m-1 .. m+2, strobed with sample m+2
        mu = applied % 1.0
        base_sample = emit - 2
        taps = y[base_sample - 1:base_sample + 3] if base_sample >= 1 else np.concatenate(
            [np.zeros(1 - base_sample, dtype=complex), y[:base_sample + 3]])
        symbols.append(_lagrange(taps, mu))
        strobes.append(emit)
        applied_trace.append(applied)
        target = phase % spb
        step = min(max(wrap(target - applied, spb), -1.0), 1.0)
        slewed = applied + step
        interval = spb + int(np.floor(slewed)) - int(np.floor(applied))
        applied = slewed % spb
        emit += interval
    return TimingTrace(np.array(symbols), np.array(strobes), np.array(applied_trace), estimates, lock_index)


def _lagrange(taps, mu):
    p0, p1, p2, p3 = taps
    return (-mu * (mu - 1) * (mu - 2) / 6 * p0 + (mu + 1) * (mu - 1) * (mu - 2) / 2 * p1
            - (mu + 1) * mu * (mu - 2) / 2 * p2 + (mu + 1) * mu * (mu - 1) / 6 * p3)


@dataclass
class CarrierTrace:
    corrected: np.ndarray  # r exp(j psi) per symbol, psi the corrected phase
    seed_start: int
    seed_apply: int
    lock: int | None  # symbol that closed the first lock window
    gear: np.ndarray  # gear of every symbol
    locked: np.ndarray  # lock detector after every symbol
    decided: np.ndarray  # measured phase less the loop error, NaN where the loop took no step


def path_carrier(r, strobes, settings, reseed_time, modulation_order=None):
    """Seed and decision-directed loop of carrier recovery over symbols r.

    The reseed reaches the loop at matched-filter time reseed_time. Symbols
    before the seed start are frozen, so the NCO and the integrator stay at
    zero until the seed jump, as after a cold search.
    """
    order = settings.m_acq if modulation_order is None else modulation_order
    m = np.full(len(r), order) if np.isscalar(order) else np.asarray(order)
    entries = np.asarray(strobes) + INTERP_LATENCY
    after = np.flatnonzero(entries >= reseed_time)
    seed_start = int(after[SEED_DELAY_SYMBOLS]) if len(after) > SEED_DELAY_SYMBOLS else len(r)
    block = settings.seed_symbols
    seed_apply = seed_start + 2 * block - 1 + SEED_APPLY_SYMBOLS
    kp = {0: gain_value(*settings.carrier_acq_kp), 1: gain_value(*settings.carrier_track_kp)}
    ki = {0: gain_value(*settings.carrier_acq_ki), 1: gain_value(*settings.carrier_track_ki)}
    theta = np.angle(r)
    magnitude = np.abs(r)
    psi = np.zeros(len(r))
    gear = np.zeros(len(r), dtype=int)
    locked_trace = np.zeros(len(r), dtype=bool)
    decided = np.full(len(r), np.nan)
    phi = 0.0
    integrator = 0.0
    lock = None
    locked = False
    gear_from = None
    lock_sum = 0.0
    lock_count = 0
    sums = [0j, 0j]
    for n in range(len(r)):
        psi[n] = wrap(theta[n] - phi, 2 * np.pi)
        if n < seed_start:
            continue
        order_n = int(m[n])
        if n < seed_start + 2 * block:
            sums[(n - seed_start) // block] += magnitude[n] * np.exp(1j * order_n * psi[n])
            continue
        if n < seed_apply:
            continue
        if n == seed_apply:
            first, second = (np.angle(v) for v in sums)
            change = wrap(second - first, 2 * np.pi) / order_n
            step = change / block
            phi += integrator + second / order_n + change / 2 + (SEED_APPLY_SYMBOLS + 0.5) * step
            integrator += step
            continue
        if gear_from is not None and n >= gear_from:
            gear[n] = 1 if locked else 0
        error = wrap(psi[n], 2 * np.pi / order_n)
        decided[n] = theta[n] - error
        phi += integrator + kp[gear[n]] * error
        integrator += ki[gear[n]] * error
        lock_sum += np.cos(order_n * psi[n])
        lock_count += 1
        if lock_count == LOCK_WINDOW:
            now = lock_sum >= settings.lock_threshold * LOCK_WINDOW
            if now != locked:
                locked = now
                gear_from = n + CARRIER_GEAR_LATENCY
                if locked and lock is None:
                    lock = n
            lock_sum, lock_count = 0.0, 0
        locked_trace[n] = locked
    return CarrierTrace(magnitude * np.exp(1j * psi), seed_start, seed_apply, lock, gear, locked_trace, decided)


def path_dc_decisions(timing, carrier, settings, fcw_before, fcw_after, switch, length):
    """The decision steps that carrier recovery sends to the DC loop.

    A symbol sends the direction of its decided point while the lock
    detector is high and the DC loop shift is not 0, at any FCW. The
    derotator phase added to it is the one of its centre sample, formed as
    the phase 74 samples later less 74 times the FCW then, so a symbol whose
    74 samples span the FCW change is turned by the wrong amount. Its step
    joins the sample step 83 samples after the one of the centre sample. Only
    the first step drops the gear.
    """
    centre = np.floor(timing.strobes - 2 + timing.applied % 1.0 - (MF_TAPS - 1) // 2 + 0.5).astype(np.int64)
    phase_sample = centre + DC_DECISION_PHASE_DELAY
    fcw = np.where(phase_sample >= switch, float(fcw_after), float(fcw_before))
    cycles = (float(fcw_before) * np.minimum(phase_sample, switch)
              + float(fcw_after) * np.maximum(phase_sample - switch, 0)
              - fcw * DC_DECISION_PHASE_DELAY) / 2.0**32
    at = centre + 1 + DC_DECISION_DELAY
    gate = ~np.isnan(carrier.decided) & carrier.locked & (centre >= 0) & (at < length)
    gate &= settings.dc_shift != 0
    taken = at[gate]
    direction = carrier.decided + 2 * np.pi * (cycles % 1.0)
    return DcDecisions(taken, direction[gate], taken[:1])


def _same_decisions(one, other, tolerance=1e-4):
    if one is None or other is None:
        return (one is None or len(one.at) == 0) and (other is None or len(other.at) == 0)
    if not (np.array_equal(one.at, other.at) and np.array_equal(one.starts, other.starts)):
        return False
    return bool(np.all(np.abs(wrap(one.direction - other.direction, 2 * np.pi)) < tolerance))


@dataclass
class PathMirror:
    """Floating-point copy of one path from ADC samples to corrected symbols after a cold start.

    The acquisition controller's cold start is followed: search with M_acq
    and the 0.35 filter at the base FCW, then the FCW, the configured
    roll-off and a carrier reseed, the timing tracking gear once locked and
    settling, and the carrier tracking gear on its lock detector. Frame sync
    is not copied, so the loop keeps M_acq (or a per-symbol order given by
    the caller) and no UW rotation is applied.

    With dc_decisions the decision steps close a loop from carrier recovery
    back to ingest. The chain is run again with the steps of the previous
    run until they no longer change (the same samples and directions within
    1e-4 rad), and a run whose steps still change after six passes raises.
    """

    settings: PathSettings = field(default_factory=PathSettings)
    log: dict = field(default_factory=dict)

    def run(self, re, im, modulation_order=None):
        cfg = self.settings
        samples = np.asarray(re) + 1j * np.asarray(im)
        decisions = taken = None
        for passes in range(1, DC_DECISION_PASSES + 1):
            dc = []
            x = path_ingest(samples, cfg, decisions, dc)
            coarse = path_filter(path_derotate(x, cfg.base_fcw, cfg.base_fcw, 0), 0.35, 0.35, 0)
            search = path_search(coarse, cfg.m_acq, cfg.search_frames, cfg.peak_threshold)
            if not search.found:
                raise ValueError(f"mirror search found no line (peak over mean {search.ratio:.2f})")
            fcw = cfg.base_fcw + search.offset
            switch = search.done + FCW_LATENCY
            y = path_filter(path_derotate(x, cfg.base_fcw, fcw, switch),
                            0.35, cfg.rolloff, search.done + ROLLOFF_LATENCY)
            timing = path_timing(y, cfg, search.done + RESEED_LATENCY, max(search.done - ENVELOPE_LEAD, 0))
            carrier = path_carrier(timing.symbols, timing.strobes, cfg, search.done + RESEED_LATENCY,
                                   modulation_order)
            if not cfg.dc_decisions:
                break
            taken = path_dc_decisions(timing, carrier, cfg, cfg.base_fcw, fcw, switch, len(samples))
            if _same_decisions(taken, decisions):
                break
            decisions = taken
        else:
            raise ValueError(f"the DC decision steps still changed after {DC_DECISION_PASSES} passes")
        self.log.update(search=search, fcw=fcw, timing=timing, carrier=carrier, dc=np.array(dc),
                        dc_decisions=taken, passes=passes)
        return carrier.corrected


# THEORY
def psk_ser(order, esn0_db):
    """Symbol error rate of coherent M-PSK on AWGN, from Craig's integral."""
    esn0 = 10 ** (np.asarray(esn0_db, dtype=float) / 10)
    spread = np.sin(np.pi / order) ** 2

    def one(value):
        integrand = lambda t: np.exp(-value * spread / np.sin(t) ** 2)  # noqa: E731
        return integrate.quad(integrand, 0, (order - 1) * np.pi / order)[0] / np.pi

    return np.vectorize(one)(esn0)[()]


def psk_esn0_at(order, ser):
    """Es/N0 in dB at which coherent M-PSK reaches the given symbol error rate."""
    return optimize.brentq(lambda db: np.log10(psk_ser(order, db)) - np.log10(ser), -10.0, 30.0, xtol=1e-6)
