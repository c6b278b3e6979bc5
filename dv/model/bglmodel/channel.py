from dataclasses import dataclass, field

import numpy as np

SAMPLES_PER_SYMBOL = 4
ADC_WIDTH = 12
ADC_MAX = (1 << (ADC_WIDTH - 1)) - 1
ADC_MIN = -(1 << (ADC_WIDTH - 1))
ROLLOFFS = (0.05, 0.10, 0.20, 0.35)


def rrc_pulse(t, rolloff):
    """Root-raised-cosine pulse of unit energy, t in symbol periods."""
    t = np.asarray(t, dtype=float)
    beta = rolloff
    out = np.empty_like(t)
    near_zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1.0) < 1e-9
    rest = ~(near_zero | edge)
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) / (
        np.pi * tr * (1 - (4 * beta * tr) ** 2))
    out[near_zero] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out


def rrc_taps(rolloff, taps=65, sps=SAMPLES_PER_SYMBOL):
    """Sampled RRC of odd length, scaled to unit energy (sum of squares 1)."""
    t = (np.arange(taps) - (taps - 1) / 2) / sps
    h = rrc_pulse(t, rolloff)
    return h / np.sqrt(np.sum(h * h))


@dataclass
class Blockage:
    start: int  # first sample
    length: int  # samples
    attenuation_db: float = np.inf  # signal loss, inf for none left
    zero_noise: bool = False  # also silence the noise (dead input)
    noise_db: float = 0.0  # noise level change over the blockage

    def gain(self):
        return 0.0 if np.isinf(self.attenuation_db) else 10 ** (-self.attenuation_db / 20)


@dataclass
class Channel:
    """Transmitter pulse shaping and channel, evaluated at receiver sample times.

    Frequencies are in cycles per symbol (fractions of Rs), drift in cycles
    per symbol per tick, timing in transmitter symbols. The signal has unit
    power per sample before scaling to level (complex RMS in ADC LSBs).

    The drift is constant over the whole record. Time in ticks runs at
    ticks_per_sample while samples flow, and a tick burst stands for a stretch
    of time with no samples (a gap whose ticks are compressed), so the
    frequency moves by the same drift per tick in traffic and across gaps.
    """

    rolloff: float = 0.20
    esn0_db: float | None = None  # None: no noise
    frequency: float = 0.0
    drift: float = 0.0
    ticks_per_sample: float = 0.0
    clock_ppm: float = 0.0
    phase: float = 0.0
    timing: float = 0.0  # transmitter time of sample 0
    level: float = 400.0
    span: int = 16  # pulse truncation, symbols each side
    seed: int = 1
    blockages: list = field(default_factory=list)
    slips: list = field(default_factory=list)  # (sample, radians)
    timing_steps: list = field(default_factory=list)  # (sample, symbols), at most one symbol forward each
    tick_bursts: list = field(default_factory=list)  # (sample, ticks) passed just before that sample
    frequency_steps: list = field(default_factory=list)  # (sample, cycles per symbol)

    def __post_init__(self):
        self.rng = np.random.default_rng(self.seed)

    # transmitter time, in symbols, of receiver sample n
    def symbol_time(self, n):
        n = np.asarray(n, dtype=float)
        t = self.timing + n / SAMPLES_PER_SYMBOL * (1 + self.clock_ppm * 1e-6)
        for sample, symbols in self.timing_steps:
            t = t + np.where(n >= sample, symbols, 0.0)
        return t

    def sample_of_symbol(self, k):
        """Receiver sample of transmitter time k. A time skipped by a timing step maps to the samples
        before the step."""
        k = np.asarray(k, dtype=float)
        scale = SAMPLES_PER_SYMBOL / (1 + self.clock_ppm * 1e-6)
        n = (k - self.timing) * scale
        offset = 0.0
        for sample, symbols in sorted(self.timing_steps):
            offset += symbols
            after = self.timing + sample / scale + offset
            n = np.where(k >= after, (k - self.timing - offset) * scale, n)
        return n

    def sample_count(self, symbols):
        return int(np.floor(self.sample_of_symbol(symbols)))

    def grid_phase(self, k):
        """Instant of symbol k within the receiver's four-sample grid, in samples [0, 4)."""
        return np.mod(self.sample_of_symbol(k), SAMPLES_PER_SYMBOL)

    def grid_wraps(self, symbols):
        """Symbols k in 1..symbols-1 at which the grid phase wraps, with +1 for a wrap up
        through four (one grid slot skipped) and -1 for a wrap down through zero (one inserted)."""
        step = np.diff(self.grid_phase(np.arange(symbols)))
        wraps = [(int(k) + 1, +1) for k in np.flatnonzero(step < -SAMPLES_PER_SYMBOL / 2)]
        wraps += [(int(k) + 1, -1) for k in np.flatnonzero(step > SAMPLES_PER_SYMBOL / 2)]
        return sorted(wraps)

    def add_blockage(self, start, length, attenuation_db=np.inf, zero_noise=False, noise_db=0.0):
        self.blockages.append(Blockage(int(start), int(length), attenuation_db, zero_noise, noise_db))

    def add_slip(self, sample, radians):
        self.slips.append((int(sample), float(radians)))

    def add_timing_step(self, sample, symbols):
        """Move the transmitter time forward by symbols (0 to 1) from sample on, as a long gap does to
        the timing phase."""
        if not 0.0 <= symbols < 1.0:
            raise ValueError("a timing step is 0 to 1 symbol forward")
        self.timing_steps.append((int(sample), float(symbols)))

    def add_tick_burst(self, sample, ticks):
        """Let ticks pass between sample - 1 and sample with no sample in between."""
        self.tick_bursts.append((int(sample), float(ticks)))

    def add_frequency_step(self, sample, step):
        """Move the carrier by step cycles per symbol from sample on, on top of the drift."""
        self.frequency_steps.append((int(sample), float(step)))

    def ticks_at(self, n):
        """Ticks elapsed at sample n since sample 0."""
        n = np.asarray(n, dtype=float)
        ticks = n * self.ticks_per_sample
        for sample, count in self.tick_bursts:
            ticks = ticks + np.where(n >= sample, count, 0.0)
        return ticks

    def frequency_at(self, n):
        """Carrier frequency in cycles per symbol at sample n."""
        n = np.asarray(n, dtype=float)
        frequency = self.frequency + self.drift * self.ticks_at(n)
        for sample, step in self.frequency_steps:
            frequency = frequency + np.where(n >= sample, step, 0.0)
        return frequency

    def carrier_phase(self, count):
        """Carrier phase in radians for samples 0..count-1."""
        n = np.arange(count, dtype=float)
        if self.drift == 0.0 and not self.frequency_steps:
            cycles = self.frequency / SAMPLES_PER_SYMBOL * n
        else:
            per_sample = self.frequency_at(n) / SAMPLES_PER_SYMBOL
            cycles = np.concatenate([[0.0], np.cumsum(per_sample[:-1])])
        phase = self.phase + 2 * np.pi * cycles
        for sample, radians in self.slips:
            phase[sample:] += radians
        return phase

    def shaped(self, symbols, count, chunk=32768):
        """Noise-free baseband at receiver samples 0..count-1."""
        symbols = np.asarray(symbols, dtype=complex)
        offsets = np.arange(-self.span, self.span + 1)
        out = np.zeros(count, dtype=complex)
        for first in range(0, count, chunk):
            n = np.arange(first, min(first + chunk, count))
            t = self.symbol_time(n)
            index = np.floor(t).astype(np.int64)[:, None] + offsets[None, :]
            inside = (index >= 0) & (index < len(symbols))
            pulse = rrc_pulse(t[:, None] - index, self.rolloff)
            values = np.where(inside, symbols[np.clip(index, 0, len(symbols) - 1)], 0)
            out[n] = np.sum(values * pulse, axis=1)
        return out

    def noise_variance(self):
        """Complex noise variance per sample for unit signal power."""
        if self.esn0_db is None:
            return 0.0
        return SAMPLES_PER_SYMBOL / 10 ** (self.esn0_db / 10)

    def run(self, symbols, count=None):
        """Complex samples before quantization, in ADC LSBs."""
        if count is None:
            count = self.sample_count(len(symbols))
        signal = self.shaped(symbols, count) * np.exp(1j * self.carrier_phase(count))
        sigma2 = self.noise_variance()
        noise = np.sqrt(sigma2 / 2) * (self.rng.standard_normal(count) + 1j * self.rng.standard_normal(count))
        for blockage in self.blockages:
            stretch = slice(max(blockage.start, 0), min(blockage.start + blockage.length, count))
            signal[stretch] *= blockage.gain()
            if blockage.zero_noise:
                noise[stretch] = 0
            elif blockage.noise_db:
                noise[stretch] *= 10 ** (blockage.noise_db / 20)
        self.clean = signal * self.level
        return (signal + noise) * self.level


def quantize(samples):
    """Round to 12-bit two's complement rails with clipping; returns (re, im, clipped)."""
    re = np.round(np.real(samples))
    im = np.round(np.imag(samples))
    clipped = int(np.sum((re > ADC_MAX) | (re < ADC_MIN) | (im > ADC_MAX) | (im < ADC_MIN)))
    re = np.clip(re, ADC_MIN, ADC_MAX).astype(np.int64)
    im = np.clip(im, ADC_MIN, ADC_MAX).astype(np.int64)
    return re, im, clipped


def pack_samples(re, im):
    """AXI4-Stream sample words: I in [11:0], Q in [27:16]."""
    return ((np.asarray(im, dtype=np.int64) & 0xFFF) << 16) | (np.asarray(re, dtype=np.int64) & 0xFFF)


def unpack_samples(words):
    words = np.asarray(words, dtype=np.int64)
    re = words & 0xFFF
    im = (words >> 16) & 0xFFF
    re = np.where(re >= 2048, re - 4096, re)
    im = np.where(im >= 2048, im - 4096, im)
    return re, im


def measure_esn0_db(received, clean):
    """Es/N0 from a received record and its noise-free version (unit-energy symbols)."""
    noise = received - clean
    return 10 * np.log10(SAMPLES_PER_SYMBOL * np.mean(np.abs(clean) ** 2) / np.mean(np.abs(noise) ** 2))
