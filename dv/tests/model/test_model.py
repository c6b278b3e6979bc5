import itertools

import numpy as np
import pytest
from scipy.special import erfc

from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import transaction as tx


def rng(seed=1):
    return np.random.default_rng(seed)


# GOLAY AND HEADER
def test_golay_minimum_distance():
    weights = [bin(tx.golay_encode(info)).count("1") for info in range(1, 4096)]
    assert min(weights) == 8
    assert all(w % 4 == 0 for w in weights)


def test_golay_corrects_three_and_detects_four():
    generator = rng(2)
    for info in generator.integers(0, 4096, 200):
        word = tx.golay_encode(int(info))
        for errors in range(5):
            flips = generator.choice(24, errors, replace=False)
            received = word ^ int(sum(1 << int(f) for f in flips))
            decoded, count = tx.golay_decode(received)
            if errors <= 3:
                assert (decoded, count) == (info, errors)
            else:
                assert decoded is None


def test_golay_layout():
    # info in [23:12], parity over [23:1] even
    for info in (0x000, 0xFFF, 0x800, 0x001, 0xA5C):
        word = tx.golay_encode(info)
        assert word >> 12 == info
        assert bin(word).count("1") % 2 == 0
        # remainder: info * x^11 + rem is a multiple of the generator
        value = (info << 11) | ((word >> 1) & 0x7FF)
        for bit in range(22, 10, -1):
            if (value >> bit) & 1:
                value ^= tx.GOLAY_POLY << (bit - 11)
        assert value == 0


def test_crc8_check_value():
    # CRC-8 with poly 0x07, init 0: check value of "123456789"
    assert tx.crc8(tx.bytes_to_bits(b"123456789")) == 0xF4


def test_header_bit_positions():
    header = tx.Header(modulation=2, n=0xAB, p=0x21, m=5, depth=9, b=7, frame_count=0xC3D)
    value = header.pack()
    assert value >> 46 == 2
    assert (value >> 38) & 0xFF == 0xAB
    assert (value >> 32) & 0x3F == 0x21
    assert (value >> 29) & 7 == 4
    assert (value >> 25) & 0xF == 8
    assert (value >> 21) & 0xF == 7
    assert (value >> 9) & 0xFFF == 0xC3D
    assert (value >> 8) & 1 == 0
    assert value & 0xFF == tx.crc8(tx.int_to_bits(value >> 8, 40))
    assert tx.Header.unpack(value) == tx.Header(2, 0xAB, 0x21, 5, 9, 7, 0xC3D, 0, value & 0xFF)
    # Golay word g carries h[47-12g -: 12], sent first
    words = tx.header_words(value)
    assert [w >> 12 for w in words] == [(value >> (36 - 12 * g)) & 0xFFF for g in range(4)]
    bits = tx.header_bits(value)
    assert bits[:12] == tx.int_to_bits(value >> 36, 12)
    decoded, errors = tx.decode_header_bits(bits)
    assert decoded.pack() == value and errors == 0 and decoded.crc_ok()


@pytest.mark.parametrize("change, valid", [
    ({}, True),
    ({"modulation": 3}, False),
    ({"p": 1}, False),
    ({"p": 33}, False),
    ({"p": 40, "n": 40}, False),
    ({"depth": 16, "n": 15, "p": 4}, False),
    ({"m": 8, "n": 255}, True),  # m n is at most 2,040 whatever the fields
    ({"b": 4}, False),
    ({"b": 3}, True),
])
def test_header_field_rules(change, valid):
    fields = dict(modulation=1, n=40, p=8, m=2, depth=4, b=0, frame_count=5)
    fields.update(change)
    assert tx.header_fields_valid(tx.Header(**fields)) == valid


def test_header_open_frame_rule():
    open_code = tx.Code(40, 8, 2, 4)
    same = tx.Header(1, 40, 8, 2, 4, 2, 5)
    other = tx.Header(1, 40, 10, 2, 4, 2, 5)
    assert tx.header_fields_valid(same, open_code, 5)
    assert not tx.header_fields_valid(other, open_code, 5)
    # a new frame counter opens a new frame whatever its b
    assert tx.header_fields_valid(tx.Header(1, 40, 10, 2, 4, 2, 6), open_code, 5)


def test_uw_symbols():
    k = tx.uw_k()
    assert len(k) == 64
    assert k[0] == 4 * (tx.UW_PATTERN >> 63)
    assert k[-1] == 4 * (tx.UW_PATTERN & 1)
    # the correlation sidelobes leave a clear peak
    pattern = tx.uw_symbols()
    stream = np.concatenate([rng(3).choice([-1.0, 1.0], 200), pattern, rng(4).choice([-1.0, 1.0], 200)])
    correlation = np.abs(rx.uw_correlation(stream))
    assert int(np.argmax(correlation)) == 200
    assert correlation[200] == 64


# SCRAMBLER AND MAPPING
def test_scrambler_sequence():
    bits = tx.prbs(2 * 32767 + 10)
    assert np.array_equal(bits[:32767 + 10][32767:], bits[:10])
    assert all(not np.array_equal(bits[:64], bits[p:p + 64]) for p in (7, 31, 151, 1057))
    # all-ones seed: s[14] ^ s[13] is 0 for the first 14 bits
    assert not bits[:14].any() and bits[14] == 1
    assert np.array_equal(tx.scramble(tx.scramble(np.ones(100, dtype=np.uint8))), np.ones(100))


def test_gray_maps():
    assert [tx.K_OF_LABEL[tx.MOD_BPSK][b] for b in (0, 1)] == [0, 4]
    assert [tx.K_OF_LABEL[tx.MOD_QPSK][b] for b in (0b00, 0b01, 0b11, 0b10)] == [0, 2, 4, 6]
    assert [tx.LABEL_OF_K[k] for k in range(8)] == [0, 1, 3, 2, 6, 7, 5, 4]
    for modulation in tx.MODULATIONS:
        step = 8 >> tx.bits_per_symbol(modulation)
        points = list(range(0, 8, step))
        for a, b in zip(points, points[1:] + points[:1]):
            if len(points) > 2:
                difference = tx.label_of_k(a, modulation) ^ tx.label_of_k(b, modulation)
                assert bin(difference).count("1") == 1
        for k in points:
            # nested subsets: the label is the leading bits of the 8PSK label
            assert tx.label_of_k(k, modulation) == tx.LABEL_OF_K[k] >> (2 - modulation)


@pytest.mark.parametrize("modulation", tx.MODULATIONS)
def test_payload_mapping_round_trip(modulation):
    payload = rng(modulation).integers(0, 256, 41, dtype=np.uint8).tobytes()
    ks = tx.payload_to_k(payload, modulation)
    assert len(ks) == tx.payload_symbol_count(41, modulation)
    assert tx.k_to_payload(ks, modulation, 41) == payload
    if modulation == tx.MOD_8PSK:
        # 328 bits: the last symbol carries one pad bit, sent as 0
        assert tx.k_to_bits(ks, modulation)[-1] == 0
    # first symbol is the scrambled MSBs of byte 0
    first_bits = tx.scramble(tx.bytes_to_bits(payload))[: tx.bits_per_symbol(modulation)]
    assert tx.label_of_k(ks[0], modulation) == tx.bits_to_int(first_bits)


# REED-SOLOMON
CODES = [(255, 32), (255, 2), (204, 16), (33, 32), (3, 2), (60, 10), (128, 7)]


@pytest.mark.parametrize("n, p", CODES)
def test_rs_encode_matches_galois(n, p):
    generator = rng(n * p)
    code = tx.galois_code(p)
    for _ in range(5):
        data = generator.integers(0, 256, n - p, dtype=np.uint8).tobytes()
        codeword = tx.rs_encode(data, p)
        assert codeword[: n - p] == data
        assert np.array_equal(np.array(code.encode(tx.GF(list(data)))), np.frombuffer(codeword, dtype=np.uint8))
        assert tx.rs_is_codeword(codeword, p)
        assert not tx.rs_is_codeword(bytes([codeword[0] ^ 1]) + codeword[1:], p)


def test_generator_roots_start_at_one():
    # fcr = 0: c(alpha^0) = 0, so the XOR of all bytes of a codeword is zero
    codeword = tx.rs_encode(bytes(range(50)), 8)
    assert np.bitwise_xor.reduce(np.frombuffer(codeword, dtype=np.uint8)) == 0
    assert int(tx.GF.irreducible_poly) == 0x11D
    assert int(tx.GF.primitive_element) == 2


@pytest.mark.parametrize("n, p", CODES)
def test_rs_errors_and_erasures(n, p):
    generator = rng(n + 1000 * p)
    for trial in range(40):
        data = generator.integers(0, 256, n - p, dtype=np.uint8).tobytes()
        sent = tx.rs_encode(data, p)
        erasures = int(generator.integers(0, min(p, n) + 3))
        erasures = min(erasures, n)
        errors = int(generator.integers(0, (p + 6) // 2))
        errors = min(errors, n - erasures)
        positions = generator.choice(n, erasures + errors, replace=False)
        erase_pos = sorted(int(i) for i in positions[:erasures])
        received = bytearray(sent)
        for i in positions:
            received[i] ^= int(generator.integers(1, 256))
        codeword, found = tx.rs_decode(bytes(received), p, erase_pos)
        if 2 * errors + erasures <= p:
            assert codeword == sent
            assert found == sorted(int(i) for i in positions[erasures:])
        elif codeword is not None:
            # beyond capacity: another codeword within the bound, never a non-codeword
            assert tx.rs_is_codeword(codeword, p)
            distance = sum(1 for i in range(n) if i not in erase_pos and codeword[i] != received[i])
            assert 2 * distance + erasures <= p


def test_rs_errors_only_matches_galois():
    generator = rng(77)
    for n, p in [(255, 32), (100, 16), (40, 8)]:
        code = tx.galois_code(p)
        for _ in range(20):
            sent = tx.rs_encode(generator.integers(0, 256, n - p, dtype=np.uint8).tobytes(), p)
            received = bytearray(sent)
            for i in generator.choice(n, int(generator.integers(0, p // 2 + 3)), replace=False):
                received[i] ^= int(generator.integers(1, 256))
            ours, _ = tx.rs_decode(bytes(received), p)
            theirs, corrections = code.decode(tx.GF(list(received)), output="codeword", errors=True)
            if corrections < 0:
                assert ours is None
            else:
                assert ours == np.array(theirs).astype(np.uint8).tobytes()


# FRAMES AND EXPECTED OUTPUT
def test_interleave_indexing():
    code = tx.Code(20, 4, 3, 5)
    frame = tx.make_frame(code, 9, tx.MOD_QPSK, rng(5))
    frame_bytes = frame.frame_bytes()
    count = code.codewords
    assert len(frame_bytes) == code.depth * code.payload_bytes
    for j in range(len(frame_bytes)):
        assert frame_bytes[j] == frame.codewords[j % count][j // count]
    assert tx.deinterleave(frame_bytes, count) == frame.codewords
    for b in range(code.depth):
        assert frame.burst_payload(b) == frame_bytes[b * 60:(b + 1) * 60]


@pytest.mark.parametrize("code", [tx.Code(40, 10, 2, 4), tx.Code(64, 8, 1, 8), tx.Code(60, 10, 2, 3),
                                  tx.Code(255, 16, 8, 16), tx.Code(17, 2, 1, 16)])
def test_missing_burst_erasures(code):
    frame = tx.make_frame(code, 1, tx.MOD_BPSK, rng(6))
    survives = code.survives_lost_burst()
    for b in sorted({0, 1, code.depth // 2, code.depth - 1}):
        results = tx.expected_frame(frame, missing_bursts=[b])
        counts = [r.erasures for r in results]
        assert max(counts) == -(-code.n // code.depth)
        assert sum(counts) == code.payload_bytes
        assert results[0].frame_first and not any(r.frame_first for r in results[1:])
        for c, result in enumerate(results):
            if result.erasures <= code.p:
                assert not result.failed and result.data == frame.data[c]
                assert result.corrected == 0 and result.corrected_max == result.erasures
            else:
                assert result.failed
        assert survives == (not any(r.failed for r in results))


def test_expected_counts_errors_and_known_erasures():
    code = tx.Code(50, 10, 2, 3)
    frame = tx.make_frame(code, 3, tx.MOD_8PSK, rng(8))
    count = code.codewords
    # codeword 1: two errors, three erasures (one of them at a byte that is right)
    errors = {1: frame.frame_bytes()[1] ^ 0x55, 3 + 2 * count: 0}
    erased = [1 + 4 * count, 1 + 5 * count, 1 + 6 * count]
    errors[1 + 4 * count] = frame.frame_bytes()[1 + 4 * count] ^ 1
    errors[1 + 5 * count] = frame.frame_bytes()[1 + 5 * count] ^ 2
    results = tx.expected_frame(frame, erased_bytes=erased, errors=errors)
    second = results[1]
    assert (second.erasures, second.failed) == (3, False)
    assert second.corrected == second.corrected_max == 3
    assert second.data == frame.data[1]
    fourth = results[3]
    expect = 0 if frame.frame_bytes()[3 + 2 * count] == 0 else 1
    assert (fourth.erasures, fourth.corrected, fourth.failed) == (0, expect, False)
    # beyond capacity: 6 errors against p = 10
    frame_bytes = frame.frame_bytes()
    many = {j: frame_bytes[j] ^ 0xFF for j in range(0, 6 * count, count)}
    assert tx.expected_frame(frame, errors=many)[0].failed


def test_schedule_round_trip():
    specs = [
        (tx.Code(40, 8, 1, 2), [tx.MOD_BPSK, tx.MOD_8PSK]),
        (tx.Code(100, 20, 2, 5), [tx.MOD_QPSK, tx.MOD_8PSK, tx.MOD_BPSK, tx.MOD_8PSK, tx.MOD_QPSK]),
        (tx.Code(33, 32, 1, 1), tx.MOD_8PSK),
    ]
    schedule = tx.build_schedule(specs, rng(9), first_frame_count=4094)
    ks = schedule.symbols_k()
    assert len(ks) == schedule.symbol_count()
    parsed = tx.parse_bursts(ks)
    assert len(parsed) == len(schedule.bursts)
    assert [h.frame_count for h, _ in parsed] == [4094, 4094, 4095] + [4095] * 4 + [0]
    for start, (header, payload), (index, burst) in zip(schedule.burst_start, parsed, schedule.bursts):
        assert np.array_equal(ks[start:start + 64], tx.uw_k())
        assert header.crc_ok() and header == tx.Header.unpack(burst.header.pack())
        assert payload == burst.payload
    # frame bytes back to codewords and data
    offset = 0
    for frame in schedule.frames:
        payloads = [p for _, p in parsed[offset:offset + frame.code.depth]]
        offset += frame.code.depth
        codewords = tx.deinterleave(b"".join(payloads), frame.code.codewords)
        assert codewords == frame.codewords
        assert [cw[: frame.code.k] for cw in codewords] == frame.data


def test_corrupted_header_fails_crc_only():
    frame = tx.make_frame(tx.Code(40, 8, 1, 2), 0, tx.MOD_QPSK, rng(10))
    burst = tx.corrupt_header_crc(frame.bursts()[1])
    header, errors = tx.decode_header_bits([k // 4 for k in burst.k()[64:160]])
    assert errors == 0 and not header.crc_ok()


# CHANNEL
def test_rrc_taps():
    for rolloff in chm.ROLLOFFS:
        h = chm.rrc_taps(rolloff, 129)
        assert np.isclose(np.sum(h * h), 1.0)
        assert np.allclose(h, h[::-1])
        # raised cosine: zero crossings at whole symbols, small with truncation
        rc = np.convolve(h, h)
        centre = len(rc) // 2
        isi = rc[centre + 4::4][:6]
        assert np.max(np.abs(isi)) < 0.03 * rc[centre], rolloff
    assert np.isclose(chm.rrc_pulse(np.array([0.0]), 0.35)[0], 1 - 0.35 + 4 * 0.35 / np.pi)


@pytest.mark.parametrize("esn0_db", [6.0, 15.0, 30.0])
def test_channel_esn0(esn0_db):
    channel = chm.Channel(rolloff=0.2, esn0_db=esn0_db, seed=11)
    symbols = tx.k_to_complex(rng(12).integers(0, 8, 8000))
    x = channel.run(symbols)
    assert abs(chm.measure_esn0_db(x, channel.clean) - esn0_db) < 0.15
    # signal power per sample is level squared
    middle = channel.clean[200:-200]
    assert abs(10 * np.log10(np.mean(np.abs(middle) ** 2) / channel.level ** 2)) < 0.2
    # matched filter output SNR at the true instants
    r = rx.genie_symbols(x, channel, 7900)[50:-50]
    sent = symbols[50:7850]
    gain = np.vdot(sent, r) / np.vdot(sent, sent)
    error = r / gain - sent
    assert abs(-10 * np.log10(np.mean(np.abs(error) ** 2)) - esn0_db) < (0.4 if esn0_db < 20 else 2.0)


def test_channel_frequency_drift_and_slip():
    channel = chm.Channel(rolloff=0.35, frequency=0.1, drift=1e-4, ticks_per_sample=0.01, phase=0.5, seed=13)
    channel.add_slip(3000, np.pi / 4)
    symbols = np.ones(2000, dtype=complex)
    x = channel.run(symbols)
    # constant symbols: the baseband is real, so the angle is the carrier phase
    inside = slice(200, 7000)
    measured = np.unwrap(np.angle(x))[inside]
    expected = channel.carrier_phase(len(x))[inside]
    offset = measured - expected
    assert np.max(np.abs(offset - offset[0])) < 1e-6
    jump = np.angle(x[3000] / x[2999]) - 2 * np.pi * channel.frequency_at(2999) / 4
    assert abs(jump - np.pi / 4) < 1e-6
    rate = np.diff(np.unwrap(np.angle(x[6000:6002])))[0] / (2 * np.pi) * 4
    assert abs(rate - (0.1 + 1e-4 * 0.01 * 6000)) < 1e-6


def test_channel_clock_offset():
    channel = chm.Channel(rolloff=0.2, clock_ppm=50.0, timing=0.25, seed=14)
    assert np.isclose(channel.sample_of_symbol(20000) - channel.sample_of_symbol(0), 80000 / (1 + 50e-6))
    symbols = tx.k_to_complex(rng(15).integers(0, 8, 20000))
    x = channel.run(symbols)
    r = rx.genie_symbols(x, channel, 19900)
    assert np.max(np.abs(r[40:] - symbols[40:19900])) < 0.1
    # blind timing sees the instant slide by 50 ppm of the symbols
    y = rx.matched_filter(x, 0.2)
    last = (len(y) - 400 - 4096) // 4 * 4
    start = rx.oerder_meyr(y[:4096])
    end = rx.oerder_meyr(y[last:last + 4096])
    slide = rx.wrap(end - start, 1.0)
    symbols_between = last / 4
    assert abs(rx.wrap(slide + 50e-6 * symbols_between, 1.0)) < 0.02
    assert abs(rx.wrap(start + 0.25 + 50e-6 * 512, 1.0)) < 0.03


def test_quantization_and_blockage():
    channel = chm.Channel(esn0_db=20.0, level=1500.0, seed=16)
    channel.add_blockage(1000, 500)
    channel.add_blockage(3000, 500, attenuation_db=6.0)
    channel.add_blockage(5000, 100, zero_noise=True)
    symbols = tx.k_to_complex(rng(17).integers(0, 8, 2000))
    x = channel.run(symbols)
    re, im, clipped = chm.quantize(x)
    assert re.max() <= 2047 and re.min() >= -2048 and im.max() <= 2047 and im.min() >= -2048
    assert clipped > 0
    assert np.all(channel.clean[1000:1500] == 0)
    assert np.allclose(np.abs(channel.clean[3000:3500]) * 2, np.abs(chm.Channel(level=1500.0).shaped(
        symbols, 4000)[3000:3500] * 1500), rtol=0.01)
    assert np.all(x[5000:5100] == 0)
    noise = np.std(x[1000:1500])
    assert 0.5 < noise / (1500 * np.sqrt(channel.noise_variance())) < 1.5
    words = chm.pack_samples(re, im)
    assert np.array_equal(chm.unpack_samples(words)[0], re)
    assert np.array_equal(chm.unpack_samples(words)[1], im)
    assert np.all(words >> 28 == 0) and np.all((words >> 12) & 0xF == 0)


# RECEIVER
def test_farrow_exact_on_cubics():
    n = np.arange(40, dtype=float)
    y = 0.01 * n ** 3 - 0.2 * n ** 2 + n + 1j * (n - 3)
    position = np.array([5.0, 5.25, 10.5, 20.9, 30.01])
    expected = 0.01 * position ** 3 - 0.2 * position ** 2 + position + 1j * (position - 3)
    assert np.allclose(rx.farrow_cubic(y, position), expected)


@pytest.mark.parametrize("modulation", tx.MODULATIONS)
def test_decide_and_reliability(modulation):
    step = 8 >> tx.bits_per_symbol(modulation)
    for k in range(0, 8, step):
        for offset in (-0.3, 0.0, 0.2):
            phase = rx.wrap(k * np.pi / 4 + offset * step * np.pi / 4, 2 * np.pi)
            decided, reliability = rx.decide(np.array([phase]), modulation)
            assert decided[0] == k
            assert np.isclose(reliability[0], step * np.pi / 8 - abs(offset) * step * np.pi / 4)


def test_genie_symbols_noise_free():
    channel = chm.Channel(rolloff=0.05, frequency=-0.11, drift=2e-5, ticks_per_sample=0.1,
                          clock_ppm=-50, phase=2.0, timing=0.6, seed=18)
    channel.add_slip(20000, -np.pi / 4)
    ks = rng(19).integers(0, 8, 8000)
    x = channel.run(tx.k_to_complex(ks))
    re, im, clipped = chm.quantize(x)
    assert clipped == 0
    count = 7900
    r = rx.genie_symbols(re + 1j * im, channel, count)
    decided, _ = rx.decide(np.angle(r), tx.MOD_8PSK)
    assert np.array_equal(decided[20:], ks[20:count])
    evm = 10 * np.log10(np.mean(np.abs(r[40:] - tx.k_to_complex(ks[40:count])) ** 2))
    # the 65-tap filter truncates the 0.05 pulse, which leaves about -28 dB
    assert evm < -25


@pytest.mark.parametrize("frequency", [-0.125, -0.06, 0.0, 0.03, 0.124])
@pytest.mark.parametrize("modulation", [tx.MOD_BPSK, tx.MOD_QPSK])
def test_fourth_power_search(modulation, frequency):
    step = 8 >> tx.bits_per_symbol(modulation)
    ks = rng(20).integers(0, 8 // step, 64 * 20) * step
    channel = chm.Channel(rolloff=0.20, esn0_db=6.0, frequency=frequency, phase=0.4, seed=21)
    x = channel.run(tx.k_to_complex(ks))
    estimate = rx.frequency_search(rx.matched_filter(x, 0.35), 4, 16, first_sample=200)
    # one bin is Rs / (64 M); interpolation brings the error under half a bin
    assert abs(estimate.frequency - frequency) < 0.5 / (64 * 4), estimate


@pytest.mark.parametrize("frequency", [-0.09, 0.03, 0.06])
def test_eighth_power_search(frequency):
    # the eighth-power line is weak against the data's own noise, so this
    # needs 64 frames at 30 dB; near +-Rs/8 the lines at +-Rs are ambiguous
    ks = rng(31).integers(0, 8, 64 * 70)
    channel = chm.Channel(rolloff=0.20, esn0_db=30.0, frequency=frequency, phase=0.4, seed=21)
    x = channel.run(tx.k_to_complex(ks))
    estimate = rx.frequency_search(rx.matched_filter(x, 0.35), 8, 64, first_sample=200)
    assert abs(estimate.frequency - frequency) < 0.5 / (64 * 8), estimate


def test_oerder_meyr_timing():
    for timing in (0.0, 0.2, 0.45, 0.7):
        channel = chm.Channel(rolloff=0.20, esn0_db=15.0, timing=timing, seed=22)
        x = channel.run(tx.k_to_complex(rng(23).integers(0, 4, 2000) * 2))
        y = rx.matched_filter(x, 0.20)
        estimate = rx.oerder_meyr(y[400:400 + 4 * 512])
        assert abs(rx.wrap(estimate + timing, 1.0)) < 0.03


def test_m2m4_esn0():
    for esn0_db in (6.0, 10.0, 15.0, 20.0):
        symbols = tx.k_to_complex(rng(24).integers(0, 4, 20000) * 2)
        sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
        noisy = symbols + sigma * (rng(25).standard_normal(20000) + 1j * rng(26).standard_normal(20000))
        assert abs(10 * np.log10(rx.m2m4_esn0(noisy)) - esn0_db) < 0.5


def test_uw_rotation():
    pattern = tx.uw_symbols()
    for rotation in range(8):
        correlation = np.sum(pattern * pattern * np.exp(1j * rotation * np.pi / 4))
        assert rx.uw_rotation(correlation) == rotation


def test_uncoded_ser_close_to_theory():
    # QPSK genie receiver over 20,000 symbols at 8 dB against the SciPy curve
    esn0_db = 8.0
    ks = rng(27).integers(0, 4, 20000) * 2
    channel = chm.Channel(rolloff=0.20, esn0_db=esn0_db, frequency=0.05, clock_ppm=50, seed=28)
    x = channel.run(tx.k_to_complex(ks))
    re, im, _ = chm.quantize(x)
    r = rx.genie_symbols(re + 1j * im, channel, 19900)
    decided, _ = rx.decide(np.angle(r), tx.MOD_QPSK)
    ser = np.mean(decided[50:] != ks[50:19900])
    q = 0.5 * erfc(np.sqrt(10 ** (esn0_db / 10) / 2))
    theory = 2 * q - q * q
    assert 0.8 * theory < ser < 1.25 * theory


def test_blind_receiver_decodes_stream():
    specs = [(tx.Code(40, 8, 1, 2), [tx.MOD_QPSK, tx.MOD_8PSK]),
             (tx.Code(60, 12, 1, 3), [tx.MOD_BPSK, tx.MOD_8PSK, tx.MOD_QPSK]),
             (tx.Code(40, 8, 1, 2), [tx.MOD_8PSK, tx.MOD_BPSK])]
    schedule = tx.build_schedule(specs, rng(29))
    channel = chm.Channel(rolloff=0.20, esn0_db=25.0, frequency=0.09, clock_ppm=50, phase=1.3, timing=0.35,
                          seed=30)
    tail = rng(32).integers(0, 8, 100)
    x = channel.run(tx.k_to_complex(np.concatenate([schedule.symbols_k(), tail])))
    re, im, _ = chm.quantize(x)
    receiver = rx.Receiver(rolloff=0.20, power=4)
    bursts = receiver.run(re + 1j * im)
    assert abs(receiver.log["frequency"] - 0.09) < 1e-3
    sent = [burst for _, burst in schedule.bursts]
    # every burst after the first one found is received intact
    first = next(i for i, burst in enumerate(sent) if burst.payload == bursts[0].payload)
    assert first <= 1
    assert [b.payload for b in bursts] == [b.payload for b in sent[first:]]
    assert [b.header.pack() for b in bursts] == [b.header.pack() for b in sent[first:]]
    assert all(abs(b.esn0_db - 25.0) < 2.0 for b in bursts)


def test_channel_drift_through_tick_burst():
    channel = chm.Channel(rolloff=0.2, frequency=0.05, drift=2e-6, ticks_per_sample=0.25, seed=16)
    channel.add_tick_burst(4000, 10_000)
    channel.add_frequency_step(6000, 0.125)
    assert np.isclose(channel.ticks_at(3999), 999.75)
    assert np.isclose(channel.ticks_at(4000), 11_000)
    assert np.isclose(channel.frequency_at(4000) - channel.frequency_at(3999), 2e-6 * 10_000.25)
    assert np.isclose(channel.frequency_at(6000) - channel.frequency_at(5999), 0.125 + 2e-6 * 0.25)
    x = channel.run(np.ones(2000, dtype=complex))
    rate = np.diff(np.unwrap(np.angle(x[5000:5002])))[0] / (2 * np.pi) * 4
    assert abs(rate - channel.frequency_at(5000)) < 1e-6
