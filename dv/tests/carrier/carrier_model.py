"""Floating-point model of carrier recovery and the demapper, with the channel used by the tests.

Phases are in cycles (one turn = 1.0) unless a name says otherwise. The integrator is kept in
cycles per symbol; FCW units are that times 2**30 (four samples per symbol, 2**32 per cycle).
"""

import numpy as np

FCW_PER_CYCLE_PER_SYMBOL = 2.0 ** 30
PHASE_LSB = 1.0 / 65536.0

MOD_BPSK, MOD_QPSK, MOD_8PSK = 0, 1, 2
SEC_HUNT, SEC_UW, SEC_HEADER, SEC_PAYLOAD = 0, 1, 2, 3
ORDER = {MOD_BPSK: 2, MOD_QPSK: 4, MOD_8PSK: 8}
BITS = {MOD_BPSK: 1, MOD_QPSK: 2, MOD_8PSK: 3}

# Gray labels on the 8PSK grid index k (symbol = exp(j k pi/4)), bits MSB first
GRAY_BPSK = {0: 0b0, 4: 0b1}
GRAY_QPSK = {0: 0b00, 2: 0b01, 4: 0b11, 6: 0b10}
GRAY_8PSK = {0: 0b000, 1: 0b001, 2: 0b011, 3: 0b010, 4: 0b110, 5: 0b111, 6: 0b101, 7: 0b100}
GRAY = {MOD_BPSK: GRAY_BPSK, MOD_QPSK: GRAY_QPSK, MOD_8PSK: GRAY_8PSK}

# design gains (mantissa, shift) per gear and the operating point they are stated at
DESIGN_GAINS = {
    "acq_kp": (14, 8),
    "acq_ki": (12, 13),
    "track_kp": (14, 10),
    "track_ki": (12, 17),
}
DESIGN_MODULATION = MOD_QPSK
DESIGN_ESN0_DB = 10.0

REL_OFFSET = 128  # reliability code of a log-likelihood ratio of 1
REL_PER_DOUBLING = 8


def gain(pair):
    mantissa, shift = pair
    return mantissa * 2.0 ** -shift


# ---------------------------------------------------------------------------
# CHANNEL
# ---------------------------------------------------------------------------
def random_points(modulation, count, rng):
    """Grid indices k (0..7) of random symbols of one modulation."""
    step = 8 // ORDER[modulation]
    return step * rng.integers(0, ORDER[modulation], count)


def labels(modulation, points):
    table = GRAY[modulation]
    return np.array([table[int(k) % 8] for k in points])


def channel(points, esn0_db, amplitude, frequency, phase, rng, jumps=None):
    """Complex int16 pairs for grid points with carrier offset (cycles/symbol) and AWGN.

    frequency is a number or, per symbol, the phase increment from the symbol before. jumps maps
    a symbol index to a carrier phase step in cycles taken from that symbol on; an esn0_db of
    None leaves the noise out. Returns re, im and the carrier phase per symbol.
    """
    count = len(points)
    increments = np.broadcast_to(np.asarray(frequency, dtype=float), (count,)).copy()
    increments[0] = 0.0
    carrier = phase + np.cumsum(increments)
    for start, step in (jumps or {}).items():
        carrier[start:] += step
    symbols = amplitude * np.exp(2j * np.pi * (points / 8.0 + carrier))
    noisy = symbols
    if esn0_db is not None:
        sigma = amplitude * np.sqrt(0.5 / 10 ** (esn0_db / 10))
        noisy = symbols + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    re = np.clip(np.round(noisy.real), -32768, 32767).astype(int)
    im = np.clip(np.round(noisy.imag), -32768, 32767).astype(int)
    return re, im, carrier


def wrap(x, period=1.0):
    """x modulo period into [-period/2, period/2)."""
    return (x + period / 2) % period - period / 2


# ---------------------------------------------------------------------------
# LOOP THEORY
# ---------------------------------------------------------------------------
def noise_bandwidth(kp, ki, slope, length=20000):
    """One-sided loop noise bandwidth times the symbol period from the impulse response."""
    phi = 0.0
    integrator = 0.0
    response = np.zeros(length)
    for n in range(length):
        error = slope * ((1.0 if n == 0 else 0.0) - phi)
        response[n] = phi
        phi, integrator = phi + integrator + kp * error, integrator + ki * error
    return 0.5 * float(np.sum(response ** 2))


def detector_statistics(modulation, esn0_db, rng, count=2_000_000, probe=0.02):
    """Slope and output variance (rad^2) of the phase-domain decision-directed detector."""
    order = ORDER[modulation]
    sector = 2 * np.pi / order
    sigma = np.sqrt(0.5 / 10 ** (esn0_db / 10))
    points = rng.integers(0, order, count)
    z = np.exp(1j * sector * points) + sigma * (rng.standard_normal(count) +
                                                1j * rng.standard_normal(count))
    angle = np.angle(z)
    plus = wrap(angle + probe, sector).mean()
    minus = wrap(angle - probe, sector).mean()
    return (plus - minus) / (2 * probe), float(wrap(angle, sector).var())


def lock_metric(modulation, esn0_db, rng, count=1_000_000):
    """Expected mean of cos(M * error) when locked."""
    order = ORDER[modulation]
    sigma = np.sqrt(0.5 / 10 ** (esn0_db / 10))
    z = 1 + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return float(np.cos(order * np.angle(z)).mean())


# ---------------------------------------------------------------------------
# CARRIER RECOVERY
# ---------------------------------------------------------------------------
class CarrierModel:
    """Seed and second-order decision-directed loop in floating point, symbol by symbol."""

    APPLY_SYMBOLS = 8

    def __init__(self, gains=None, seed_log2=5):
        gains = gains or DESIGN_GAINS
        self.gains = {name: gain(pair) for name, pair in gains.items()}
        self.block = 1 << seed_log2
        self.phi = 0.0
        self.integrator = 0.0
        self.reseed()

    def reseed(self, warm=False, rate_bound=0.0):
        """A warm reseed clamps the seed's rate to +-rate_bound cycles per symbol."""
        self.integrator = 0.0
        self.state = "collect"
        self.index = 0
        self.sums = []
        self.accumulator = 0j
        self.warm = warm
        self.rate_bound = rate_bound

    def step(self, angle, magnitude, order, gear=0, freeze=False, fcw_step=0.0):
        """One symbol; returns the corrected phase psi in cycles."""
        psi = wrap(angle - self.phi)
        correction = 0.0
        increment = 0.0
        self.integrator -= fcw_step
        if self.state == "collect":
            if freeze:
                self.index = 0
                self.accumulator = 0j
                self.sums = []
            else:
                self.accumulator += magnitude * np.exp(2j * np.pi * order * psi)
                self.index += 1
                if self.index % self.block == 0:
                    self.sums.append(self.accumulator)
                    self.accumulator = 0j
                if self.index == 2 * self.block:
                    self.state = "wait"
                    self.index = 0
        elif self.state == "wait":
            self.index += 1
            if self.index == self.APPLY_SYMBOLS:
                first = np.angle(self.sums[0]) / (2 * np.pi)
                second = np.angle(self.sums[1]) / (2 * np.pi)
                change = wrap(second - first) / order
                if self.warm:
                    limit = self.rate_bound * self.block
                    change = min(max(change, -limit), limit)
                rate = change / self.block
                correction = second / order + change / 2 + (self.APPLY_SYMBOLS + 0.5) * rate
                increment = rate
                self.state = "track"
        elif not freeze:
            error = wrap(psi, 1.0 / order)
            kp = self.gains["track_kp" if gear else "acq_kp"]
            ki = self.gains["track_ki" if gear else "acq_ki"]
            correction = kp * error
            increment = ki * error
        self.phi = wrap(self.phi + self.integrator + correction)
        self.integrator += increment
        return psi


# ---------------------------------------------------------------------------
# DEMAPPER
# ---------------------------------------------------------------------------
def demap(phase_lsb, magnitude, modulation):
    """Gray bits (left-aligned in 3 bits), the angle to the decided point and the euclidean distance
    to the nearest boundary, from the 16-bit phase, in floating point."""
    order = ORDER[modulation]
    sector = 65536 // order
    index = ((int(phase_lsb) + sector // 2) % 65536) // sector
    k = index * (8 // order)
    bits = GRAY[modulation][k] << (3 - BITS[modulation])
    error = wrap(float(phase_lsb), float(sector)) * 2 * np.pi / 65536
    distance = (np.pi / order - abs(error))
    return bits, error, magnitude * np.sin(distance)


def reliability_code(llr):
    """Reliability code of a log-likelihood ratio: 128 + 8 log2, rounded and clipped to 0..255."""
    if llr <= 0:
        return 0
    return int(min(255, max(0, REL_OFFSET + np.round(REL_PER_DOUBLING * np.log2(llr)))))


class RunningQuality:
    """Floating-point running estimate: means of the in-phase amplitude and of the squared
    quadrature error over 64 symbols (plain means until 64 have been taken), blocked symbols left
    out. The weight 2 A / sigma^2 times sin(pi/M) times the distance is the log-likelihood ratio."""

    def __init__(self, span=64):
        self.span = span
        self.restart()

    def restart(self):
        self.amplitude = 0.0
        self.energy = 0.0
        self.count = 0

    def update(self, magnitude, error):
        amplitude = magnitude * np.cos(error)
        energy = (magnitude * np.sin(error)) ** 2
        if self.count < self.span:
            self.count += 1
            self.amplitude += (amplitude - self.amplitude) / self.count
            self.energy += (energy - self.energy) / self.count
        else:
            self.amplitude += (amplitude - self.amplitude) / self.span
            self.energy += (energy - self.energy) / self.span

    @property
    def filled(self):
        return self.count >= self.span

    def esn0(self):
        return self.amplitude ** 2 / (2 * self.energy)

    def weight(self):
        return 2 * self.amplitude / self.energy


def m2m4_db(magnitudes):
    """M2M4 Es/N0 estimate in dB for constant-modulus symbols."""
    r2 = np.asarray(magnitudes, dtype=float) ** 2
    m2 = r2.mean()
    m4 = (r2 ** 2).mean()
    signal = np.sqrt(max(2 * m2 * m2 - m4, 0.0))
    if signal <= 0:
        return -np.inf
    if m2 - signal <= 0:
        return np.inf
    return 10 * np.log10(signal / (m2 - signal))


# ---------------------------------------------------------------------------
# CORDIC
# ---------------------------------------------------------------------------
CORDIC_ITERATIONS = 16
CORDIC_XY_FRACTION = 6
CORDIC_Z_FRACTION = 6
CORDIC_GAIN_GUARD = 8
CORDIC_ATAN = [round(np.arctan(2.0 ** -i) / (2 * np.pi) * 2 ** (16 + CORDIC_Z_FRACTION))
               for i in range(CORDIC_ITERATIONS)]


def cordic(re, im):
    """Magnitude and 16-bit phase of one vector, step for step as the pipelined CORDIC."""
    x, y = re << CORDIC_XY_FRACTION, im << CORDIC_XY_FRACTION
    quarter = 1 << (16 + CORDIC_Z_FRACTION - 2)
    z = 0
    if re < 0:
        x, y, z = (y, -x, quarter) if im >= 0 else (-y, x, -quarter)
    for i in range(CORDIC_ITERATIONS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ATAN[i]
    # 1/1.64676 as 2^-1 + 2^-3 - 2^-6 - 2^-9 - 2^-13 - 2^-14 + 2^-16 - 2^-20
    g = x << CORDIC_GAIN_GUARD
    scaled = (((g >> 1) + (g >> 3)) - ((g >> 6) + (g >> 9))) + \
        (((g >> 16) - (g >> 20)) - ((g >> 13) + (g >> 14)))
    magnitude = round_half_even(scaled, CORDIC_XY_FRACTION + CORDIC_GAIN_GUARD)
    return magnitude, round_half_even(z, CORDIC_Z_FRACTION) % 65536


# ---------------------------------------------------------------------------
# M2M4 IN FIXED POINT
# ---------------------------------------------------------------------------
ESN0_MIN = -32768
ESN0_MAX = 32767
LOG2_TABLE = [round(2048 * np.log2(1 + (k + 0.5) / 256)) for k in range(256)]


def round_half_even(value, shift):
    """value / 2**shift rounded half to even, on Python integers."""
    if shift <= 0:
        return value << -shift
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def normalize(value):
    """Mantissa in [2**14, 2**15] and exponent of its LSB, from a 48-bit word."""
    zeros = 48 - value.bit_length()
    mantissa = round_half_even(value << zeros, 33)
    return mantissa, 33 - zeros


def log2_fixed(value):
    """log2 of a 16-bit value in Q5.11 from the leading one and the table."""
    zeros = 16 - value.bit_length()
    index = ((value << zeros) >> 7) & 0xFF
    return ((15 - zeros) << 11) + LOG2_TABLE[index]


def integer_sqrt(value):
    root = 0
    bit = 1 << ((value.bit_length() + 1) // 2 * 2)
    while bit:
        if value >= root + bit:
            value -= root + bit
            root = (root >> 1) + bit
        else:
            root >>= 1
        bit >>= 2
    return root


def moment_sums(magnitudes):
    """Sums of r^2 / 2**15 (rounded) and of its square, as the demapper forms them."""
    powers = [min(round_half_even(int(m) * int(m), 15), 65535) for m in magnitudes]
    return sum(powers), sum(p * p for p in powers), len(powers)


def esn0_fixed(sum2, sum4, count):
    """Es/N0 in dB * 256 by the demapper's serial sequence."""
    if count == 0 or sum2 == 0:
        return ESN0_MIN
    a, exponent2 = normalize(sum2)
    b, exponent4 = normalize(sum4)
    c, exponent_product = normalize(count * b)
    shift = exponent_product + exponent4 - 2 * exponent2
    if shift > 16:
        scaled = (1 << 32) - 1
    elif shift >= 0:
        scaled = c << shift
    else:
        scaled = round_half_even(c << 16, 16 + min(-shift, 31))
    difference = 2 * a * a - scaled
    if difference <= 0:
        return ESN0_MIN
    signal = round_half_even(integer_sqrt(difference << 4), 2)
    noise = a - signal
    if noise <= 0:
        return ESN0_MAX
    delta = log2_fixed(signal) - log2_fixed(noise)
    return max(ESN0_MIN, min(ESN0_MAX, round_half_even(delta * 12330, 15)))


# ---------------------------------------------------------------------------
# RUNNING ESTIMATE AND RELIABILITY IN FIXED POINT
# ---------------------------------------------------------------------------
COS_TABLE = [round(32767 * np.cos((k + 0.5) * np.pi / 512)) for k in range(256)]
LOG_SINE_TABLE = [round(-2048 * np.log2(np.sin((k + 0.5) * np.pi / 512))) for k in range(256)]
SPACING_LOG = {MOD_BPSK: 0, MOD_QPSK: -1024, MOD_8PSK: -2839, 3: -2839}  # log2 sin(pi/M), Q.11
NEUTRAL_WEIGHT = -15584  # log2 weight of Es/N0 10 dB at magnitude 8192, Q.11
WEIGHT_OFFSET = -7 * 2048  # weight = SA / (128 SE)
QUALITY_OFFSET = -15 * 2048  # Es/N0 = SA^2 / (2**15 SE)
FILL = 64
WEIGHT_DELAY = 4  # symbol n is weighted with the estimate after symbol n - 4


def log2_q11(value):
    """log2 in Q.11 from the leading one and the table; zero is read as one."""
    value = max(int(value), 1)
    length = value.bit_length()
    if length > 9:
        index = (value >> (length - 9)) & 0xFF
    else:
        index = (value << (9 - length)) & 0xFF
    return ((length - 1) << 11) + LOG2_TABLE[index]


def clip(value, low, high):
    return max(low, min(high, value))


def demap_fixed(phase, magnitude, modulation):
    """Bits, |e| ROM index, log2 distance in Q.11 (None for a zero magnitude) of one symbol."""
    modulation = MOD_8PSK if modulation == 3 else modulation
    order = ORDER[modulation]
    sector = 65536 // order
    half = sector // 2
    error = ((int(phase) + half) % sector) - half
    size = abs(error)
    error_index = 255 if size >= 16384 else size >> 6
    distance = half - size
    sine_address = 255 if distance >= 16384 else distance >> 6
    index = ((int(phase) + half) % 65536) // sector
    bits = GRAY[modulation][(index * (8 // order)) % 8] << (3 - BITS[modulation])
    if magnitude == 0:
        return bits, error_index, None
    return bits, error_index, log2_q11(magnitude) - LOG_SINE_TABLE[sine_address]


class DemapQuality:
    """The demapper's running estimate and reliability, symbol by symbol, in fixed point."""

    def __init__(self):
        self.amplitude_sum = 0
        self.energy_sum = 0
        self.fill = 0
        self.results = [(NEUTRAL_WEIGHT, 0, False)] * WEIGHT_DELAY

    def restart(self):
        """Clear the sums and the fill count."""
        self.amplitude_sum = 0
        self.energy_sum = 0
        self.fill = 0

    def neutral(self):
        """Make the pending weights neutral, as a restart does for every symbol that reads after it."""
        self.results = [(NEUTRAL_WEIGHT, 0, False)] * WEIGHT_DELAY

    def result(self):
        if self.fill < FILL:
            return NEUTRAL_WEIGHT, 0, False
        log_amplitude = log2_q11(self.amplitude_sum)
        log_energy = log2_q11(self.energy_sum)
        weight = log_amplitude - log_energy + WEIGHT_OFFSET
        quality = clip(round_half_even(2 * log_amplitude - log_energy + QUALITY_OFFSET, 7) - 128, -128, 127)
        return weight, quality + 128, True

    def step(self, symbol, erase_threshold=0, lost=False):
        """One demapper input (dict with phase, magnitude, modulation, blocked, unconfirmed).

        Returns the output fields and whether the quality code saturated. lost drops the symbol's
        own update, as a restart in its update cycle does.
        """
        bits, error_index, log_distance = demap_fixed(symbol["phase"], symbol["magnitude"],
                                                      symbol["modulation"])
        weight, quality, valid = self.results[-WEIGHT_DELAY]
        if log_distance is None:
            reliability, saturated = 0, True
        else:
            weighted = log_distance + weight + SPACING_LOG[symbol["modulation"]]
            rounded = round_half_even(weighted, 8)
            saturated = not -128 <= rounded <= 127
            reliability = clip(rounded, -128, 127) + 128
        erased = bool(symbol["blocked"] or symbol["unconfirmed"] or reliability < erase_threshold)

        quality_saturated = False
        if not symbol["blocked"] and not lost:
            magnitude = int(symbol["magnitude"])
            amplitude = round_half_even(magnitude * COS_TABLE[error_index], 15)
            quadrature = round_half_even(magnitude * COS_TABLE[255 - error_index], 15)
            energy = round_half_even(quadrature * quadrature, 8)
            if self.fill < FILL:
                self.amplitude_sum += amplitude
                self.energy_sum += energy
                self.fill += 1
            else:
                self.amplitude_sum += amplitude - round_half_even(self.amplitude_sum, 6)
                self.energy_sum += energy - round_half_even(self.energy_sum, 6)
        result = self.result()
        if result[2] and not symbol["blocked"]:
            log_amplitude = log2_q11(self.amplitude_sum)
            log_energy = log2_q11(self.energy_sum)
            raw = round_half_even(2 * log_amplitude - log_energy + QUALITY_OFFSET, 7) - 128
            quality_saturated = not -128 <= raw <= 127
        self.results = self.results[1:] + [result]
        return dict(bits=bits, reliability=reliability, erased=erased, quality=quality,
                    quality_valid=int(valid)), saturated and not symbol["blocked"], quality_saturated
