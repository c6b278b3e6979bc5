import functools
from dataclasses import dataclass, field

import numpy as np
import reedsolo

# FRAMING CONSTANTS
UW_LENGTH = 64
UW_PATTERN = 0x49C5_E518_41FA_B377
HEADER_BITS = 48
HEADER_SYMBOLS = 96
GOLAY_POLY = 0xC75
HEADER_CRC_POLY = 0x07
SCRAMBLER_SEED = 0x7FFF
MAX_PAYLOAD_BYTES = 2040
MIN_PARITY = 2
MAX_PARITY = 32
MAX_DEPTH = 16
MAX_CW_PER_BURST = 8

MOD_BPSK = 0
MOD_QPSK = 1
MOD_8PSK = 2
MOD_RSVD = 3
MODULATIONS = (MOD_BPSK, MOD_QPSK, MOD_8PSK)
MOD_NAMES = {MOD_BPSK: "BPSK", MOD_QPSK: "QPSK", MOD_8PSK: "8PSK"}


def bits_per_symbol(modulation):
    return modulation + 1


# GRAY MAPS
# 8PSK label of grid point k; QPSK and BPSK labels are its leading bits
LABEL_OF_K = (0b000, 0b001, 0b011, 0b010, 0b110, 0b111, 0b101, 0b100)
K_OF_LABEL = {
    MOD_BPSK: {0b0: 0, 0b1: 4},
    MOD_QPSK: {0b00: 0, 0b01: 2, 0b11: 4, 0b10: 6},
    MOD_8PSK: {LABEL_OF_K[k]: k for k in range(8)},
}


def label_of_k(k, modulation):
    """Gray label of grid point k for a modulation (k must be on its subset)."""
    return LABEL_OF_K[k % 8] >> (2 - modulation)


def slice_k(k, modulation):
    """Nearest point of the modulation's subset to grid point k (ties go up)."""
    step = 8 >> bits_per_symbol(modulation)
    return ((k + step // 2) // step * step) % 8 if step > 1 else k % 8


# BIT HELPERS
def int_to_bits(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def bits_to_int(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


def bytes_to_bits(data):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8)).astype(np.uint8)


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


# GOLAY(24,12)
def golay_remainder(info):
    rem = info << 11
    for bit in range(22, 10, -1):
        if (rem >> bit) & 1:
            rem ^= GOLAY_POLY << (bit - 11)
    return rem & 0x7FF


def golay_encode(info):
    info &= 0xFFF
    word = (info << 12) | (golay_remainder(info) << 1)
    return word | (bin(word).count("1") & 1)


@functools.lru_cache(maxsize=1)
def _golay_codebook():
    return np.array([golay_encode(info) for info in range(4096)], dtype=np.uint32)


def _popcount32(values):
    values = values.astype(np.uint32)
    count = np.zeros(values.shape, dtype=np.uint32)
    for shift in range(24):
        count += (values >> np.uint32(shift)) & np.uint32(1)
    return count


def golay_decode(word):
    """Return (info, bit errors) or (None, None) when 4 or more errors are seen."""
    distance = _popcount32(_golay_codebook() ^ np.uint32(word & 0xFFFFFF))
    best = int(np.argmin(distance))
    if distance[best] > 3:
        return None, None
    return best, int(distance[best])


# HEADER
def crc8(bits):
    crc = 0
    for bit in bits:
        feedback = ((crc >> 7) & 1) ^ int(bit)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= HEADER_CRC_POLY
    return crc


@dataclass
class Header:
    modulation: int
    n: int
    p: int
    m: int
    depth: int
    b: int
    frame_count: int
    reserved: int = 0
    crc: int | None = None  # None: computed on packing

    def pack_fields(self):
        value = (self.modulation & 3) << 46
        value |= (self.n & 0xFF) << 38
        value |= (self.p & 0x3F) << 32
        value |= ((self.m - 1) & 7) << 29
        value |= ((self.depth - 1) & 0xF) << 25
        value |= (self.b & 0xF) << 21
        value |= (self.frame_count & 0xFFF) << 9
        value |= (self.reserved & 1) << 8
        return value

    def pack(self):
        value = self.pack_fields()
        crc = crc8(int_to_bits(value >> 8, 40)) if self.crc is None else self.crc
        return value | (crc & 0xFF)

    @classmethod
    def unpack(cls, value):
        return cls(
            modulation=(value >> 46) & 3,
            n=(value >> 38) & 0xFF,
            p=(value >> 32) & 0x3F,
            m=((value >> 29) & 7) + 1,
            depth=((value >> 25) & 0xF) + 1,
            b=(value >> 21) & 0xF,
            frame_count=(value >> 9) & 0xFFF,
            reserved=(value >> 8) & 1,
            crc=value & 0xFF,
        )

    def crc_ok(self):
        return self.crc == crc8(int_to_bits(self.pack_fields() >> 8, 40))

    def code(self):
        return Code(self.n, self.p, self.m, self.depth)


def header_fields_valid(header, open_code=None, open_frame_count=None):
    """Field rules of a header that passed Golay and CRC (no blocking here)."""
    if header.modulation == MOD_RSVD:
        return False
    if not (MIN_PARITY <= header.p <= MAX_PARITY) or header.p >= header.n:
        return False
    if header.depth > header.n or header.m * header.n > MAX_PAYLOAD_BYTES:
        return False
    if header.b >= header.depth:
        return False
    if open_code is not None and header.frame_count == open_frame_count:
        if header.code() != open_code:
            return False
    return True


def header_words(value):
    """Four Golay codewords of a 48-bit header, in sending order."""
    return [golay_encode((value >> (36 - 12 * g)) & 0xFFF) for g in range(4)]


def header_bits(value):
    bits = []
    for word in header_words(value):
        bits += int_to_bits(word, 24)
    return bits


def decode_header_bits(bits):
    """Golay-decode 96 hard bits; return (Header or None, total bit errors)."""
    value = 0
    errors = 0
    for g in range(4):
        info, count = golay_decode(bits_to_int(bits[24 * g:24 * g + 24]))
        if info is None:
            return None, None
        value = (value << 12) | info
        errors += count
    return Header.unpack(value), errors


# SCRAMBLER
def prbs(count, seed=SCRAMBLER_SEED):
    state = seed
    out = np.zeros(count, dtype=np.uint8)
    for i in range(count):
        bit = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | bit) & 0x7FFF
        out[i] = bit
    return out


@functools.lru_cache(maxsize=4)
def _prbs_cached(count):
    return prbs(count)


def scramble(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return bits ^ _prbs_cached(MAX_PAYLOAD_BYTES * 8)[: len(bits)]


# SYMBOL MAPPING
def bits_to_k(bits, modulation):
    """Group bits MSB first into symbols (caller pads) and map to grid points."""
    width = bits_per_symbol(modulation)
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, width)
    labels = bits @ (1 << np.arange(width - 1, -1, -1))
    table = np.array([K_OF_LABEL[modulation][label] for label in range(1 << width)])
    return table[labels]


def k_to_bits(ks, modulation):
    width = bits_per_symbol(modulation)
    labels = np.array([label_of_k(int(k), modulation) for k in ks], dtype=np.int64)
    shifts = np.arange(width - 1, -1, -1)
    return ((labels[:, None] >> shifts) & 1).astype(np.uint8).reshape(-1)


def payload_symbol_count(payload_bytes, modulation):
    return -(-8 * payload_bytes // bits_per_symbol(modulation))


def payload_to_k(payload, modulation):
    bits = scramble(bytes_to_bits(payload))
    width = bits_per_symbol(modulation)
    pad = (-len(bits)) % width
    bits = np.concatenate([bits, np.zeros(pad, dtype=np.uint8)])
    return bits_to_k(bits, modulation)


def k_to_payload(ks, modulation, payload_bytes):
    bits = k_to_bits(ks, modulation)[: 8 * payload_bytes]
    return bits_to_bytes(scramble(bits))


def uw_k():
    return np.array([4 * b for b in int_to_bits(UW_PATTERN, UW_LENGTH)], dtype=np.int64)


def uw_symbols():
    return 1.0 - 2.0 * np.array(int_to_bits(UW_PATTERN, UW_LENGTH), dtype=float)


def header_k(value):
    return np.array([4 * b for b in header_bits(value)], dtype=np.int64)


def k_to_complex(ks):
    return np.exp(1j * np.pi / 4 * np.asarray(ks, dtype=float))


# REED-SOLOMON
@functools.cache
def _field():
    # galois and its field are loaded on first use, because they cost every
    # simulator process a few CPU-seconds and most benches never decode
    import galois

    return galois, galois.GF(2**8)


def __getattr__(name):
    if name == "GF":
        return _field()[1]
    raise AttributeError(f"module {__name__!r} has no attribute {name!r}")


@functools.lru_cache(maxsize=64)
def _codec(p):
    return reedsolo.RSCodec(nsym=p, nsize=255, fcr=0, prim=0x11D, generator=2)


def rs_encode(data, p):
    """Systematic shortened RS codeword: data then p parity bytes."""
    if len(data) + p > 255:
        raise ValueError("codeword longer than 255")
    return bytes(_codec(p).encode(bytes(data)))


@functools.lru_cache(maxsize=64)
def galois_code(p):
    """Full-length galois code; pass k data bytes to get the shortened code."""
    galois, field = _field()
    return galois.ReedSolomon(255, 255 - p, field=field, alpha=field.primitive_element, c=0)


def rs_syndromes(codeword, p):
    """Syndromes S_i = c(alpha^i), i = 0..p-1, byte 0 the highest degree."""
    galois, field = _field()
    poly = galois.Poly(field(list(codeword)))
    return poly(field.primitive_element ** np.arange(p))


def rs_is_codeword(codeword, p):
    return not np.any(rs_syndromes(codeword, p))


def rs_decode(received, p, erase_pos=()):
    """Bounded-distance errors-and-erasures decode.

    Returns (codeword, error positions) or (None, None) on failure. reedsolo
    does the decoding; the 2e + f <= p bound is applied here because
    reedsolo checks it with the error-only locator degree.
    """
    erase_pos = sorted(set(erase_pos))
    if len(erase_pos) > p:
        return None, None
    try:
        _, full, errata = _codec(p).decode(bytes(received), erase_pos=list(erase_pos) or None)
    except reedsolo.ReedSolomonError:
        return None, None
    errors = sorted(set(errata) - set(erase_pos))
    if 2 * len(errors) + len(erase_pos) > p:
        return None, None
    codeword = bytes(full)
    if not rs_is_codeword(codeword, p):
        return None, None
    return codeword, errors


# CODES AND FRAMES
@dataclass(frozen=True)
class Code:
    n: int
    p: int
    m: int
    depth: int

    @property
    def k(self):
        return self.n - self.p

    @property
    def codewords(self):
        return self.m * self.depth

    @property
    def payload_bytes(self):
        return self.m * self.n

    def valid(self):
        return (MIN_PARITY <= self.p <= MAX_PARITY and self.p < self.n <= 255
                and 1 <= self.depth <= min(MAX_DEPTH, self.n)
                and 1 <= self.m <= MAX_CW_PER_BURST
                and self.m * self.n <= MAX_PAYLOAD_BYTES)

    def survives_lost_burst(self):
        return -(-self.n // self.depth) <= self.p

    def __str__(self):
        return f"RS({self.n},{self.k}) m={self.m} D={self.depth}"


def interleave(codewords, depth, m):
    """Frame bytes from codeword rows sent by columns: byte j in cw j % C at j // C."""
    rows = np.array([list(cw) for cw in codewords], dtype=np.uint8)
    assert rows.shape[0] == depth * m
    return rows.T.reshape(-1).tobytes()


def deinterleave(frame_bytes, count):
    column = np.frombuffer(bytes(frame_bytes), dtype=np.uint8).reshape(-1, count)
    return [column[:, c].tobytes() for c in range(count)]


def frame_position(j, count):
    """(codeword, byte) of frame byte j."""
    return j % count, j // count


@dataclass
class Burst:
    header: Header
    payload: bytes
    header_value: int = 0  # as sent, may be corrupted on purpose

    @property
    def modulation(self):
        return self.header.modulation

    def k(self):
        return np.concatenate([uw_k(), header_k(self.header_value), payload_to_k(self.payload, self.modulation)])

    def symbol_count(self):
        return UW_LENGTH + HEADER_SYMBOLS + payload_symbol_count(len(self.payload), self.modulation)


@dataclass
class Frame:
    code: Code
    frame_count: int
    data: list  # k data bytes per codeword
    codewords: list = field(default_factory=list)
    modulations: list = field(default_factory=list)

    def frame_bytes(self):
        return interleave(self.codewords, self.code.depth, self.code.m)

    def burst_payload(self, b):
        size = self.code.payload_bytes
        return self.frame_bytes()[b * size:(b + 1) * size]

    def bursts(self):
        out = []
        for b in range(self.code.depth):
            header = Header(self.modulations[b], self.code.n, self.code.p, self.code.m,
                            self.code.depth, b, self.frame_count)
            out.append(Burst(header, self.burst_payload(b), header.pack()))
        return out

    def burst_bytes(self, b):
        """Frame byte indices carried by burst b."""
        size = self.code.payload_bytes
        return range(b * size, (b + 1) * size)


def make_frame(code, frame_count, modulations, rng):
    if not code.valid():
        raise ValueError(f"invalid code {code}")
    if isinstance(modulations, int):
        modulations = [modulations] * code.depth
    data = [rng.integers(0, 256, code.k, dtype=np.uint8).tobytes() for _ in range(code.codewords)]
    codewords = [rs_encode(d, code.p) for d in data]
    return Frame(code, frame_count & 0xFFF, data, codewords, list(modulations))


# EXPECTED DECODER OUTPUT
@dataclass
class CodewordResult:
    data: bytes | None       # None: not checked (failed codeword)
    corrected: int           # lowest corrected count
    corrected_max: int       # highest, above corrected when erased values are unknown
    erasures: int
    failed: bool
    frame_first: bool

    def tuser_ok(self, corrected, erasures, failed, frame_first):
        if erasures != self.erasures or failed != self.failed or frame_first != self.frame_first:
            return False
        if self.failed:
            return True
        return self.corrected <= corrected <= self.corrected_max


def expected_codeword(sent, received, erased, p, frame_first):
    """Decoder output for one codeword.

    received holds a byte value per position or None where the value is not
    known (bytes of a lost burst read from the RAM); those must be erased.
    """
    n = len(sent)
    k = n - p
    erase_pos = [i for i in range(n) if erased[i]]
    assert all(received[i] is not None for i in range(n) if not erased[i])
    word = bytes(0 if value is None else value for value in received)
    codeword, _ = rs_decode(word, p, erase_pos)
    if codeword is None:
        return CodewordResult(None, 0, 0, len(erase_pos), True, frame_first)
    known = sum(1 for i in range(n) if received[i] is not None and received[i] != codeword[i])
    unknown = sum(1 for i in range(n) if received[i] is None)
    return CodewordResult(codeword[:k], known, known + unknown, len(erase_pos), False, frame_first)


def expected_frame(frame, missing_bursts=(), erased_bytes=None, errors=None):
    """Decoder output for every codeword of a frame.

    missing_bursts: burst indices lost whole (their bytes erased, values
    unknown); erased_bytes: further frame byte indices erased with their
    values known as sent; errors: {frame byte: received value}.
    """
    code = frame.code
    count = code.codewords
    frame_bytes = frame.frame_bytes()
    received = [[frame.codewords[c][i] for i in range(code.n)] for c in range(count)]
    erased = [[False] * code.n for _ in range(count)]
    for j, value in (errors or {}).items():
        c, i = frame_position(j, count)
        received[c][i] = value
    for j in erased_bytes or ():
        c, i = frame_position(j, count)
        erased[c][i] = True
    for b in missing_bursts:
        for j in frame.burst_bytes(b):
            c, i = frame_position(j, count)
            erased[c][i] = True
            received[c][i] = None
    assert len(frame_bytes) == code.n * count
    return [expected_codeword(frame.codewords[c], received[c], erased[c], code.p, c == 0)
            for c in range(count)]


# STREAM OF FRAMES
@dataclass
class Schedule:
    """Frames in sending order with their bursts and the symbol stream."""

    frames: list = field(default_factory=list)
    bursts: list = field(default_factory=list)  # (frame index, Burst)
    burst_start: list = field(default_factory=list)  # first symbol of each burst

    def symbols_k(self):
        return np.concatenate([burst.k() for _, burst in self.bursts])

    def symbol_count(self):
        return sum(burst.symbol_count() for _, burst in self.bursts)


def build_schedule(specs, rng, first_frame_count=0):
    """specs: list of (Code, modulations per burst or one modulation)."""
    schedule = Schedule()
    position = 0
    for index, (code, modulations) in enumerate(specs):
        frame = make_frame(code, first_frame_count + index, modulations, rng)
        schedule.frames.append(frame)
        for burst in frame.bursts():
            schedule.bursts.append((index, burst))
            schedule.burst_start.append(position)
            position += burst.symbol_count()
    return schedule


def corrupt_header_crc(burst):
    """Send burst with a header that Golay-decodes but fails the CRC."""
    value = burst.header.pack() ^ 0x01
    burst.header_value = value
    return burst


def parse_bursts(ks, count=None):
    """Split a clean symbol stream into (Header, payload) pairs, for model tests."""
    out = []
    position = 0
    uw = uw_k()
    while position + UW_LENGTH + HEADER_SYMBOLS <= len(ks) and (count is None or len(out) < count):
        assert np.array_equal(ks[position:position + UW_LENGTH], uw), f"no UW at {position}"
        position += UW_LENGTH
        bits = [k // 4 for k in ks[position:position + HEADER_SYMBOLS]]
        header, _ = decode_header_bits(bits)
        position += HEADER_SYMBOLS
        size = header.m * header.n
        symbols = payload_symbol_count(size, header.modulation)
        out.append((header, k_to_payload(ks[position:position + symbols], header.modulation, size)))
        position += symbols
    return out
