"""Framing transaction model and burst-level frame sync model for the frame sync bench."""

from dataclasses import dataclass, field

UW_PATTERN = 0x49C5E51841FAB377
UW_LENGTH = 64
HEADER_SYMBOLS = 96
GOLAY_POLY = 0xC75
CRC_POLY = 0x07
SCRAMBLER_SEED = 0x7FFF
MAX_PAYLOAD_BYTES = 2040

MOD_BPSK, MOD_QPSK, MOD_8PSK, MOD_RSVD = 0, 1, 2, 3
BITS_PER_SYMBOL = {MOD_BPSK: 1, MOD_QPSK: 2, MOD_8PSK: 3}

SEC_HUNT, SEC_UW, SEC_HEADER, SEC_PAYLOAD = 0, 1, 2, 3
TOK_START, TOK_BYTE, TOK_END, TOK_CLEAN, TOK_SLIPPED, TOK_MISSING, TOK_ABORT, TOK_UNVERIFIED = range(8)
TOKEN_NAMES = ["START", "BYTE", "END", "CLEAN", "SLIPPED", "MISSING", "ABORT", "UNVERIFIED"]
# report verdict field
VERDICT_VERIFIED, VERDICT_UNVERIFIED, VERDICT_SLIPPED = range(3)
REPORT_VERDICT = {TOK_CLEAN: VERDICT_VERIFIED, TOK_UNVERIFIED: VERDICT_UNVERIFIED, TOK_SLIPPED: VERDICT_SLIPPED}

# Gray labels to 8PSK grid index k (phase k*pi/4)
GRAY_TO_K = {
    MOD_BPSK: {0: 0, 1: 4},
    MOD_QPSK: {0b00: 0, 0b01: 2, 0b11: 4, 0b10: 6},
    MOD_8PSK: {0b000: 0, 0b001: 1, 0b011: 2, 0b010: 3,
               0b110: 4, 0b111: 5, 0b101: 6, 0b100: 7},
}
K_TO_GRAY = {mod: {k: label for label, k in table.items()} for mod, table in GRAY_TO_K.items()}

# frame sync timing constants from the framing engineering notes
ROTATE_OFFSET = 32
PAYLOAD_OFFSET = HEADER_SYMBOLS + 1
DESC_LEAD = 24
HEADER_TAP = 10
FIRST_WORD_SYMBOLS = 24
FIRST_WORD_DECODED = FIRST_WORD_SYMBOLS + HEADER_TAP + 6  # newest symbol, UW end at 0
WINDOW_HALF = 2
QUALITY_SYMBOLS = 64  # unblocked payload symbols an unverified verdict looks back over


# ---------------------------------------------------------------------------
# Golay, CRC and header
# ---------------------------------------------------------------------------
def golay_check(info):
    """Check bits {remainder of info(x)*x^11 mod g(x), even parity}."""
    remainder = info << 11
    for bit in range(22, 10, -1):
        if remainder >> bit & 1:
            remainder ^= GOLAY_POLY << (bit - 11)
    remainder &= 0x7FF
    parity = bin((info << 11) | remainder).count("1") & 1
    return (remainder << 1) | parity


def golay_encode(info):
    return (info << 12) | golay_check(info)


_CODEWORDS = None


def golay_decode(word):
    """Nearest codeword within distance 3: (info, ok, errors)."""
    global _CODEWORDS
    if _CODEWORDS is None:
        _CODEWORDS = [golay_encode(info) for info in range(4096)]
    best = min(range(4096), key=lambda info: bin(_CODEWORDS[info] ^ word).count("1"))
    distance = bin(_CODEWORDS[best] ^ word).count("1")
    if distance <= 3:
        return best, True, distance
    return word >> 12, False, 0


def crc8(value, bits):
    crc = 0
    for i in range(bits - 1, -1, -1):
        feedback = ((crc >> 7) & 1) ^ ((value >> i) & 1)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= CRC_POLY
    return crc


@dataclass
class Header:
    modulation: int
    n: int
    p: int
    m: int
    d: int
    b: int
    fc: int
    reserved: int = 0
    crc: int = None  # None: correct CRC

    def body(self):
        return ((self.modulation << 38) | (self.n << 30) | (self.p << 24)
                | ((self.m - 1) << 21) | ((self.d - 1) << 17) | (self.b << 13)
                | (self.fc << 1) | self.reserved)

    def bits(self):
        body = self.body() & ((1 << 40) - 1)
        crc = crc8(body, 40) if self.crc is None else self.crc
        return (body << 8) | crc

    def payload_bytes(self):
        return self.m * self.n

    def desc(self):
        return BurstDesc(self.fc, self.b, self.n, self.p, self.m - 1, self.d - 1, self.modulation)


def header_words(bits48):
    return [golay_encode((bits48 >> (36 - 12 * g)) & 0xFFF) for g in range(4)]


def parse_header(bits48):
    return dict(modulation=bits48 >> 46 & 3, n=bits48 >> 38 & 0xFF, p=bits48 >> 32 & 0x3F,
                m=(bits48 >> 29 & 7) + 1, d=(bits48 >> 25 & 0xF) + 1, b=bits48 >> 21 & 0xF,
                fc=bits48 >> 9 & 0xFFF, crc=bits48 & 0xFF)


def fields_valid(f):
    return (f["modulation"] != MOD_RSVD and 2 <= f["p"] <= 32 and f["p"] < f["n"]
            and f["d"] <= f["n"] and f["m"] * f["n"] <= MAX_PAYLOAD_BYTES and f["b"] < f["d"])


# ---------------------------------------------------------------------------
# Symbols
# ---------------------------------------------------------------------------
def uw_points():
    return [4 * ((UW_PATTERN >> (63 - i)) & 1) for i in range(UW_LENGTH)]


def header_points(bits48, flips=()):
    points = []
    for word in header_words(bits48):
        for i in range(23, -1, -1):
            points.append(4 * ((word >> i) & 1))
    for index in flips:
        points[index] ^= 4
    return points


def scrambler_bits(count):
    state = SCRAMBLER_SEED
    out = []
    for _ in range(count):
        bit = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | bit) & 0x7FFF
        out.append(bit)
    return out


def payload_symbol_count(payload_bytes, modulation):
    bps = BITS_PER_SYMBOL[modulation]
    return -(-8 * payload_bytes // bps)


def payload_points(data, modulation):
    bits = []
    for byte in data:
        bits += [(byte >> (7 - i)) & 1 for i in range(8)]
    bits = [b ^ s for b, s in zip(bits, scrambler_bits(len(bits)))]
    bps = BITS_PER_SYMBOL[modulation]
    bits += [0] * (-len(bits) % bps)
    points = []
    for i in range(0, len(bits), bps):
        label = 0
        for bit in bits[i:i + bps]:
            label = (label << 1) | bit
        points.append(GRAY_TO_K[modulation][label])
    return points


def demap_bits(phase, modulation):
    """Hard decision of a 16-bit phase, Gray bits left-aligned in 3 bits."""
    if modulation == MOD_8PSK:
        k = ((phase + 4096) >> 13) & 7
        return K_TO_GRAY[MOD_8PSK][k]
    if modulation == MOD_QPSK:
        q = ((phase + 8192) >> 14) & 3
        return K_TO_GRAY[MOD_QPSK][2 * q] << 1
    bit = 1 if 16384 < phase < 49152 else 0
    return bit << 2


def descramble_payload(symbol_bits, modulation, payload_bytes, erased, reliability):
    """Bytes of a payload from per-symbol Gray bits: (data, erased, reliability) per byte."""
    bps = BITS_PER_SYMBOL[modulation]
    bits, owner = [], []
    for index, label in enumerate(symbol_bits):
        for i in range(bps):
            bits.append((label >> (2 - i)) & 1)
            owner.append(index)
    scrambler = scrambler_bits(8 * payload_bytes)
    out = []
    for j in range(payload_bytes):
        value = 0
        symbols = set()
        for i in range(8):
            value = (value << 1) | (bits[8 * j + i] ^ scrambler[8 * j + i])
            symbols.add(owner[8 * j + i])
        out.append((value, any(erased[s] for s in symbols), min(reliability[s] for s in symbols)))
    return out


# ---------------------------------------------------------------------------
# Bursts and tokens
# ---------------------------------------------------------------------------
@dataclass(frozen=True)
class BurstDesc:
    fc: int
    b: int
    n: int
    p: int
    m_minus1: int
    d_minus1: int
    modulation: int


@dataclass
class Token:
    kind: int
    desc: BurstDesc = None
    data: int = 0
    erased: int = 0
    reliability: int = 0

    def __repr__(self):
        if self.kind == TOK_BYTE:
            return f"BYTE({self.data:02x},e{self.erased},r{self.reliability})"
        d = self.desc
        flag = ",unshown" if self.erased and self.kind == TOK_SLIPPED else ""
        return f"{TOKEN_NAMES[self.kind]}{flag}(fc{d.fc},b{d.b},n{d.n},p{d.p},m{d.m_minus1 + 1},D{d.d_minus1 + 1},mod{d.modulation})"

    def key(self):
        if self.kind == TOK_BYTE:
            return (self.kind, self.data, self.erased, self.reliability)
        if self.kind in (TOK_CLEAN, TOK_SLIPPED, TOK_UNVERIFIED):
            return (self.kind, self.desc, self.erased)
        return (self.kind, self.desc)


@dataclass
class Burst:
    header: Header
    data: bytes
    flips: tuple = ()              # header symbol indices sent inverted
    uw_blocked: bool = False       # whole UW blocked, so it is not found
    uw_hidden: bool = False        # random points in place of the UW, not blocked, so it is not found
    header_blocked: tuple = ()     # header symbol indices blocked
    tx_modulation: int = None      # payload modulation when the header lies about it
    start: int = 0                 # position of the first UW symbol, set by Stream

    @property
    def uw_end(self):
        return self.start + UW_LENGTH - 1

    @property
    def payload_start(self):
        return self.uw_end + PAYLOAD_OFFSET

    @property
    def modulation(self):
        return self.header.modulation if self.tx_modulation is None else self.tx_modulation

    def payload_symbols(self):
        return payload_symbol_count(len(self.data), self.modulation)

    def length(self):
        return UW_LENGTH + HEADER_SYMBOLS + self.payload_symbols()

    def points(self, rng=None):
        uw = [rng.randrange(8) for _ in range(UW_LENGTH)] if self.uw_hidden else uw_points()
        return uw + header_points(self.header.bits(), self.flips) + payload_points(self.data, self.modulation)


class Stream:
    """Symbols of a lead-in of random points followed by back-to-back bursts."""

    def __init__(self, rng, bursts, lead_in=100, tail=120):
        self.bursts = bursts
        self.points = [rng.randrange(8) for _ in range(lead_in)]
        for burst in bursts:
            burst.start = len(self.points)
            self.points += burst.points(rng)
        self.points += [rng.randrange(8) for _ in range(tail)]
        size = len(self.points)
        self.rotation = [0] * size       # channel rotation in pi/4 steps
        self.blocked = [False] * size
        self.erased = [False] * size     # erased by the demapper for low reliability
        self.reliability = [rng.randrange(40, 256) for _ in range(size)]
        self.jitter = [rng.randrange(-2500, 2500) for _ in range(size)]
        self.quality = [0x40] * size     # short-window Es/N0, log2 in Q4.4
        self.quality_valid = [True] * size
        for burst in bursts:
            if burst.uw_blocked:
                for i in range(burst.start, burst.start + UW_LENGTH):
                    self.blocked[i] = True
            for index in burst.header_blocked:
                self.blocked[burst.start + UW_LENGTH + index] = True

    def shift(self, rng, position, count):
        """Insert count random symbols at position, or delete -count symbols there."""
        lists = ("points", "rotation", "blocked", "erased", "reliability", "jitter", "quality", "quality_valid")
        for name in lists:
            values = getattr(self, name)
            if count > 0:
                fill = {"points": [rng.randrange(8) for _ in range(count)],
                        "rotation": [values[position]] * count, "blocked": [False] * count,
                        "erased": [False] * count, "reliability": [200] * count,
                        "jitter": [0] * count, "quality": [values[position]] * count,
                        "quality_valid": [values[position]] * count}[name]
                values[position:position] = fill
            else:
                del values[position:position - count]
        for burst in self.bursts:
            if burst.start > position:
                burst.start += count

    def rotate_from(self, position, steps):
        for i in range(position, len(self.rotation)):
            self.rotation[i] = (self.rotation[i] + steps) % 8

    def block(self, first, count):
        for i in range(first, first + count):
            self.blocked[i] = True

    def uw_lost(self, burst):
        """The UW is not found: hidden, or blocked whole. A partly blocked UW is not modelled."""
        blocked = sum(self.blocked[burst.start:burst.start + UW_LENGTH])
        if 0 < blocked < UW_LENGTH:
            raise ValueError(f"UW of burst {burst.header.b} partly blocked")
        return burst.uw_hidden or blocked == UW_LENGTH

    def quality_held(self, burst, thresholds):
        """Quality rule of an unverified verdict over the burst's last unblocked payload symbols, against
        the threshold of the modulation the header gave (thresholds by modulation: BPSK, QPSK, 8PSK)."""
        threshold = thresholds[burst.header.modulation]
        first = burst.payload_start
        unblocked = [i for i in range(first, first + burst.payload_symbols()) if not self.blocked[i]]
        last = unblocked[-QUALITY_SYMBOLS:]
        return bool(last) and all(self.quality_valid[i] and self.quality[i] >= threshold for i in last)


# ---------------------------------------------------------------------------
# Burst-level model of frame sync
# ---------------------------------------------------------------------------
@dataclass
class Expected:
    tokens: list = field(default_factory=list)
    descriptors: list = field(default_factory=list)  # (kind, start or (low, high), section, mod, rot, confirm)
    reports: list = field(default_factory=list)      # (desc, esn0, verdict)
    events: dict = field(default_factory=lambda: dict(burst=0, uw_miss=0, header_fail=0, slip=0, unverified=0))
    uw_found: int = 0
    confirms: list = field(default_factory=list)     # modulation of each carrier confirmation
    locked_at_end: bool = False


def burst_spans(open_header):
    size = open_header["m"] * open_header["n"]
    return {mod: UW_LENGTH + HEADER_SYMBOLS + payload_symbol_count(size, mod)
            for mod in (MOD_BPSK, MOD_QPSK, MOD_8PSK)}


def model_frame_sync(stream, miss_limit, restart_at=None, restart_delay=0, threshold=40,
                     verdict_quality=(0x20, 0x20, 0x20), release_at=None):
    """Tokens, descriptors, reports and events that frame sync must produce.

    restart_at is the position of the newest symbol when the restart pulse
    is seen, restart_delay the cycles it comes later than the earliest
    (a burst whose last byte needs that newest symbol ends before a restart
    that is one cycle late). The restart clears the correlator, so a UW is
    found after it when at least threshold of its symbols follow the restart.
    An idle hold acts as a restart at restart_at that lasts until release_at,
    where the controller's restart pulse comes with the release. A restart
    while a header is read sends nothing for that burst, and its payload
    descriptor only when the first Golay word was decoded before the restart.
    The model follows the lock rules of the framing notes burst by
    burst, with exact UW positions, so every candidate either hits a burst's
    UW end or misses. A verdict is given at the next UW position: clean or
    slipped by the rotation of a UW found there, unverified or slipped by the
    quality rule when the position is blocked, and deferred to the next UW
    found when it is missed unblocked.
    """
    exp = Expected()
    by_end = {burst.uw_end: burst for burst in stream.bursts}
    applied = 0           # rotation applied by carrier recovery
    open_frame = None
    expect = None         # (fc, b) expected next
    last_mod = None
    pending = None        # desc awaiting its verdict
    pending_esn0 = None
    pending_quality = False
    held = []             # missing bursts sent after the pending verdict
    state = "HUNT"
    windows = []
    fallback = None
    misses = 0
    search_from = 0       # hunting looks at UW ends from here on

    def header_outcome(burst):
        bits = 0
        word0_ok = True
        golay_ok = True
        points = header_points(burst.header.bits(), burst.flips)
        for g in range(4):
            word = 0
            for sym in points[24 * g:24 * g + 24]:
                word = (word << 1) | (1 if sym == 4 else 0)
            info, ok, _ = golay_decode(word)
            golay_ok &= ok
            if g == 0:
                word0_ok = ok and (info >> 10) != MOD_RSVD
                word0_mod = info >> 10
            bits = (bits << 12) | info
        f = parse_header(bits)
        valid = (golay_ok and not burst.header_blocked
                 and crc8(bits >> 8, 40) == f["crc"] and fields_valid(f))
        if valid and open_frame is not None and open_frame["fc"] == f["fc"]:
            valid = all(open_frame[k] == f[k] for k in ("n", "p", "m", "d"))
        return valid, f, word0_ok, word0_mod

    def next_burst(fc, b, d):
        return (fc + 1) % 4096 if b + 1 == d else fc, 0 if b + 1 == d else b + 1

    def missing_desc():
        return BurstDesc(expect[0], expect[1], open_frame["n"], open_frame["p"],
                         open_frame["m"] - 1, open_frame["d"] - 1, last_mod)

    def restart_check(position):
        return restart_at is not None and position >= restart_at

    def give_verdict(kind, unshown=False):
        # unshown: SLIPPED with no UW that showed the slip, flagged in the erased bit
        nonlocal pending, held
        if pending is not None:
            exp.tokens.append(Token(kind, pending, erased=int(unshown)))
            exp.reports.append((pending, pending_esn0, REPORT_VERDICT[kind]))
            exp.events["unverified"] += int(kind == TOK_UNVERIFIED)
            pending = None
        exp.tokens.extend(Token(TOK_MISSING, desc) for desc in held)
        held = []

    def quality_verdict():
        if pending_quality:
            give_verdict(TOK_UNVERIFIED)
        else:
            give_verdict(TOK_SLIPPED, unshown=True)

    def restart_verdict():
        # no UW after the re-seed can check a pending verdict; one deferred by
        # an unblocked miss is slipped, one still open is judged by its quality
        if held:
            give_verdict(TOK_SLIPPED, unshown=True)
        else:
            quality_verdict()

    def restart_search():
        # hunt descriptors of the restart and of the release, and where hunting resumes
        exp.descriptors.append(("hunt", SEC_HUNT, MOD_BPSK, 0, 0))
        if release_at is None:
            return restart_at + threshold
        if release_at < len(stream.points):
            exp.descriptors.append(("hunt", SEC_HUNT, MOD_BPSK, 0, 0))
        return release_at + threshold

    position_events = []
    # walk UW candidates in time order
    position = 0
    restarted = False
    while True:
        if state == "HUNT":
            candidates = [b for b in stream.bursts
                          if b.uw_end >= search_from and not stream.uw_lost(b)]
            if not candidates:
                break
            burst = candidates[0]
            if not restarted and restart_check(burst.uw_end + 4):
                restarted = True
                restart_verdict()
                search_from = restart_search()
                continue
            from_hunt = True
        else:
            if max(windows) + WINDOW_HALF + 8 >= len(stream.points):
                break  # the stream ends before this search is decided
            found = None
            by_end = {burst.uw_end: burst for burst in stream.bursts}
            for centre in windows:
                for offset in (0, -1, 1, -2, 2):
                    hit = by_end.get(centre + offset)
                    if hit is not None and not stream.uw_lost(hit):
                        found = hit
                        break
                if found is not None:
                    break
            last_window = max(windows)
            if not restarted and restart_check((found.uw_end if found else last_window) + 4):
                restarted = True
                restart_verdict()
                state = "HUNT"
                search_from = restart_search()
                continue
            if found is None:
                exp.events["uw_miss"] += 1
                first_uw = min(windows) - WINDOW_HALF - (UW_LENGTH - 1)
                uw_blocked = any(stream.blocked[first_uw:last_window + WINDOW_HALF + 1])
                if pending is not None and not held and uw_blocked:
                    quality_verdict()
                if pending is not None:
                    held.append(missing_desc())
                else:
                    exp.tokens.append(Token(TOK_MISSING, missing_desc()))
                expect = next_burst(*expect, open_frame["d"])
                misses += 1
                if misses >= max(miss_limit, 1):
                    state = "HUNT"
                    misses = 0
                    exp.descriptors.append(("hunt", SEC_HUNT, MOD_BPSK, 0, 0))
                    search_from = last_window + 1
                else:
                    # carrier recovery runs M = 8 from the first miss up to the next UW found
                    if len(windows) == 1:
                        exp.descriptors.append(("eight", SEC_PAYLOAD, MOD_RSVD, 0, 0))
                    spans = burst_spans(open_frame)
                    windows = sorted(fallback + spans[mod] for mod in spans)
                    fallback = fallback + spans[last_mod]
                continue
            burst = found
            from_hunt = False
            misses = 0

        # UW accepted
        rotation = (stream.rotation[burst.uw_end] - applied) % 8
        applied = (applied + rotation) % 8
        u = burst.uw_end
        if not from_hunt and rotation != 0:
            exp.events["slip"] += 1
        if pending is not None:
            give_verdict(TOK_SLIPPED if rotation else TOK_CLEAN)
        exp.descriptors.append(("fixed", u + ROTATE_OFFSET, SEC_HEADER, MOD_BPSK, rotation, 0))
        valid, f, word0_ok, word0_mod = header_outcome(burst)
        payload_desc = ("fixed", u + PAYLOAD_OFFSET, SEC_PAYLOAD,
                        word0_mod if word0_ok else MOD_RSVD, 0, int(word0_ok))
        if restart_at is not None and not restarted and restart_at < u + HEADER_SYMBOLS + HEADER_TAP + 4:
            # The first word is decoded about three symbols after its last
            # symbol reaches the header tap.
            if restart_at >= u + FIRST_WORD_DECODED:
                exp.descriptors.append(payload_desc)
            elif restart_at > u + FIRST_WORD_SYMBOLS + HEADER_TAP - 1:
                raise ValueError("restart at the first header word's decoding is not modelled")
            restarted = True
            restart_verdict()
            state = "HUNT"
            search_from = restart_search()
            continue
        exp.descriptors.append(payload_desc)
        if valid:
            exp.events["burst"] += 1
            exp.uw_found += 1
            if from_hunt or rotation == 0:
                exp.confirms.append(f["modulation"])
            open_frame = f
            last_mod = f["modulation"]
            desc = burst.header.desc()
            expect = next_burst(f["fc"], f["b"], f["d"])
            span = burst_spans(f)[last_mod]
            exp.descriptors.append(("uw_after", u + span - (UW_LENGTH - 1), SEC_UW, last_mod, 0, 0))
            payload_end = u + HEADER_SYMBOLS + burst.payload_symbols()
            exp.tokens.append(Token(TOK_START, desc))
            late = payload_end + 16 + (0 if restart_delay > 0 else 1)
            if restart_at is not None and not restarted and restart_at < late:
                # restart while the payload is read out
                restarted = True
                exp.tokens += payload_tokens(stream, burst, applied, restart_at)
                exp.tokens.append(Token(TOK_ABORT, desc))
                state = "HUNT"
                search_from = restart_search()
                continue
            exp.tokens += payload_tokens(stream, burst, applied)
            exp.tokens.append(Token(TOK_END, desc))
            pending = desc
            pending_esn0 = (u + PAYLOAD_OFFSET) & 0xFFFF
            pending_quality = stream.quality_held(burst, verdict_quality)
            state = "WINDOW"
            windows = [u + span]
            fallback = u + span
        else:
            exp.events["header_fail"] += 1
            if from_hunt:
                state = "HUNT"
                search_from = u + 1
                exp.descriptors.append(("hunt", SEC_HUNT, MOD_BPSK, 0, 0))
                continue
            exp.tokens.append(Token(TOK_MISSING, missing_desc()))
            first = expect[1] == 0
            expect = next_burst(*expect, open_frame["d"])
            if first:
                state = "HUNT"
                search_from = u + 1
                exp.descriptors.append(("hunt", SEC_HUNT, MOD_BPSK, 0, 0))
            else:
                state = "WINDOW"
                spans = burst_spans(open_frame)
                windows = sorted(u + spans[mod] for mod in spans)
                fallback = u + spans[last_mod]
                exp.descriptors.append(("eight", SEC_PAYLOAD, MOD_RSVD, 0, 0))
    exp.locked_at_end = state == "WINDOW"
    if restart_at is not None and not restarted:
        restart_verdict()
        restart_search()
        exp.locked_at_end = False
    return exp


def payload_tokens(stream, burst, applied, restart_at=None):
    """Byte tokens of a burst as the demapper and frame sync produce them."""
    header = burst.header
    count = burst.payload_symbols()
    first = burst.payload_start
    labels, erased, reliability = [], [], []
    for i in range(count):
        position = first + i
        k = (stream.points[position] + stream.rotation[position] - applied) % 8
        phase = (k * 8192 + stream.jitter[position]) & 0xFFFF
        labels.append(demap_bits(phase, header.modulation))
        erased.append(stream.blocked[position] or stream.erased[position])
        reliability.append(0 if stream.blocked[position] else stream.reliability[position])
    tokens = []
    bps = BITS_PER_SYMBOL[header.modulation]
    for j, (value, gone, rel) in enumerate(
            descramble_payload(labels, header.modulation, header.payload_bytes(), erased, reliability)):
        last_symbol = first + (8 * j + 7) // bps
        if restart_at is not None and last_symbol + 16 > restart_at:
            break
        tokens.append(Token(TOK_BYTE, data=value, erased=int(gone), reliability=rel))
    return tokens
