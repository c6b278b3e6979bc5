"""Floating-point model of the blind timing estimator, tracker and interpolator."""

from dataclasses import dataclass, field

import numpy as np

from model.bglmodel.receiver import timing_envelope

SPS = 4
SEGMENTS = 8
MIN_WINDOW = 64  # symbols before the first estimate
LOCK_TOLERANCE = 0.25  # samples
UNLOCK_TOLERANCE = 0.5
LOCK_COUNT = 2
MAX_STEP = 1.0  # samples per symbol
PPM = 4e-6  # samples per symbol slot per ppm of the symbol rate


def gain(mantissa, shift):
    return mantissa * 2.0 ** -shift


def wrap(x, period):
    """Wrap into [-period/2, period/2)."""
    return (x + period / 2) % period - period / 2


@dataclass
class Gains:
    """Loop gains as (mantissa, shift), the loop_gain_t fields."""

    acq_kp: tuple = (8, 3)
    acq_ki: tuple = (0, 0)
    track_kp: tuple = (8, 6)
    track_ki: tuple = (8, 11)


def lagrange_cubic(taps, mu):
    """Cubic Lagrange value between taps[1] and taps[2] at fraction mu."""
    p0, p1, p2, p3 = taps
    return (-mu * (mu - 1) * (mu - 2) / 6 * p0 + (mu + 1) * (mu - 1) * (mu - 2) / 2 * p1
            - (mu + 1) * mu * (mu - 2) / 2 * p2 + (mu + 1) * mu * (mu - 1) / 6 * p3)


@dataclass
class TimingModel:
    """Sample-by-sample model of bgl_timing_est and bgl_interpolator.

    Pipeline latencies are left out: an estimate updates the tracker in the
    sample that closes its segment, and the interpolator sees that phase.
    """

    block_log2: int = 2
    gains: Gains = field(default_factory=Gains)
    rate_clamp_ppm: int = 64
    rate_span_log2: int = 1  # cold slope over 512 << value symbols
    rolloff: float = 0.20  # 0.05 to 0.20 take the magnitude instead of the squared envelope
    squared: bool = False  # squared envelope at every roll-off

    def __post_init__(self):
        self.segment = 8 << self.block_log2
        self.phase = 0.0  # unwrapped, samples
        self.rate = 0.0  # samples per symbol slot
        self.phase_valid = False
        self.lock = False
        self.agree = 0
        self.disagree = 0
        self.measure = False
        self.first = None
        self.rate_before = 0.0
        self.restart()
        # interpolator
        self.applied = 0.0
        self.interval = 3
        self.since = 0
        self.taps = [0j, 0j, 0j]
        self.symbol_sum = 0j
        self.symbol_drop = False

    def restart(self, measure=False, rate=None):
        """Empty the window; a cold restart measures the rate, a return may load a stored one."""
        self.measure, self.first, self.terms = measure, None, []
        if rate is not None:
            self.rate = rate
        self.segment_sum = 0j
        self.segment_count = 0
        self.ring = []
        self.reference = None

    def _estimate(self, gear):
        window = sum(self.ring)
        estimate = (-np.angle(window) / (2 * np.pi) * SPS) % SPS
        reference = self.phase if self.reference is None else self.reference
        unwrapped = reference + wrap(estimate - reference % SPS, SPS)
        self.reference = unwrapped
        self.estimates.append(unwrapped)
        if not self.phase_valid:
            self.phase = unwrapped
            self.phase_valid = True
            error = np.inf
        else:
            error = unwrapped - self.phase
            kp = gain(*(self.gains.track_kp if gear else self.gains.acq_kp))
            ki = gain(*(self.gains.track_ki if gear else self.gains.acq_ki))
            self.phase += kp * error
            self.rate_before = self.rate
            self.rate += ki * error / self.segment
        self.errors.append(error)
        self._slope(unwrapped)
        if self.lock:
            self.agree = 0
            self.disagree = self.disagree + 1 if abs(error) >= UNLOCK_TOLERANCE else 0
            if self.disagree == LOCK_COUNT:
                self.lock, self.disagree = False, 0
        else:
            self.disagree = 0
            self.agree = self.agree + 1 if abs(error) < LOCK_TOLERANCE else 0
            if self.agree == LOCK_COUNT:
                self.lock, self.agree = True, 0

    def _slope(self, unwrapped):
        """Cold rate: the mean of the second m full-window estimates less the mean of the first m, over the span."""
        if not self.measure or len(self.ring) < SEGMENTS:
            return
        span = 512 << self.rate_span_log2
        half = span // self.segment
        if self.first is None:
            self.first, self.terms = unwrapped, []
        self.terms.append(unwrapped)
        if len(self.terms) == 2 * half:
            # the loop step of the last estimate still adds to the measured rate
            clamp = self.rate_clamp_ppm * PPM
            step = self.rate - self.rate_before
            slope = (np.mean(self.terms[half:]) - np.mean(self.terms[:half])) / span
            self.rate = float(np.clip(slope, -clamp, clamp)) + step
            self.measure = False

    def run(self, y, blocked=None, gear=None, restart_at=(), hold=None, measure_at=()):
        """Run over matched-filter samples y.

        gear: None to switch to the tracking gear at lock, else a per-sample
        array. Returns a dict of per-symbol outputs and per-sample traces.
        """
        n_samples = len(y)
        blocked = np.zeros(n_samples, bool) if blocked is None else blocked
        hold = np.zeros(n_samples, bool) if hold is None else hold
        restart_at = set(restart_at)
        self.estimates, self.errors = [], []
        symbols, positions, sym_blocked, emit_samples = [], [], [], []
        phase_trace = np.zeros(n_samples)
        lock_trace = np.zeros(n_samples, bool)
        gear_now = False
        for n in range(n_samples):
            if n in restart_at:
                self.restart(measure=n in measure_at)
                self.symbol_drop = True
                self.lock, self.agree, self.disagree = False, 0, 0
                gear_now = False
            if gear is None:
                gear_now = gear_now or self.lock
            else:
                gear_now = bool(gear[n])
            x = y[n]
            # interpolator: strobe on the arrival of sample m+2
            if self.since + 1 == self.interval:
                mu = self.applied % 1.0
                taps = [self.taps[2], self.taps[1], self.taps[0], x]
                symbols.append(lagrange_cubic(taps, mu))
                positions.append(n - 2 + mu)
                sym_blocked.append(bool(blocked[max(n - 3, 0):n + 1].any()))
                emit_samples.append(n)
                target = self.phase % SPS
                step = float(np.clip(wrap(target - self.applied, SPS), -MAX_STEP, MAX_STEP))
                slewed = self.applied + step
                self.interval = SPS + int(np.floor(slewed)) - int(np.floor(self.applied))
                self.applied = slewed % SPS
                self.since = 0
            else:
                self.since += 1
            self.taps = [x] + self.taps[:2]
            # estimator
            index = n % SPS
            power = float(timing_envelope(np.array([x]), self.rolloff, self.squared)[0])
            self.symbol_sum += power * np.exp(-1j * np.pi / 2 * index)
            self.symbol_drop |= bool(blocked[n] or hold[n])
            if index == SPS - 1:
                self.phase += self.rate
                if self.symbol_drop:
                    self.measure = self.measure and self.first is None
                else:
                    self.segment_sum += self.symbol_sum
                    self.segment_count += 1
                    if self.segment_count == self.segment:
                        self.ring = ([self.segment_sum] + self.ring)[:SEGMENTS]
                        self.segment_sum, self.segment_count = 0j, 0
                        if len(self.ring) * self.segment >= MIN_WINDOW:
                            self._estimate(gear_now)
                self.symbol_sum = 0j
                self.symbol_drop = False
            phase_trace[n] = self.phase
            lock_trace[n] = self.lock
        return dict(symbols=np.array(symbols), positions=np.array(positions),
                    blocked=np.array(sym_blocked), emit_samples=np.array(emit_samples),
                    phase=phase_trace, lock=lock_trace, estimates=np.array(self.estimates),
                    errors=np.array(self.errors))


def noise_bandwidth(alpha, beta, segment, length=4096):
    """One-sided noise bandwidth B_L T (symbol rate) of the phase tracker.

    The loop is updated once per segment of `segment` symbols with phase gain
    alpha and rate gain beta/segment per symbol, so per update it is the
    alpha-beta filter H(z) = (alpha z^2 + (beta - alpha) z) /
    (z^2 + (alpha + beta - 2) z + 1 - alpha).
    """
    h = np.zeros(length)
    phase, rate = 0.0, 0.0
    for k in range(length):
        measurement = 1.0 if k == 0 else 0.0
        predicted = phase + rate
        error = measurement - predicted
        phase = predicted + alpha * error
        rate += beta * error
        h[k] = phase
    return float(np.sum(h * h)) / (2 * segment)
