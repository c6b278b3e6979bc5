"""cocotb tests of bgl_frame_sync against the framing transaction model."""

import random

import cocotb

import framing_model as fm
from framing_bench import FrameSyncBench

TIMEOUT_US = 400  # cycle watchdog, 160,000 cycles at 400 MHz


def make_frame(rng, fc, depth, n, p, m, modulations, first_b=0):
    bursts = []
    for offset, modulation in enumerate(modulations):
        header = fm.Header(modulation, n, p, m, depth, first_b + offset, fc)
        data = bytes(rng.randrange(256) for _ in range(n * m))
        bursts.append(fm.Burst(header, data))
    return bursts


def payload_range(burst):
    return range(burst.payload_start, burst.payload_start + burst.payload_symbols())


def sprinkle(rng, stream, bursts, erased=0.03, blocked=0.01):
    """Low-reliability and blocked payload symbols."""
    for burst in bursts:
        for position in payload_range(burst):
            draw = rng.random()
            if draw < blocked:
                stream.blocked[position] = True
            elif draw < blocked + erased:
                stream.erased[position] = True


async def check(dut, stream, **options):
    bench = FrameSyncBench(dut, stream, **options)
    restart_at, release_at = bench.restart_at, None
    if bench.hold is not None:
        restart_at, release_at = bench.hold
    expected = fm.model_frame_sync(stream, bench.miss_limit, restart_at, bench.restart_delay,
                                   bench.threshold, bench.verdict_quality, release_at)
    await bench.run()
    bench.check(expected, dut._log)
    return bench, expected


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def lock_clean(dut):
    """Hunting, a pi/2 ambiguity resolved at the first UW, mixed modulations, erasures."""
    rng = random.Random(1)
    bursts = (make_frame(rng, 5, 4, 40, 8, 2, [fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_BPSK, fm.MOD_8PSK])
              + make_frame(rng, 6, 4, 40, 8, 2, [fm.MOD_QPSK, fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_BPSK]))
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(0, 2)
    sprinkle(rng, stream, bursts)
    bench, expected = await check(dut, stream, latency=8, seq0=65000, rng=rng, spacing=(3, 5))
    assert expected.events["burst"] == 8


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def odd_ambiguity(dut):
    """8PSK traffic hunted with a 3 pi/4 rotation, a pi slip and short payloads."""
    rng = random.Random(2)
    bursts = make_frame(rng, 100, 3, 6, 2, 1, [fm.MOD_8PSK, fm.MOD_8PSK, fm.MOD_QPSK]) + \
        make_frame(rng, 101, 3, 3, 2, 1, [fm.MOD_8PSK, fm.MOD_BPSK, fm.MOD_8PSK])
    # Three errors in every word leave no room for a header symbol rotated
    # twice or not at all around symbol 32, where carrier recovery takes over.
    for burst in bursts[:2]:
        burst.flips = tuple(24 * g + i for g in range(4) for i in (2, 9, 20))
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(0, 3)
    stream.rotate_from(bursts[0].payload_start + 2, 4)
    _, expected = await check(dut, stream, latency=4, spacing=(3, 3), hunt_modulation=fm.MOD_8PSK)
    assert expected.events["header_fail"] == 0 and expected.events["slip"] == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def slip(dut):
    """Cycle slips of +pi/4 and -pi/4 inside 8PSK payloads give slipped verdicts."""
    rng = random.Random(3)
    bursts = make_frame(rng, 9, 6, 60, 16, 2, [fm.MOD_8PSK] * 6)
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(bursts[1].payload_start + 50, 1)
    stream.rotate_from(bursts[4].payload_start + 3, 7)
    _, expected = await check(dut, stream, latency=10, spacing=(3, 4), rng=rng)
    kinds = [t.kind for t in expected.tokens]
    assert kinds.count(fm.TOK_SLIPPED) == 2 and expected.events["slip"] == 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def header_errors(dut):
    """Three errors per Golay word are corrected, four are detected, a blocked header fails."""
    rng = random.Random(4)
    bursts = make_frame(rng, 20, 5, 50, 10, 1, [fm.MOD_QPSK] * 5)
    for burst in bursts[:2]:
        burst.flips = tuple(24 * g + i for g in range(4) for i in rng.sample(range(24), 3))
    bursts[2].flips = tuple(24 + i for i in rng.sample(range(24), 4))
    bursts[4].header_blocked = (70,)
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6)
    assert expected.events["header_fail"] == 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def modulation_change_header_fail(dut):
    """8PSK to BPSK with the changing header lost: M = 8, three candidates, then b = 0 lost."""
    rng = random.Random(5)
    bursts = (make_frame(rng, 30, 4, 60, 12, 1, [fm.MOD_8PSK, fm.MOD_BPSK, fm.MOD_BPSK, fm.MOD_QPSK])
              + make_frame(rng, 31, 4, 60, 12, 1, [fm.MOD_8PSK, fm.MOD_8PSK, fm.MOD_QPSK, fm.MOD_BPSK]))
    bursts[1].flips = tuple(rng.sample(range(24), 4))       # first word: modulation unknown
    bursts[2].flips = tuple(48 + i for i in rng.sample(range(24), 5))
    bursts[4].flips = tuple(72 + i for i in rng.sample(range(24), 4))  # b = 0: back to hunting
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=8, spacing=(3, 4), rng=rng)
    # Three lost headers. The search after the last burst of the stream misses
    # too, but its missing token waits behind the verdict of that burst.
    assert [t.kind for t in expected.tokens].count(fm.TOK_MISSING) == 3


async def lost_header_windows(dut, modulations, seed):
    """A lost header in lock with the sequence numbers in the upper half of their range."""
    rng = random.Random(seed)
    bursts = (make_frame(rng, 30, 4, 60, 12, 1, modulations)
              + make_frame(rng, 31, 4, 60, 12, 1, [fm.MOD_QPSK] * 4))
    bursts[1].flips = tuple(rng.sample(range(24), 4))
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=8, seq0=40000, spacing=(3, 4), rng=rng)
    assert [t.kind for t in expected.tokens].count(fm.TOK_MISSING) >= 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def lost_header_high_seq_bpsk(dut):
    """The UW after a lost BPSK header is found in its candidate window at high sequence numbers."""
    await lost_header_windows(dut, [fm.MOD_8PSK, fm.MOD_BPSK, fm.MOD_BPSK, fm.MOD_QPSK], 51)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def lost_header_high_seq_8psk(dut):
    """The UW after a lost 8PSK header is found in its candidate window at high sequence numbers."""
    await lost_header_windows(dut, [fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_BPSK, fm.MOD_QPSK], 52)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def invalid_fields(dut):
    """Headers with good Golay words but a bad CRC or fields outside the validity rules."""
    rng = random.Random(6)
    bursts = make_frame(rng, 40, 9, 30, 4, 2, [fm.MOD_QPSK] * 9)
    # a new frame counter isolates the field rules from the open-frame rule
    changes = [dict(fc=41, modulation=fm.MOD_RSVD), dict(fc=41, p=1), dict(fc=41, p=33),
               dict(fc=41, p=30), dict(fc=41, n=10, d=16), dict(fc=41, b=9), dict(n=31)]
    for burst, change in zip(bursts[1:8], changes):
        burst.tx_modulation = burst.header.modulation
        for name, value in change.items():
            setattr(burst.header, name, value)
    bursts[8].header.crc = (bursts[8].header.bits() & 0xFF) ^ 0x5A
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6, miss_limit=4)
    assert expected.events["header_fail"] == 8


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def code_change_lost_first(dut):
    """The last burst of one frame and b = 0 of the next, with a new code, are lost."""
    rng = random.Random(7)
    bursts = (make_frame(rng, 7, 4, 40, 8, 1, [fm.MOD_QPSK] * 4)
              + make_frame(rng, 8, 4, 30, 8, 1, [fm.MOD_QPSK] * 4))
    bursts[3].uw_blocked = True
    bursts[3].header_blocked = tuple(range(96))
    bursts[4].uw_blocked = True
    bursts[4].header_blocked = tuple(range(96))
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6, miss_limit=2)
    starts = [t.desc.fc for t in expected.tokens if t.kind == fm.TOK_START]
    assert starts.count(8) == 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def missing_bursts(dut):
    """One lost burst is bridged by the flywheel, three in a row return to hunting."""
    rng = random.Random(8)
    bursts = make_frame(rng, 50, 10, 80, 16, 1, [fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_8PSK, fm.MOD_QPSK,
                                                  fm.MOD_QPSK, fm.MOD_QPSK, fm.MOD_QPSK, fm.MOD_BPSK,
                                                  fm.MOD_QPSK, fm.MOD_QPSK])
    for index in (2, 5, 6, 7):
        bursts[index].uw_blocked = True
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6, miss_limit=3)
    # four lost UWs, and the search after the last burst of the stream
    assert expected.events["uw_miss"] == 5


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flywheel_behind(dut):
    """Two lost UWs in a row, of a QPSK burst and then an 8PSK one, with 200-byte payloads. The next
    UW ends at the 8PSK candidate of the second flywheel search, 108 symbols before the BPSK window
    of the first search ends, and is found there."""
    rng = random.Random(41)
    bursts = make_frame(rng, 41, 8, 200, 32, 1, [fm.MOD_QPSK, fm.MOD_QPSK, fm.MOD_QPSK, fm.MOD_8PSK,
                                                  fm.MOD_QPSK, fm.MOD_QPSK, fm.MOD_QPSK])
    for index in (2, 3):
        bursts[index].uw_blocked = True
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng, miss_limit=3)
    # two lost UWs, and the search after the last burst of the stream
    assert expected.events["uw_miss"] == 3
    assert [t.desc.b for t in expected.tokens if t.kind == fm.TOK_START] == [0, 1, 4, 5, 6]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flywheel_longest(dut):
    """Payloads of 2,040 bytes after an 8PSK header: a lost 8PSK UW and a lost QPSK one. The next UW
    ends at the QPSK candidate of the second flywheel search, 2,560 symbols before the BPSK window of
    the first search ends."""
    rng = random.Random(42)
    bursts = make_frame(rng, 42, 8, 255, 32, 8, [fm.MOD_8PSK, fm.MOD_8PSK, fm.MOD_8PSK, fm.MOD_QPSK,
                                                  fm.MOD_8PSK, fm.MOD_8PSK])
    for index in (2, 3):
        bursts[index].uw_hidden = True
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 3), rng=rng, miss_limit=3)
    assert [t.desc.b for t in expected.tokens if t.kind == fm.TOK_START] == [0, 1, 4, 5]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flywheel_shortest(dut):
    """Payloads of 3 bytes, so the 8PSK and QPSK windows touch: two lost UWs after a QPSK header
    (QPSK then 8PSK), after an 8PSK header (8PSK then BPSK) and after a BPSK header (BPSK then
    8PSK), each across a frame boundary."""
    rng = random.Random(43)
    bursts = (make_frame(rng, 40, 3, 3, 2, 1, [fm.MOD_QPSK, fm.MOD_QPSK, fm.MOD_QPSK])
              + make_frame(rng, 41, 3, 3, 2, 1, [fm.MOD_8PSK, fm.MOD_QPSK, fm.MOD_8PSK])
              + make_frame(rng, 42, 3, 3, 2, 1, [fm.MOD_8PSK, fm.MOD_BPSK, fm.MOD_BPSK])
              + make_frame(rng, 43, 3, 3, 2, 1, [fm.MOD_BPSK, fm.MOD_8PSK, fm.MOD_QPSK])
              + make_frame(rng, 44, 3, 3, 2, 1, [fm.MOD_QPSK]))
    for index in (2, 3, 6, 7, 9, 10):
        bursts[index].uw_hidden = True
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 5), rng=rng, miss_limit=3)
    assert expected.events["burst"] == 7 and expected.events["uw_miss"] == 7


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flywheel_coincide(dut):
    """Two lost UWs where the next set's candidate meets the BPSK candidate of the first set: the
    same position after a QPSK header with 120-byte payloads and after an 8PSK header with 60, two
    symbols apart with 61 (both windows hold the UW, the first set's takes it) and four apart with
    62 (the next set's window holds it)."""
    rng = random.Random(44)
    bursts = []
    for fc, n, modulation in ((50, 120, fm.MOD_QPSK), (51, 60, fm.MOD_8PSK), (52, 61, fm.MOD_8PSK),
                              (53, 62, fm.MOD_8PSK)):
        tail = fm.MOD_8PSK if modulation == fm.MOD_QPSK else modulation
        bursts += make_frame(rng, fc, 6, n, 16, 1, [modulation, modulation, modulation, tail,
                                                     modulation, modulation])
    for frame in range(4):
        bursts[6 * frame + 2].uw_hidden = True
        bursts[6 * frame + 3].uw_blocked = True
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng, miss_limit=3)
    missing = [(t.desc.fc, t.desc.b) for t in expected.tokens if t.kind == fm.TOK_MISSING]
    assert missing == [(50, 2), (51, 2), (52, 2), (53, 2), (53, 3)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flywheel_limit(dut):
    """200-byte 8PSK payloads with a miss limit of 4: three lost UWs are bridged with the next UW at
    the third flywheel search, whose window comes before the BPSK window of the second, and four
    lost UWs return to hunting without searching the fourth set, whose 8PSK candidate holds a UW."""
    rng = random.Random(45)
    bursts = make_frame(rng, 45, 16, 200, 32, 1, [fm.MOD_8PSK] * 14)
    for index in (2, 3, 4, 8, 9, 10):
        bursts[index].uw_hidden = True
    bursts[7].uw_blocked = True
    stream = fm.Stream(rng, bursts)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng, miss_limit=4)
    assert [t.desc.b for t in expected.tokens if t.kind == fm.TOK_START] == [0, 1, 5, 6, 12, 13]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def restart_mid_burst(dut):
    """A restart in mid-payload aborts the burst, and frame sync hunts and relocks."""
    rng = random.Random(9)
    bursts = make_frame(rng, 60, 4, 100, 20, 2, [fm.MOD_QPSK] * 4)
    stream = fm.Stream(rng, bursts)
    restart = bursts[1].payload_start + 150
    _, expected = await check(dut, stream, latency=6, restart_at=restart)
    assert fm.TOK_ABORT in [t.kind for t in expected.tokens]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def restart_before_verdict(dut):
    """A restart between a burst's end and the next UW decides the verdict by the quality rule, unverified here."""
    rng = random.Random(10)
    bursts = make_frame(rng, 61, 4, 100, 20, 2, [fm.MOD_QPSK] * 4)
    stream = fm.Stream(rng, bursts)
    restart = bursts[2].start + 30
    _, expected = await check(dut, stream, latency=6, restart_at=restart)
    assert any(t.kind == fm.TOK_UNVERIFIED and t.desc.b == 1 for t in expected.tokens)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def long_latency(dut):
    """Carrier recovery 20 symbols ahead of frame sync with symbols 3 to 6 cycles apart."""
    rng = random.Random(11)
    bursts = make_frame(rng, 70, 3, 20, 4, 1, [fm.MOD_8PSK, fm.MOD_QPSK, fm.MOD_8PSK])
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(0, 6)
    stream.rotate_from(bursts[1].payload_start + 10, 1)
    await check(dut, stream, latency=20, spacing=(3, 6), rng=rng)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def symbol_count_shift(dut):
    """A symbol gained and two lost in payloads move the UW inside the +-2 window."""
    rng = random.Random(12)
    bursts = make_frame(rng, 80, 5, 50, 10, 1, [fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_QPSK,
                                                 fm.MOD_BPSK, fm.MOD_QPSK])
    stream = fm.Stream(rng, bursts)
    stream.shift(rng, bursts[1].payload_start + 20, 1)
    stream.shift(rng, bursts[2].payload_start + 40, -2)
    stream.shift(rng, bursts[3].payload_start + 5, 2)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 3))
    assert expected.events["burst"] == 5


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def restart_at_last_byte(dut):
    """A restart in the cycle before the end token aborts a burst that has all its bytes."""
    rng = random.Random(13)
    bursts = make_frame(rng, 62, 4, 90, 10, 1, [fm.MOD_8PSK] * 4)
    stream = fm.Stream(rng, bursts)
    restart = bursts[1].payload_start + bursts[1].payload_symbols() - 1 + 16
    _, expected = await check(dut, stream, latency=6, restart_at=restart)
    kinds = [t.kind for t in expected.tokens]
    assert fm.TOK_ABORT in kinds and kinds.count(fm.TOK_BYTE) == 4 * 90


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def restart_at_end(dut):
    """A restart in the cycle of the end token still gives that burst a verdict, unverified by its quality."""
    rng = random.Random(13)
    bursts = make_frame(rng, 62, 4, 90, 10, 1, [fm.MOD_8PSK] * 4)
    stream = fm.Stream(rng, bursts)
    restart = bursts[1].payload_start + bursts[1].payload_symbols() - 1 + 16
    _, expected = await check(dut, stream, latency=6, restart_at=restart, restart_delay=1)
    kinds = [t.kind for t in expected.tokens]
    assert fm.TOK_ABORT not in kinds
    assert any(t.kind == fm.TOK_UNVERIFIED and t.desc.b == 1 for t in expected.tokens)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def long_hunt(dut):
    """A UW found after more than half the sequence range of hunting is still accepted."""
    rng = random.Random(14)
    bursts = make_frame(rng, 90, 2, 20, 4, 1, [fm.MOD_QPSK, fm.MOD_BPSK])
    # The restart's hunt descriptor starts 24 symbols after symbol 5, so the
    # first UW ends about 33,000 symbols after that start.
    stream = fm.Stream(rng, bursts, lead_in=33000)
    _, expected = await check(dut, stream, latency=6, seq0=40000, restart_at=5)
    assert expected.events["burst"] == 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def crc_fail_after_hunt(dut):
    """A hunted UW whose first word decodes but whose CRC fails confirms the path and sends no byte."""
    rng = random.Random(15)
    bursts = make_frame(rng, 95, 3, 40, 8, 1, [fm.MOD_8PSK, fm.MOD_QPSK, fm.MOD_QPSK])
    bursts[0].header.crc = (bursts[0].header.bits() & 0xFF) ^ 0x21
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(0, 5)
    bench, expected = await check(dut, stream, latency=8, spacing=(3, 4), rng=rng)
    # The payload descriptor of the failed burst confirmed the path, yet the
    # first byte out belongs to the next burst, and none is erased.
    confirms = [d for d, _ in bench.descriptors if d["confirm"]]
    assert len(confirms) == 3 and expected.events["header_fail"] == 1
    assert expected.tokens[0].kind == fm.TOK_START and expected.tokens[0].desc.b == 1
    assert not any(t.erased for t in bench.tokens if t.kind == fm.TOK_BYTE)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def slip_before_missed_uw(dut):
    """A slip before a UW missed unblocked is found at the next UW, and the lost burst is reported after that verdict."""
    rng = random.Random(16)
    bursts = make_frame(rng, 40, 6, 60, 16, 1, [fm.MOD_8PSK] * 6)
    bursts[2].uw_hidden = True
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(bursts[1].payload_start + 30, 1)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng, miss_limit=3)
    keys = [(t.kind, t.desc.b if t.desc else None) for t in expected.tokens]
    assert keys.index((fm.TOK_SLIPPED, 1)) + 1 == keys.index((fm.TOK_MISSING, 2))
    assert expected.events["slip"] == 1 and expected.events["uw_miss"] >= 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def slip_before_missed_uw_hunt(dut):
    """After a lost UW sends frame sync hunting, the UW it finds gives the pending verdict."""
    rng = random.Random(17)
    bursts = make_frame(rng, 41, 6, 60, 16, 1, [fm.MOD_8PSK] * 6)
    bursts[2].uw_hidden = True
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(bursts[1].payload_start + 30, 7)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng, miss_limit=1)
    keys = [(t.kind, t.desc.b if t.desc else None) for t in expected.tokens]
    assert keys.index((fm.TOK_SLIPPED, 1)) + 1 == keys.index((fm.TOK_MISSING, 2))
    assert expected.events["slip"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def missed_uw_then_restart(dut):
    """A restart after a UW missed unblocked gives the burst before it SLIPPED, then the held MISSING token."""
    rng = random.Random(18)
    bursts = make_frame(rng, 42, 6, 60, 16, 1, [fm.MOD_QPSK] * 6)
    bursts[2].uw_hidden = True
    stream = fm.Stream(rng, bursts)
    restart = bursts[2].payload_start + 20
    _, expected = await check(dut, stream, latency=6, restart_at=restart, miss_limit=3)
    keys = [(t.kind, t.desc.b if t.desc else None) for t in expected.tokens]
    assert keys.index((fm.TOK_SLIPPED, 1)) + 1 == keys.index((fm.TOK_MISSING, 2))


# ---------------------------------------------------------------------------
# IDLE HOLD
# ---------------------------------------------------------------------------
def accepted(expected):
    return [(t.desc.fc, t.desc.b) for t in expected.tokens if t.kind == fm.TOK_START]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def hold_mid_payload(dut):
    """A hold in mid-payload aborts the burst, accepts none of the two UWs under it, and hunts after it."""
    rng = random.Random(40)
    bursts = make_frame(rng, 63, 6, 100, 20, 2, [fm.MOD_QPSK] * 6)
    stream = fm.Stream(rng, bursts)
    hold = (bursts[1].payload_start + 150, bursts[3].start + 200)
    bench, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng, hold=hold)
    kinds = [t.kind for t in expected.tokens]
    assert kinds.count(fm.TOK_ABORT) == 1 and accepted(expected) == [(63, 0), (63, 1), (63, 4), (63, 5)]
    assert expected.events["burst"] == 4 and bench.events["burst"] == 4


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def hold_in_header(dut):
    """A hold before the first header word is decoded sends nothing for the burst and no payload descriptor."""
    rng = random.Random(41)
    bursts = make_frame(rng, 64, 5, 60, 12, 1, [fm.MOD_8PSK, fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_QPSK,
                                                 fm.MOD_BPSK])
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(0, 2)
    hold = (bursts[1].uw_end + 20, bursts[2].uw_end + 50)
    _, expected = await check(dut, stream, latency=6, hold=hold)
    assert accepted(expected) == [(64, 0), (64, 3), (64, 4)]
    assert fm.TOK_ABORT not in [t.kind for t in expected.tokens]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def hold_in_header_late(dut):
    """A hold after the first header word is decoded sends its payload descriptor and still no token."""
    rng = random.Random(42)
    bursts = make_frame(rng, 65, 4, 60, 12, 1, [fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_QPSK, fm.MOD_QPSK])
    stream = fm.Stream(rng, bursts)
    hold = (bursts[1].uw_end + 60, bursts[1].uw_end + 200)
    _, expected = await check(dut, stream, latency=8, spacing=(3, 5), rng=rng, hold=hold)
    assert accepted(expected) == [(65, 0), (65, 2), (65, 3)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def hold_before_verdict(dut):
    """A hold between a burst's end and the next UW gives its verdict by the quality rule, as a restart does."""
    rng = random.Random(43)
    bursts = make_frame(rng, 66, 4, 100, 20, 2, [fm.MOD_QPSK] * 4)
    stream = fm.Stream(rng, bursts)
    hold = (bursts[2].start + 30, bursts[2].start + 400)
    _, expected = await check(dut, stream, latency=6, hold=hold)
    assert any(t.kind == fm.TOK_UNVERIFIED and t.desc.b == 1 for t in expected.tokens)
    assert accepted(expected) == [(66, 0), (66, 1), (66, 3)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def hold_after_missed_uw(dut):
    """A hold after a UW missed unblocked gives the burst before it SLIPPED, then the held MISSING token."""
    rng = random.Random(44)
    bursts = make_frame(rng, 67, 6, 60, 16, 1, [fm.MOD_QPSK] * 6)
    bursts[2].uw_hidden = True
    stream = fm.Stream(rng, bursts)
    hold = (bursts[2].payload_start + 20, bursts[3].payload_start + 20)
    _, expected = await check(dut, stream, latency=6, hold=hold, miss_limit=3)
    keys = [(t.kind, t.desc.b if t.desc else None) for t in expected.tokens]
    assert keys.index((fm.TOK_SLIPPED, 1)) + 1 == keys.index((fm.TOK_MISSING, 2))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def hold_to_end(dut):
    """A hold that lasts past the last burst accepts nothing more, and frame lock stays 0."""
    rng = random.Random(45)
    bursts = make_frame(rng, 68, 4, 40, 8, 1, [fm.MOD_BPSK, fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_QPSK])
    stream = fm.Stream(rng, bursts)
    hold = (bursts[1].payload_start + 40, 1 << 20)
    _, expected = await check(dut, stream, latency=6, hold=hold)
    assert accepted(expected) == [(68, 0), (68, 1)]


# ---------------------------------------------------------------------------
# VERDICTS AT A BLOCKED UW
# ---------------------------------------------------------------------------
def verdicts(expected):
    return [(t.kind, t.desc.fc, t.desc.b) for t in expected.tokens
            if t.kind in (fm.TOK_CLEAN, fm.TOK_SLIPPED, fm.TOK_UNVERIFIED)]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def blocked_uw_after_burst(dut):
    """A blockage from the symbol after a burst's last one covers the next UW: the burst is unverified,
    its bytes pass unerased, and the lost burst's MISSING token follows the verdict at once."""
    rng = random.Random(30)
    bursts = make_frame(rng, 30, 4, 60, 12, 1, [fm.MOD_QPSK, fm.MOD_8PSK, fm.MOD_QPSK, fm.MOD_BPSK])
    stream = fm.Stream(rng, bursts)
    stream.block(bursts[2].start, 300)
    bench, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng)
    keys = [(t.kind, t.desc.b if t.desc else None) for t in expected.tokens]
    assert keys.index((fm.TOK_UNVERIFIED, 1)) + 1 == keys.index((fm.TOK_MISSING, 2))
    assert expected.events["unverified"] == 1 and expected.events["slip"] == 0
    start = keys.index((fm.TOK_START, 1))
    assert not any(t.erased for t in bench.tokens[start + 1:start + 61])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def blocked_uw_inside_burst(dut):
    """A blockage that starts 100 symbols before a burst's end and covers the next UW: the quality is
    taken over the unblocked symbols before it, the blocked bytes are erased and the rest pass."""
    rng = random.Random(31)
    bursts = make_frame(rng, 31, 4, 60, 12, 1, [fm.MOD_QPSK] * 4)
    stream = fm.Stream(rng, bursts)
    end = bursts[1].payload_start + bursts[1].payload_symbols()
    stream.block(end - 100, 400)
    for position in range(end - 100, end):
        stream.quality[position] = 0  # the estimate after the signal is gone does not count
    bench, expected = await check(dut, stream, latency=6)
    assert verdicts(expected)[:2] == [(fm.TOK_CLEAN, 31, 0), (fm.TOK_UNVERIFIED, 31, 1)]
    assert expected.events["unverified"] == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def blocked_uw_quality(dut):
    """The quality rule at a blocked UW: a low symbol 70 unblocked symbols before the end is outside
    the last 64 (unverified), one 20 before the end (slipped), an estimate not yet valid (slipped),
    and a short 8PSK payload of 16 symbols, all of them good (unverified)."""
    rng = random.Random(32)
    bursts = (make_frame(rng, 32, 8, 40, 8, 1, [fm.MOD_QPSK] * 8)
              + make_frame(rng, 33, 6, 6, 2, 1, [fm.MOD_8PSK] * 6))
    stream = fm.Stream(rng, bursts)

    def last_symbol(burst):
        return burst.payload_start + burst.payload_symbols() - 1

    stream.quality[last_symbol(bursts[0]) - 69] = 0x1F
    stream.block(bursts[1].start, 64)
    stream.quality[last_symbol(bursts[2]) - 19] = 0x1F
    stream.block(bursts[3].start, 64)
    stream.quality_valid[last_symbol(bursts[4]) - 40] = False
    stream.block(bursts[5].start, 64)
    stream.block(bursts[10].start, 64)
    bench, expected = await check(dut, stream, latency=6, spacing=(3, 5), rng=rng, miss_limit=3)
    got = verdicts(expected)
    assert (fm.TOK_UNVERIFIED, 32, 0) in got and (fm.TOK_SLIPPED, 32, 2) in got
    assert (fm.TOK_SLIPPED, 32, 4) in got and (fm.TOK_UNVERIFIED, 33, 1) in got
    assert expected.events["unverified"] == 2 and expected.events["slip"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def blocked_uw_threshold(dut):
    """Each modulation is judged by its own field of BGL_VERDICT (0x24, 0x30, 0x48): a payload at its
    field's value holds, one symbol an LSB below it does not. The fields differ, so a burst judged by
    another modulation's field gets the other verdict."""
    rng = random.Random(33)
    thresholds = (0x24, 0x30, 0x48)
    modulations = [fm.MOD_BPSK] * 4 + [fm.MOD_QPSK] * 4 + [fm.MOD_8PSK] * 4
    bursts = make_frame(rng, 34, 12, 40, 8, 1, modulations) + make_frame(rng, 35, 2, 40, 8, 1, [fm.MOD_QPSK] * 2)
    stream = fm.Stream(rng, bursts)
    for burst in bursts[:12]:
        for position in payload_range(burst):
            stream.quality[position] = thresholds[burst.header.modulation]
    for index in (2, 6, 10):
        end = bursts[index].payload_start + bursts[index].payload_symbols()
        stream.quality[end - 5] = thresholds[bursts[index].header.modulation] - 1
    for index in (1, 3, 5, 7, 9, 11):
        stream.block(bursts[index].start, 64)
    _, expected = await check(dut, stream, latency=6, verdict_quality=thresholds, miss_limit=3)
    got = verdicts(expected)
    for b in (0, 4, 8):
        assert (fm.TOK_UNVERIFIED, 34, b) in got, f"model: burst {b} not unverified"
    for b in (2, 6, 10):
        assert (fm.TOK_SLIPPED, 34, b) in got, f"model: burst {b} not slipped"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def slip_before_blocked_uw(dut):
    """An 8PSK slip in the last symbols of a burst whose next UW is blocked, with the short-window
    quality dipping below the register around it: the burst is slipped at the blocked UW, and the
    rotation counts as a slip at the next UW found, which has no verdict left to give."""
    rng = random.Random(34)
    bursts = make_frame(rng, 35, 4, 60, 16, 1, [fm.MOD_8PSK] * 4)
    stream = fm.Stream(rng, bursts)
    end = bursts[1].payload_start + bursts[1].payload_symbols()
    stream.rotate_from(end - 30, 1)
    for position in range(end - 40, end - 25):
        stream.quality[position] = 0x10
    stream.block(bursts[2].start, 200)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng)
    assert (fm.TOK_SLIPPED, 35, 1) in verdicts(expected)
    assert expected.events["slip"] == 1 and expected.events["unverified"] == 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def restart_after_blocked_verdict(dut):
    """A restart inside the blockage, after the verdict point, leaves the unverified verdict as it was
    and adds no verdict; frame sync then hunts and relocks on the next frame."""
    rng = random.Random(35)
    bursts = (make_frame(rng, 36, 4, 60, 12, 1, [fm.MOD_QPSK] * 4)
              + make_frame(rng, 37, 4, 60, 12, 1, [fm.MOD_QPSK] * 4))
    stream = fm.Stream(rng, bursts)
    stream.block(bursts[2].start, 500)
    restart = bursts[2].start + 300
    _, expected = await check(dut, stream, latency=6, restart_at=restart)
    got = verdicts(expected)
    assert got[1] == (fm.TOK_UNVERIFIED, 36, 1)
    assert sum(1 for kind, fc, b in got if (fc, b) == (36, 1)) == 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def restart_before_verdict_low_quality(dut):
    """A restart before the verdict point with the quality below the register in the burst's last
    symbols gives SLIPPED."""
    rng = random.Random(36)
    bursts = make_frame(rng, 38, 4, 100, 20, 2, [fm.MOD_QPSK] * 4)
    stream = fm.Stream(rng, bursts)
    end = bursts[1].payload_start + bursts[1].payload_symbols()
    stream.quality[end - 1] = 0
    restart = bursts[2].start + 30
    _, expected = await check(dut, stream, latency=6, restart_at=restart)
    assert (fm.TOK_SLIPPED, 38, 1) in verdicts(expected)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def blocked_uw_depth_one(dut):
    """D = 1 frames, the UW after a frame's only burst blocked: the burst is UNVERIFIED at the blocked
    position, before the MISSING token of the next frame, and the flywheel finds the frame after."""
    rng = random.Random(37)
    bursts = []
    for fc in range(40, 44):
        bursts += make_frame(rng, fc, 1, 40, 8, 1, [fm.MOD_QPSK])
    stream = fm.Stream(rng, bursts)
    stream.block(bursts[2].start, 120)
    _, expected = await check(dut, stream, latency=6, spacing=(3, 4), rng=rng)
    keys = [(t.kind, t.desc.fc if t.desc else None) for t in expected.tokens]
    assert keys.index((fm.TOK_UNVERIFIED, 41)) + 1 == keys.index((fm.TOK_MISSING, 42))
    assert (fm.TOK_START, 43) in keys
