"""Offset store of one path: 16 carriers of frequency, drift, stamp and order set.

The model works on events in the order the bench applies them. Frequencies are
signed FCW (cycles per sample times 2^32), drift is FCW per tick times 2^16 and
ticks are the 32-bit tick count.
"""

from dataclasses import dataclass, replace

ENTRIES = 16
FCW_BITS = 32
TICK_BITS = 32
DRIFT_FRAC_BITS = 16
TICK_MASK = (1 << TICK_BITS) - 1

WORD_FCW, WORD_DRIFT, WORD_STAMP, WORD_INFO = range(4)
INFO_VALID = 1 << 0
INFO_ORDERS_SHIFT = 1  # order set, [3:1]: BPSK, QPSK, 8PSK
INFO_STALE = 1 << 8
INFO_RATE_SHIFT = 12  # timing rate, 20 bits
RATE_MASK = 0xFFFFF
ORDER_BITS = {0: 1, 1: 2, 2: 4, 3: 4}  # mod_e to its bit of the order set, the reserved code as 8PSK
AGE_MAX = TICK_MASK  # stale age when the bound never reaches half the window
DRIFT_HOLD_STEPS = 2  # alpha-beta steps after a re-anchor that keep the drift


def wrap(value, bits=FCW_BITS):
    """Two's complement value of the low bits."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits=FCW_BITS):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def shift_right(value, shift, rounding):
    """Arithmetic right shift: "floor" rounds toward minus infinity, "convergent" to the nearest,
    ties to even."""
    if shift <= 0:
        return value << -shift
    if rounding == "floor":
        return value >> shift
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


@dataclass
class Entry:
    valid: bool = False
    orders: int = 0  # order set: bit 0 BPSK, 1 QPSK, 2 8PSK
    stamp: int = 0
    drift: int = 0
    fcw: int = 0
    stale: bool = False
    rate: int = 0  # timing rate of the carrier, Q6.26 in 20 bits, signed

    def word(self, index):
        """Register word as read through the window, unsigned."""
        if index == WORD_FCW:
            return self.fcw & 0xFFFFFFFF
        if index == WORD_DRIFT:
            return self.drift & 0xFFFFFFFF
        if index == WORD_STAMP:
            return self.stamp & TICK_MASK
        return (int(self.valid) | (self.orders << INFO_ORDERS_SHIFT) | (INFO_STALE if self.stale else 0)
                | (self.rate & RATE_MASK) << INFO_RATE_SHIFT)


@dataclass
class Config:
    update_log2: int = 10  # U, STORE[3:0]
    alpha_shift: int = 1  # STORE[7:4]
    beta_shift: int = 7  # STORE[11:8]
    window: int = 0x0080_0000  # SEARCH_WINDOW, FCW
    freq_error: int = 38_400  # STORE_ERROR[15:0], FCW
    drift_error: int = 38_339  # STORE_ERROR[31:16], FCW per tick * 2^16


@dataclass
class Prediction:
    hit: bool
    fcw: int
    orders: int
    age: int
    rate: int
    bound: int


def merge_bytes(old, new, strobe):
    """Bytes of new where the strobe is set, of old elsewhere (32-bit words, unsigned)."""
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask | new & mask) & 0xFFFFFFFF


class OffsetStore:
    """Reference model of the offset store.

    rounding names the right shifts of the tracker: "floor" (arithmetic shift) or "convergent"
    (ties to even, as the rounding and saturation unit does).
    """

    def __init__(self, config=None, rounding="floor"):
        self.config = config or Config()
        self.rounding = rounding
        self.entries = [Entry() for _ in range(ENTRIES)]
        self.track = False
        self.ticks_tracked = 0
        self.carrier = 0
        self.anchored = False  # a write since trust began; the next one is an alpha-beta step
        self.drift_hold = 0  # steps left that keep the drift
        self.saturations = 0
        self.confirmed = False  # confirm since the last withdrawal
        self.inputs = dict(track=False, timing_gear=False, timing_lock=False, crec_gear=False, crec_lock=False,
                           carrier_select=0)

    def snapshot(self):
        return [replace(entry) for entry in self.entries]

    # ERROR BOUND AND STALE
    def bound(self, age):
        """Error bound of a prediction at an age: fe + floor(de * age / 2^16), FCW."""
        return self.config.freq_error + ((self.config.drift_error * age) >> DRIFT_FRAC_BITS)

    def stale_age(self):
        """The first age whose bound reaches half the window, found by search rather than by the
        hardware's division; AGE_MAX when no age below it does."""
        half = self.config.window >> 1
        if self.bound(0) >= half:
            return 0
        if self.bound(AGE_MAX) < half:
            return AGE_MAX
        low, high = 0, AGE_MAX  # bound(low) < half <= bound(high)
        while high - low > 1:
            middle = (low + high) // 2
            if self.bound(middle) >= half:
                high = middle
            else:
                low = middle
        return high

    def age(self, entry, now):
        """Ticks since the stamp, saturated at the stale age."""
        limit = self.stale_age()
        if entry.stale:
            return limit
        return min((now - entry.stamp) & TICK_MASK, limit)

    def update_stale(self, now):
        """Mark every entry whose age has reached the stale age; the flag holds until the entry is
        written."""
        limit = self.stale_age()
        for entry in self.entries:
            if ((now - entry.stamp) & TICK_MASK) >= limit:
                entry.stale = True

    # TRUST
    def loops_held(self):
        return (self.inputs["timing_gear"] and self.inputs["timing_lock"],
                self.inputs["crec_gear"] and self.inputs["crec_lock"])

    def drive(self, carrier=None, **changes):
        """New levels of the entry index, the controller's track, the loop gears and locks and CTRL
        carrier select, all in one cycle. A new entry index, a carrier select away from the entry,
        or a loop leaving its lock or tracking gear withdraws the confirm."""
        before = self.loops_held()
        self.inputs.update(changes)
        after = self.loops_held()
        moved = carrier is not None and carrier != self.carrier
        if carrier is not None:
            self.carrier = carrier
        if moved or any(was and not now for was, now in zip(before, after)) or not self.same_carrier():
            self.confirmed = False
        self._trust()

    def same_carrier(self):
        return self.inputs["carrier_select"] == self.carrier

    def restart(self):
        """A restart pulse of the controller (search, retry, blockage, carrier change, lock lost)."""
        self.confirmed = False
        self._trust()

    def _trust(self):
        self.set_track(self.confirmed and self.inputs["track"] and all(self.loops_held()) and self.same_carrier())

    # HARDWARE WRITES
    def confirm(self, index, modulation):
        """A UW and header on the carrier: opens trust and adds the header's modulation to the order
        set of the entry, valid or not, and writes nothing else."""
        entry = self.entries[index]
        entry.orders |= ORDER_BITS[modulation]
        if self.same_carrier():
            self.confirmed = True
        self._trust()

    def set_track(self, track):
        """Trust as it results. The interval restarts at its rise, and its fall makes the next write a
        re-anchor."""
        if track and not self.track:
            self.ticks_tracked = 0
        if not track:
            self.anchored = False
        self.track = track

    def tick(self):
        """One tick_i while the tracker may run; True when an update is due. The tick that ends an
        interval belongs to it, so a change in the tick's own cycle must be applied before the tick,
        and a withdrawal there drops the update."""
        if not self.track:
            return False
        self.ticks_tracked += 1
        if self.ticks_tracked >= 1 << self.config.update_log2:
            self.ticks_tracked = 0
            return True
        return False

    def skip(self):
        """An interval that fell due while the previous update was in flight: nothing is written, and
        the next write re-anchors, because the entry then misses an interval."""
        self.anchored = False

    def tracker_terms(self, entry, measured):
        """Predicted frequency, new frequency, new drift and saturation of one alpha-beta step.

        The predicted and new frequencies wrap to 32 bits as the NCO does, the residual is exact
        and the new drift saturates to 32 bits.
        """
        u = self.config.update_log2
        predicted = wrap(entry.fcw + shift_right(entry.drift << u, DRIFT_FRAC_BITS, self.rounding))
        residual = measured - predicted
        fcw = wrap(predicted + shift_right(residual, self.config.alpha_shift, self.rounding))
        exact = entry.drift + shift_right(residual << DRIFT_FRAC_BITS, self.config.beta_shift + u, self.rounding)
        drift = saturate(exact)
        return predicted, fcw, drift, drift != exact

    def is_anchor(self, index):
        """The next write of the entry re-anchors it: first since trust began, or the entry is invalid."""
        return not self.anchored or not self.entries[index].valid

    def write_terms(self, index, measured, rate=0, order=0):
        """Entry after a write due now, and whether its drift saturated, without applying it."""
        entry = self.entries[index]
        orders = entry.orders | ORDER_BITS[order]
        if self.is_anchor(index):
            drift = entry.drift if entry.valid else 0
            return replace(entry, valid=True, fcw=wrap(measured), drift=drift, orders=orders, rate=rate), False
        _, fcw, drift, saturated = self.tracker_terms(entry, wrap(measured))
        if self.drift_hold:
            drift, saturated = entry.drift, False
        return replace(entry, fcw=fcw, drift=drift, orders=orders, rate=rate), saturated

    def track_update(self, index, measured, now, rate=0, order=0):
        """The write of an interval held with trust: a re-anchor (frequency, stamp, drift kept) or an
        alpha-beta step. measured, rate and order are those of the tick that ended the interval, and
        now is the tick count after that tick, however many ticks come before the write lands.
        Returns True when the drift saturated."""
        anchor = self.is_anchor(index)
        entry, saturated = self.write_terms(index, measured, rate, order)
        self.entries[index] = replace(entry, stamp=now & TICK_MASK, stale=False)
        self.drift_hold = DRIFT_HOLD_STEPS if anchor else max(self.drift_hold - 1, 0)
        self.anchored = self.track
        self.saturations += int(saturated)
        return saturated

    # PREDICTION
    def predict(self, index, now):
        """Hit when valid and not stale: the bound at the entry's age is below half the window, and
        the age is below AGE_MAX."""
        entry = self.entries[index]
        age = self.age(entry, now)
        stale = entry.stale or ((now - entry.stamp) & TICK_MASK) >= self.stale_age()
        offset = (entry.drift * age) >> DRIFT_FRAC_BITS
        return Prediction(entry.valid and not stale, wrap(entry.fcw + offset), entry.orders, age, entry.rate,
                          self.bound(age))

    # REGISTER WINDOW
    def register_write(self, address, data, strobe, now):
        index, word = address >> 2 & 0xF, address & 3
        entry = self.entries[index]
        if word != WORD_STAMP and index == self.carrier:
            self.anchored = False
        if word == WORD_FCW:
            entry.fcw = wrap(merge_bytes(entry.fcw & 0xFFFFFFFF, data, strobe))
        elif word == WORD_DRIFT:
            entry.drift = wrap(merge_bytes(entry.drift & 0xFFFFFFFF, data, strobe))
        elif word == WORD_INFO:
            if strobe & 1:
                entry.valid = bool(data & INFO_VALID)
                entry.orders = data >> INFO_ORDERS_SHIFT & 7
            return
        else:
            return
        entry.stamp = now & TICK_MASK
        entry.stale = False

    def register_read(self, address):
        return self.entries[address >> 2 & 0xF].word(address & 3)
