from collections import deque
from dataclasses import dataclass, field

TOK_START, TOK_BYTE, TOK_END, TOK_CLEAN, TOK_SLIPPED, TOK_MISSING, TOK_ABORT, TOK_UNVERIFIED = range(8)

CLOSED_FRAMES = 16        # counters 1..15 behind the last frame are closed
BURST_OVERHEAD = 64 + 96  # UW and header symbols
BACKSTOP_SLACK = 0        # symbols past the all-BPSK frame
BANK_SLACK = 16           # bytes still to leave when the bank may already be free
BACKSTOP_MARGIN = 8       # cycles either side of the backstop instant
BACKSTOP_OFFSET = 1       # last counted symbol pulse to the close
RELOAD_DELAY = 6          # parameter reload to the earliest backstop close


@dataclass
class Token:
    kind: int
    fc: int = 0
    b: int = 0
    n: int = 3
    p: int = 2
    m: int = 1
    d: int = 1
    data: int = 0
    erased: int = 0
    reliability: int = 0

    def pack(self):
        value = self.kind
        value = (value << 12) | self.fc
        value = (value << 4) | self.b
        value = (value << 8) | self.n
        value = (value << 6) | self.p
        value = (value << 3) | (self.m - 1)
        value = (value << 4) | (self.d - 1)
        value = (value << 2) | 0
        value = (value << 8) | self.data
        value = (value << 1) | self.erased
        value = (value << 8) | self.reliability
        return value


@dataclass(frozen=True)
class Beat:
    data: int
    erased: int
    cw_first: int
    cw_last: int
    frame_first: int
    n: int
    p: int

    @staticmethod
    def unpack(value):
        p = value & 0x3F
        n = (value >> 6) & 0xFF
        frame_first = (value >> 14) & 1
        cw_last = (value >> 15) & 1
        cw_first = (value >> 16) & 1
        erased = (value >> 17) & 1
        data = (value >> 18) & 0xFF
        return Beat(data, erased, cw_first, cw_last, frame_first, n, p)


@dataclass
class Frame:
    """A frame that got a bank, from its opening to its last beat out."""
    fc: int
    n: int
    p: int
    m: int
    d: int
    received: dict = field(default_factory=dict)  # frame byte -> (data, erased)
    present: set = field(default_factory=set)
    closed: bool = False
    expected: list = None
    out: int = 0

    @property
    def payload(self):
        return self.m * self.n

    @property
    def codewords(self):
        return self.m * self.d

    @property
    def total(self):
        return self.n * self.codewords

    def close(self):
        self.closed = True
        beats = []
        for c in range(self.codewords):
            for i in range(self.n):
                j = i * self.codewords + c
                if j // self.payload in self.present:
                    data, erased = self.received[j]
                else:
                    data, erased = 0, 1
                beats.append(Beat(data, erased, int(i == 0), int(i == self.n - 1),
                                  int(c == 0), self.n, self.p))
        self.expected = beats


class DeinterleaverModel:
    """Token stream in, codeword beats out, from the rules of the deinterleaver notes.

    Bank timing is the one thing the model cannot know, so a start that needs a
    bank inside the race window answers "either", and the testbench settles it
    from the overflow pulse.
    """

    def __init__(self, symbols):
        self.symbols = symbols  # SymbolClock of the bench
        self.state = "none"  # none, open, pending, dropped, closed
        self.fc = 0
        self.last_b = 0
        self.code = None     # (n, p, m, d) of the live frame
        self.verdict = set()
        self.frame = None    # Frame while the live frame holds a bank
        self.burst = None    # [b, position] of the burst taking bytes
        self.frames = deque()  # frames with a bank whose beats are not all out
        self.deadline = None
        self.deadline_low = None  # a symbol pulse in the opening token's cycle may count
        self.open_cycle = 0
        self.overflow_cycles = []
        self.dropped_cycles = []
        self.pending_bank = None  # (cycle, code) waiting for the testbench to settle

    # ------------------------------------------------------------------
    # helpers
    def live(self):
        return self.state in ("open", "pending", "dropped")

    def behind(self, fc):
        gap = (self.fc - fc) % 4096
        return self.state != "none" and 0 < gap < CLOSED_FRAMES

    def limit_symbols(self):
        n, _, m, d = self.code
        return d * (BURST_OVERHEAD + 8 * m * n) + BACKSTOP_SLACK

    def close_live(self):
        if self.state == "open":
            # a burst that ended with no verdict yet may be rotated, so it is read as erased
            self.frame.present &= self.verdict
            self.frame.close()
        self.burst = None
        self.state = "closed"

    def bank_free(self):
        """True, False or None (either) for a frame that needs a bank now."""
        held = [f for f in self.frames if f.out < f.total]
        if len(held) < 2:
            return True
        # With three, the oldest has released its bank to a start that won the race and only its
        # last bytes are still in the read pipeline, so the two younger frames hold the banks.
        assert len(held) <= 3, "more frames held than banks"
        return None if held[-2].total - held[-2].out <= BANK_SLACK else False

    # ------------------------------------------------------------------
    # backstop
    def backstop_window(self, cycle):
        return self.live() and self.deadline_low - BACKSTOP_MARGIN <= cycle <= self.deadline + BACKSTOP_MARGIN

    def advance(self, cycle):
        if self.live() and cycle >= self.deadline_low - BACKSTOP_MARGIN:
            self.close_live()

    # ------------------------------------------------------------------
    # bank for a burst start
    def take_bank(self, cycle, token):
        free = self.bank_free()
        if free is None:
            self.pending_bank = (cycle, token)
            return "either"
        self.settle_bank(free, cycle, token)
        return "ok"

    def settle_bank(self, accepted, cycle, token):
        n, p, m, d = self.code
        if accepted:
            self.state = "open"
            self.frame = Frame(self.fc, n, p, m, d)
            self.frames.append(self.frame)
            self.burst = [token.b, 0]
        else:
            self.state = "dropped"
            self.frame = None
            self.overflow_cycles.append(cycle)
        self.pending_bank = None

    def load_code(self, token, cycle, restart):
        """Parameters from a token; restart is a new frame, else a pending one."""
        self.code = (token.n, token.p, token.m, token.d)
        if restart:
            self.open_cycle = cycle
        count = self.limit_symbols()
        late = self.symbols.nth_after(self.open_cycle, count, inclusive=False)
        early = self.symbols.nth_after(self.open_cycle, count, inclusive=True)
        self.deadline = max(late + BACKSTOP_OFFSET, cycle + RELOAD_DELAY)
        self.deadline_low = max(early + BACKSTOP_OFFSET, cycle + RELOAD_DELAY)

    # ------------------------------------------------------------------
    def process(self, token, cycle):
        """Apply one token; returns "ok" or "either" (bank to be settled)."""
        self.advance(cycle)
        result = "ok"
        kind = token.kind
        same = token.fc == self.fc
        known_closed = self.behind(token.fc) or (same and self.state == "closed")
        in_frame = self.live() and same

        if kind == TOK_START:
            if known_closed:
                self.dropped_cycles.append(cycle)
            elif in_frame and token.b <= self.last_b:
                self.dropped_cycles.append(cycle)
                self.close_live()
            elif in_frame:
                self.last_b = token.b
                if self.state == "pending":
                    self.load_code(token, cycle, restart=False)
                    result = self.take_bank(cycle, token)
                elif self.state == "open":
                    self.burst = [token.b, 0]
            else:
                if self.live():
                    self.close_live()
                self.fc = token.fc
                self.last_b = token.b
                self.verdict = set()
                self.load_code(token, cycle, restart=True)
                result = self.take_bank(cycle, token)

        elif kind == TOK_MISSING:
            if in_frame:
                if token.b < self.code[3]:
                    self.verdict.add(token.b)
                self.last_b = max(self.last_b, token.b)
            elif not known_closed:
                if self.live():
                    self.close_live()
                self.state = "pending"
                self.frame = None
                self.fc = token.fc
                self.last_b = token.b
                self.verdict = {token.b} if token.b < token.d else set()
                self.load_code(token, cycle, restart=True)

        elif kind in (TOK_CLEAN, TOK_UNVERIFIED, TOK_SLIPPED, TOK_ABORT):
            if in_frame and token.b < self.code[3]:
                self.verdict.add(token.b)
                if kind == TOK_SLIPPED and self.frame is not None:
                    self.frame.present.discard(token.b)
            if kind == TOK_ABORT:
                self.burst = None

        elif kind == TOK_END:
            if self.burst is not None:
                b, position = self.burst
                if same and token.b == b and position == self.frame.payload:
                    self.frame.present.add(b)
                self.burst = None

        elif kind == TOK_BYTE:
            if self.burst is not None and self.burst[1] < self.frame.payload:
                b, position = self.burst
                self.frame.received[b * self.frame.payload + position] = (token.data,
                                                                           token.erased)
                self.burst[1] += 1

        if self.live() and self.pending_bank is None:
            if all(b in self.verdict for b in range(self.code[3])):
                self.close_live()
        return result

    def settle(self, accepted):
        cycle, token = self.pending_bank
        self.settle_bank(accepted, cycle, token)
        if self.live() and all(b in self.verdict for b in range(self.code[3])):
            self.close_live()

    # ------------------------------------------------------------------
    # output side
    def take_beat(self, beat):
        """Check one beat against the oldest frame; returns an error or None."""
        if not self.frames:
            return f"beat {beat} with no frame expected"
        frame = self.frames[0]
        if not frame.closed:
            return f"beat of frame {frame.fc} before it was readable"
        want = frame.expected[frame.out]
        if beat != want:
            return (f"frame {frame.fc} beat {frame.out} (codeword {frame.out // frame.n}, "
                    f"byte {frame.out % frame.n}): got {beat}, expected {want}")
        frame.out += 1
        if frame.out == frame.total:
            self.frames.popleft()
        return None

    def drained(self):
        return not self.frames
