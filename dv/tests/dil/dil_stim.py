from dataclasses import dataclass

from dil_model import (TOK_ABORT, TOK_BYTE, TOK_CLEAN, TOK_END, TOK_MISSING, TOK_SLIPPED,
                       TOK_START, TOK_UNVERIFIED, Token)

MAX_PAYLOAD = 2040


@dataclass(frozen=True)
class Code:
    n: int
    p: int
    m: int
    d: int

    @property
    def payload(self):
        return self.m * self.n

    @property
    def frame_bytes(self):
        return self.d * self.m * self.n


@dataclass(frozen=True)
class MeetBackstop:
    """Hold the next token until the live frame's backstop instant plus offset cycles."""
    offset: int


def valid_code(code):
    return (2 <= code.p <= 32 and code.p < code.n <= 255 and 1 <= code.m <= 8
            and code.m * code.n <= MAX_PAYLOAD and 1 <= code.d <= 16 and code.d <= code.n)


def random_code(rng, max_frame_bytes=None, large=False):
    """A code within the header validity rules, biased towards short frames."""
    p = rng.randint(2, 32)
    shape = 0.9 if large else rng.random()
    if shape < 0.5:
        n = rng.randint(p + 1, min(255, p + 24))
    elif shape < 0.8:
        n = rng.randint(p + 1, min(255, p + 120))
    else:
        n = rng.randint(max(p + 1, 150), 255)
    m = min(rng.choice([1, 1, 1, 2, 2, 3, 4, 8]), MAX_PAYLOAD // n)
    d = rng.randint(1, min(16, n))
    if large:
        m = rng.randint(1, min(8, MAX_PAYLOAD // n))
        d = rng.randint(8, 16)
    if max_frame_bytes is not None:
        while d * m * n > max_frame_bytes and d > 1:
            d -= 1
        while d * m * n > max_frame_bytes and m > 1:
            m -= 1
    code = Code(n, p, m, d)
    assert valid_code(code)
    return code


def desc(kind, fc, b, code):
    return Token(kind, fc=fc, b=b, n=code.n, p=code.p, m=code.m, d=code.d)


def burst(rng, fc, b, code, erase_rate=0.05, spacing=0.0, count=None):
    """Start, bytes and end of one burst (no verdict)."""
    items = [desc(TOK_START, fc, b, code)]
    count = code.payload if count is None else count
    for _ in range(count):
        if spacing and rng.random() < spacing:
            items.append(rng.randint(1, 3))
        items.append(Token(TOK_BYTE, data=rng.randrange(256),
                           erased=int(rng.random() < erase_rate),
                           reliability=rng.randrange(256)))
    if count == code.payload:
        items.append(desc(TOK_END, fc, b, code))
    return items


def whole_frame(rng, fc, code, verdicts=None, erase_rate=0.05):
    """Every burst of a frame, each with its verdict (CLEAN unless given)."""
    items = []
    for b in range(code.d):
        verdict = TOK_CLEAN if verdicts is None else verdicts.get(b, TOK_CLEAN)
        if verdict == TOK_MISSING:
            items.append(desc(TOK_MISSING, fc, b, code))
        elif verdict == TOK_ABORT:
            items += burst(rng, fc, b, code, erase_rate, count=rng.randrange(code.payload))
            items.append(desc(TOK_ABORT, fc, b, code))
        else:
            items += burst(rng, fc, b, code, erase_rate)
            items.append(desc(verdict, fc, b, code))
    return items


class RandomStream:
    """Frames with missing, late, repeated, slipped and aborted bursts and gaps.

    items() returns the stream as a list of Tokens, ints and MeetBackstop markers,
    an int being that many idle cycles. A frame held for the backstop (at the
    rate meet_backstop) leaves one burst without a token, or its last burst
    without a verdict, and the next frame's first token is aimed at its
    backstop instant.
    """

    def __init__(self, rng, frames, max_frame_bytes=6000, long_gap=0, code_change=0.4,
                 event_rate=1.0, spacing=0.05, large_codes=False, meet_backstop=0.0):
        self.rng = rng
        self.large_codes = large_codes
        self.frames = frames
        self.max_frame_bytes = max_frame_bytes
        self.long_gap = long_gap  # cycles of a gap past the backstop, 0 for none
        self.code_change = code_change
        self.event_rate = event_rate
        self.spacing = spacing
        self.meet_backstop = meet_backstop

    def event(self, probability):
        return self.rng.random() < probability * self.event_rate

    def items(self):
        rng = self.rng
        fc = rng.randrange(4096)
        code = random_code(rng, self.max_frame_bytes, self.large_codes)
        previous = None  # (fc, code) of the frame before
        held = False
        items = []
        for index in range(self.frames):
            old_code = code
            if index and rng.random() < self.code_change:
                code = random_code(rng, self.max_frame_bytes, self.large_codes)
            last = index == self.frames - 1
            aimed = held
            if aimed:
                items.append(MeetBackstop(rng.choice([-1, 0, 0, 1])))
            held = not last and self.meet_backstop and rng.random() < self.meet_backstop
            first_b = 0
            # burst 0 lost at a code change: flywheel sends the old code
            if index and code.d > 1 and (rng.random() < 0.5 if aimed else self.event(0.1)):
                items.append(desc(TOK_MISSING, fc, 0, old_code))
                first_b = 1
            elif code.d > 1 and self.event(0.08):
                first_b = rng.randint(1, code.d - 1)
            last_b = code.d - 1
            if not last and code.d > 1 and self.event(0.08):
                last_b = rng.randint(first_b, code.d - 1)
            # burst of a held frame with no token, or only its verdict missing
            silent_b, no_verdict_b = None, None
            if held:
                if first_b < last_b and rng.random() < 0.7:
                    silent_b = rng.randint(first_b + 1, last_b)
                else:
                    no_verdict_b = last_b

            for b in range(first_b, last_b + 1):
                if b == silent_b:
                    continue
                if b == no_verdict_b:
                    items += burst(rng, fc, b, code, spacing=self.spacing)
                    continue
                roll = rng.random()
                if roll < 0.07 * self.event_rate:
                    items.append(desc(TOK_MISSING, fc, b, code))
                elif roll < 0.12 * self.event_rate:
                    count = rng.randrange(code.payload)
                    items += burst(rng, fc, b, code, spacing=self.spacing, count=count)
                    items.append(desc(TOK_ABORT, fc, b, code))
                else:
                    items += burst(rng, fc, b, code, erase_rate=rng.choice([0, 0.02, 0.3]),
                                   spacing=self.spacing)
                    verdict = TOK_SLIPPED if self.event(0.08) else TOK_CLEAN
                    # every fifth clean burst is unverified, with no extra draw so that the seeds hold
                    if verdict == TOK_CLEAN and (fc + b) % 5 == 0:
                        verdict = TOK_UNVERIFIED
                    items.append(desc(verdict, fc, b, code))
                    if not last and self.event(0.02):
                        items += burst(rng, fc, b, code, spacing=self.spacing)
                        items.append(desc(TOK_CLEAN, fc, b, code))
                # late burst of the frame before, once this frame has started
                if previous is not None and b == first_b and self.event(0.15):
                    late_fc, late_code = previous
                    late_b = rng.randrange(late_code.d)
                    items += burst(rng, late_fc, late_b, late_code)
                    items.append(desc(TOK_CLEAN, late_fc, late_b, late_code))
                if self.event(0.05):
                    items.append(rng.randint(1, 60))
                if self.long_gap and not last and self.event(0.03):
                    items.append(self.long_gap)

            previous = (fc, code)
            if self.event(0.03):
                fc = (fc + rng.randint(1, 4096 - 16)) % 4096
            else:
                fc = (fc + 1) % 4096

        # the last frame gets a verdict for every burst
        last_fc = previous[0]
        for b in range(code.d):
            items.append(desc(TOK_MISSING, last_fc, b, code))
        return items


class Backpressure:
    """cw_ready_i pattern in segments: held high, held low, or random."""

    def __init__(self, rng, high=0.5, low=0.2, max_low=3000):
        self.rng = rng
        self.high = high
        self.low = low
        self.max_low = max_low
        self.left = 0
        self.mode = "high"
        self.probability = 1.0

    def __call__(self, cycle):
        if self.left == 0:
            roll = self.rng.random()
            if roll < self.high:
                self.mode, self.left = "high", self.rng.randint(10, 3000)
            elif roll < self.high + self.low:
                self.mode, self.left = "low", self.rng.randint(1, self.max_low)
            else:
                self.mode, self.left = "random", self.rng.randint(10, 2000)
                self.probability = self.rng.choice([0.1, 0.5, 0.9])
        self.left -= 1
        if self.mode == "high":
            return 1
        if self.mode == "low":
            return 0
        return int(self.rng.random() < self.probability)
