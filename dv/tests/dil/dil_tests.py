import cocotb

from dil_model import BACKSTOP_MARGIN, BURST_OVERHEAD, TOK_ABORT, TOK_CLEAN, TOK_MISSING, TOK_SLIPPED, TOK_START
from dil_stim import Backpressure, Code, RandomStream, burst, desc, whole_frame
from dil_tb import PERIOD_1MSYM, PERIOD_10MSYM, PERIOD_100MSYM, always, new_bench

READ_LATENCY = 16  # close to the first beat, generous

# ---------------------------------------------------------------------------
# directed
# ---------------------------------------------------------------------------


@cocotb.test()
async def basic_frames(dut):
    """Whole frames of three codes, output one byte per cycle with ready high."""
    bench = await new_bench(dut, seed=1, watchdog=60_000)
    rng = bench.rng
    codes = [Code(20, 4, 2, 5), Code(255, 32, 1, 16), Code(7, 2, 8, 7)]
    items = []
    for index, code in enumerate(codes):
        items += whole_frame(rng, 100 + index, code)
    bench.load(items)
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    spans = bench.frame_spans()
    assert len(spans) == len(codes)
    for (first, last, beats), code in zip(spans, codes):
        assert beats == code.n * code.m * code.d
        assert last - first + 1 == beats, f"frame of {beats} beats took {last - first + 1} cycles"


@cocotb.test()
async def throughput_bank_swap(dut):
    """Two closed frames of different codes leave back to back, one byte per cycle."""
    bench = await new_bench(dut, seed=2, watchdog=40_000)
    rng = bench.rng
    first_code, second_code = Code(204, 16, 2, 12), Code(33, 32, 8, 3)
    bench.load(whole_frame(rng, 5, first_code) + whole_frame(rng, 6, second_code))
    await bench.run(always(0), drain=False)
    await bench.run(always(0), cycles=20)
    assert int(dut.busy_o.value) == 1
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    (first, last, beats), (second_first, second_last, second_beats) = bench.frame_spans()
    total = beats + second_beats
    assert second_last - first + 1 == total, \
        f"{total} beats took {second_last - first + 1} cycles across the bank swap"


@cocotb.test()
async def burst_events(dut):
    """Missing, slipped, aborted, repeated and late bursts, and a frame opened by a missing burst."""
    bench = await new_bench(dut, seed=3, watchdog=80_000)
    rng = bench.rng
    code = Code(40, 8, 2, 6)
    items = []
    # frame 10: burst 1 missing, 2 slipped, 3 aborted, 4 repeated (closes the frame)
    items += burst(rng, 10, 0, code) + [desc(TOK_CLEAN, 10, 0, code)]
    items += [desc(TOK_MISSING, 10, 1, code)]
    items += burst(rng, 10, 2, code) + [desc(TOK_SLIPPED, 10, 2, code)]
    items += burst(rng, 10, 3, code, count=17) + [desc(TOK_ABORT, 10, 3, code)]
    items += burst(rng, 10, 4, code) + [desc(TOK_CLEAN, 10, 4, code)]
    items += burst(rng, 10, 4, code) + [desc(TOK_CLEAN, 10, 4, code)]
    items += burst(rng, 10, 5, code) + [desc(TOK_CLEAN, 10, 5, code)]
    # frame 11 opened at burst 2, then a late burst of frame 10
    items.append(1500)
    other = Code(9, 2, 3, 4)
    items += burst(rng, 11, 2, other) + [desc(TOK_CLEAN, 11, 2, other)]
    items += burst(rng, 10, 1, code) + [desc(TOK_CLEAN, 10, 1, code)]
    items += burst(rng, 11, 3, other) + [desc(TOK_CLEAN, 11, 3, other)]
    # frame 12 opened by its missing burst 0, carrying the old code
    items.append(1500)
    third = Code(30, 6, 1, 3)
    items += [desc(TOK_MISSING, 12, 0, other)]
    items += burst(rng, 12, 1, third) + [desc(TOK_CLEAN, 12, 1, third)]
    items += burst(rng, 12, 2, third) + [desc(TOK_CLEAN, 12, 2, third)]
    # frame 13 of one burst, then a start of frame 13 again
    items.append(1500)
    single = Code(5, 2, 1, 1)
    items += whole_frame(rng, 13, single)
    items += burst(rng, 13, 0, single) + [desc(TOK_CLEAN, 13, 0, single)]
    bench.load(items)
    await bench.run(Backpressure(rng, low=0.1, max_low=200))
    bench.check_events()
    bench.check_drained()
    assert not bench.overflow_seen
    assert len(bench.dropped_seen) == 4
    assert len(bench.frame_spans()) == 4


@cocotb.test()
async def last_burst_verdict(dut):
    """A slip in the last burst is reported after its end; the frame waits for it."""
    bench = await new_bench(dut, seed=4, watchdog=120_000)
    rng = bench.rng
    code = Code(255, 16, 8, 16)
    items = whole_frame(rng, 300, code, verdicts={15: TOK_SLIPPED}, erase_rate=0.0)
    verdict = items.pop()
    bench.load(items)
    await bench.run(always(1), drain=False)
    # 64 symbols at 1 Msym/s are 25,600 cycles; nothing may leave meanwhile
    await bench.run(always(1), cycles=25_600)
    assert not bench.beats, "frame read before the verdict of its last burst"
    bench.load([verdict])
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    payload = code.m * code.n
    codewords = code.m * code.d
    erased = [0] * codewords
    for index, (_, beat) in enumerate(bench.beats):
        codeword, byte = divmod(index, code.n)
        if (byte * codewords + codeword) // payload == 15:
            assert beat.erased, "byte of the slipped burst left unerased"
        erased[codeword] += beat.erased
    assert max(erased) <= code.p, "slipped burst costs more erasures than parity"


@cocotb.test()
async def code_change_first_burst_lost(dut):
    """Burst 15 of one frame and burst 0 of the next are lost at a code change."""
    bench = await new_bench(dut, seed=5, watchdog=60_000)
    rng = bench.rng
    old, new = Code(255, 32, 1, 16), Code(204, 32, 1, 16)
    items = whole_frame(rng, 7, old, verdicts={15: TOK_MISSING}, erase_rate=0.0)
    items += [desc(TOK_MISSING, 8, 0, old)]
    for b in range(1, new.d):
        items += burst(rng, 8, b, new, erase_rate=0.0) + [desc(TOK_CLEAN, 8, b, new)]
    bench.load(items)
    # the second frame must become readable on its last verdict alone
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    spans = bench.frame_spans()
    assert len(spans) == 2
    second = [beat for _, beat in bench.beats[spans[0][2]:]]
    assert all(beat.n == new.n for beat in second)
    limit = -(-new.n // new.d)
    for codeword in range(new.m * new.d):
        count = sum(beat.erased for beat in second[codeword * new.n:(codeword + 1) * new.n])
        assert 0 < count <= limit, f"codeword {codeword} has {count} erasures"


@cocotb.test()
async def code_change_while_draining(dut):
    """A new code fills one bank while the other drains slowly under backpressure."""
    bench = await new_bench(dut, seed=6, watchdog=200_000)
    rng = bench.rng
    codes = [Code(255, 32, 8, 4), Code(17, 4, 5, 9), Code(120, 10, 3, 16), Code(3, 2, 1, 2)]
    items = []
    for index, code in enumerate(codes):
        items += whole_frame(rng, 40 + index, code)
        items.append(rng.randint(500, 3000))
    bench.load(items)
    await bench.run(Backpressure(rng, high=0.1, low=0.3, max_low=800))
    bench.check_events()
    bench.check_drained()
    assert len(bench.frame_spans()) == len(codes) - len(bench.overflow_seen)
    assert bench.frame_spans(), "no frame left"


@cocotb.test()
async def overflow_drops_whole_frame(dut):
    """With the output stalled, the third and fourth frames find no bank."""
    bench = await new_bench(dut, seed=7, watchdog=60_000)
    rng = bench.rng
    code = Code(50, 10, 2, 8)
    items = []
    for index in range(4):
        items += whole_frame(rng, 200 + index, code)
    bench.load(items)
    await bench.run(always(0), drain=False)
    await bench.run(always(0), cycles=3000)
    assert len(bench.overflow_seen) == 2
    assert not bench.beats
    await bench.drain(always(1))
    bench.load(whole_frame(rng, 204, code))
    await bench.run(Backpressure(rng))
    bench.check_events()
    bench.check_drained()
    assert len(bench.overflow_seen) == 2
    assert len(bench.frame_spans()) == 3


async def silent_frame(dut, period, seed, opened_by_missing=False, verdict=True):
    """Burst 0 of a two-burst frame, then silence: the frame closes D (160 + 8 m n) symbol pulses
    after the token that opened it, not before, and a late burst of it is dropped."""
    bench = await new_bench(dut, seed=seed, watchdog=600_000, symbol_period=period)
    rng = bench.rng
    code = Code(3, 2, 1, 2)
    items = [rng.randint(1, 3 * period)]
    if opened_by_missing:
        items += [desc(TOK_MISSING, 900, 0, code)]
        code = Code(3, 2, 1, 3)
        items += burst(rng, 900, 1, code) + [desc(TOK_CLEAN, 900, 1, code)]
    else:
        items += burst(rng, 900, 0, code) + ([desc(TOK_CLEAN, 900, 0, code)] if verdict else [])
    bench.load(items)
    await bench.run(always(1), drain=False)
    low, high = bench.model.deadline_low, bench.model.deadline
    symbols = code.d * (BURST_OVERHEAD + 8 * code.m * code.n)
    dut._log.info("%d cycles a symbol: frame opened in cycle %d, %d symbols, close expected in cycles %d to %d",
                  period, bench.model.open_cycle, symbols, low, high)
    assert high - bench.model.open_cycle >= symbols * period - period, "model deadline shorter than the symbols"

    # stall most of the wait in one simulator call, then watch the edge
    if low - bench.cycle > 400:
        await bench.idle(low - bench.cycle - 200)
    await bench.run(always(1), cycles=low - BACKSTOP_MARGIN - bench.cycle)
    assert not bench.beats, "frame closed before its backstop"
    await bench.run(always(1), cycles=high + BACKSTOP_MARGIN + READ_LATENCY - bench.cycle)
    assert bench.beats, f"backstop did not close the frame by cycle {high + BACKSTOP_MARGIN + READ_LATENCY}"
    first = bench.beats[0][0]
    dut._log.info("first beat in cycle %d, %d cycles after the expected close", first, first - high)

    bench.load(burst(rng, 900, code.d - 1, code) + [desc(TOK_CLEAN, 900, code.d - 1, code)] +
               whole_frame(rng, 901, code))
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    assert len(bench.dropped_seen) == 1
    assert len(bench.frame_spans()) == 2


@cocotb.test()
async def backstop_closes_silent_frame(dut):
    """1 Msym/s (a symbol pulse every 400 cycles)."""
    await silent_frame(dut, PERIOD_1MSYM, seed=8)


@cocotb.test()
async def backstop_silent_frame_10msym(dut):
    """10 Msym/s (a symbol pulse every 40 cycles)."""
    await silent_frame(dut, PERIOD_10MSYM, seed=16)


@cocotb.test()
async def backstop_silent_frame_100msym(dut):
    """100 Msym/s (a symbol pulse every 4 cycles)."""
    await silent_frame(dut, PERIOD_100MSYM, seed=17)


@cocotb.test()
async def backstop_burst_without_verdict(dut):
    """10 Msym/s, burst 0 ends but its verdict never comes: the backstop closes the frame and the
    burst, whose rotation was never checked, is read as erased."""
    await silent_frame(dut, PERIOD_10MSYM, seed=19, verdict=False)


@cocotb.test()
async def backstop_opened_by_missing(dut):
    """10 Msym/s, a frame opened by a missing burst 0 whose first start changes the code: the limit
    comes from the new code, counted from the missing token."""
    await silent_frame(dut, PERIOD_10MSYM, seed=18, opened_by_missing=True)


async def next_frame_at_backstop(dut, seed, opening_kind):
    """RS(60,44), m = 1, D = 3 at 10 Msym/s: bursts 0 and 2 of a frame with their verdicts and no token
    of burst 1, then the next frame's first token (a start of burst 0, or a missing burst 0 and its
    bursts 1 and 2) presented in each cycle from three before to three after the backstop instant.
    Both frames leave every time, and the scoreboard reads burst 1 of the first as erased."""
    bench = await new_bench(dut, seed=seed, watchdog=800_000, symbol_period=PERIOD_10MSYM)
    rng = bench.rng
    code = Code(60, 16, 1, 3)
    # a token of the next frame closes the old one whether it comes before or after the backstop, so
    # the model's outcome holds in every cycle of the window
    bench.hold_backstop = False
    offsets = range(-3, 4)
    for trial, offset in enumerate(offsets):
        fc = 300 + 2 * trial
        items = burst(rng, fc, 0, code) + [desc(TOK_CLEAN, fc, 0, code)]
        items += burst(rng, fc, 2, code) + [desc(TOK_CLEAN, fc, 2, code)]
        bench.load(items)
        await bench.run(always(1), drain=False)
        low, high = bench.model.deadline_low, bench.model.deadline
        target = high + offset
        assert low == high, "a symbol pulse in the opening cycle leaves the backstop instant open"
        await bench.idle(target - 200 - bench.cycle)
        await bench.run(always(1), cycles=target - 1 - bench.cycle)
        if opening_kind == TOK_MISSING:
            items = [desc(TOK_MISSING, fc + 1, 0, code)]
            for b in range(1, code.d):
                items += burst(rng, fc + 1, b, code) + [desc(TOK_CLEAN, fc + 1, b, code)]
        else:
            items = whole_frame(rng, fc + 1, code)
        bench.load(items)
        await bench.run(always(1))
        assert bench.beats and bench.beats[-1][0] > target
        first = [cycle for cycle, beat in bench.beats if beat.frame_first and beat.cw_first]
        dut._log.info("next frame's token in cycle %d (%+d from the backstop instant), frames out from %s",
                      target, offset, first[-2:])
        bench.check_events()
        bench.check_drained()
        assert len(bench.frame_spans()) == 2 * (trial + 1), "a frame was not delivered"
    assert not bench.dropped_seen and not bench.overflow_seen


@cocotb.test()
async def backstop_meets_next_start(dut):
    """The next frame opens with the start of its burst 0."""
    await next_frame_at_backstop(dut, seed=20, opening_kind=TOK_START)


@cocotb.test()
async def backstop_meets_next_missing(dut):
    """The next frame opens with a missing burst 0."""
    await next_frame_at_backstop(dut, seed=21, opening_kind=TOK_MISSING)


@cocotb.test()
async def missing_closes_and_completes(dut):
    """An open frame of D = 2 with burst 1 still to come, then the next frame's missing burst 0 with
    D = 1: one token closes the open frame with its bank and gives the bankless new frame its only
    verdict, so two frames close in one cycle and one bank is closed."""
    bench = await new_bench(dut, seed=22, watchdog=40_000)
    rng = bench.rng
    code, single = Code(12, 4, 1, 2), Code(12, 4, 1, 1)
    items = burst(rng, 60, 0, code, erase_rate=0.0) + [desc(TOK_CLEAN, 60, 0, code)]
    items += [desc(TOK_MISSING, 61, 0, single)]
    items += whole_frame(rng, 62, code)
    bench.load(items)
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    assert not bench.dropped_seen and not bench.overflow_seen
    assert len(bench.frame_spans()) == 2, "frames 60 and 62 leave, 61 has no bank"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset while frames fill and drain, then a burst start in the first cycle after it."""
    bench = await new_bench(dut, seed=9, watchdog=120_000)
    rng = bench.rng
    stream = RandomStream(rng, frames=6, max_frame_bytes=3000).items()
    bench.load(stream)
    await bench.run(Backpressure(rng, max_low=300), cycles=9000)
    assert bench.beats and not bench.model.drained(), "reset not in mid-traffic"
    bench.beats = []
    bench.load(RandomStream(rng, frames=4, max_frame_bytes=3000).items())
    await bench.reset(5)
    assert bench.position == 1, "no token in the first cycle after reset"
    assert not int(dut.cw_valid_o.value)
    await bench.run(Backpressure(rng, max_low=300))
    bench.check_events()
    bench.check_drained()


# ---------------------------------------------------------------------------
# random
# ---------------------------------------------------------------------------


async def random_run(dut, seed, frames, watchdog, ready, **stream_options):
    # symbols at 100 Msym/s, three to five cycles apart as from the interpolator
    bench = await new_bench(dut, seed=seed, watchdog=watchdog, symbol_period=PERIOD_100MSYM, jitter=1)
    rng = bench.rng
    stream = RandomStream(rng, frames=frames, **stream_options)
    bench.load(stream.items())
    await bench.run(ready(rng))
    bench.check_events()
    bench.check_drained()
    dut._log.info("%d frames out, %d dropped bursts, %d overflows, %d bank races, %d cycles",
                  len(bench.frame_spans()), len(bench.dropped_seen), len(bench.overflow_seen),
                  bench.settled, bench.cycle)
    if stream.meet_backstop:
        dut._log.info("next frame's token against the backstop: %s",
                      ", ".join(f"{count} {name}" for name, count in bench.meetings.items()))
    return bench


@cocotb.test()
async def random_events(dut):
    """Short frames, every burst event, random backpressure."""
    await random_run(dut, 11, 60, 400_000, lambda rng: Backpressure(rng, max_low=2000),
                     max_frame_bytes=2500, event_rate=2.0, spacing=0.5)


@cocotb.test()
async def random_tiny_frames(dut):
    """Frames of a few codewords, so new frames often meet a bank in its last bytes."""
    await random_run(dut, 15, 300, 400_000, lambda rng: Backpressure(rng, max_low=100),
                     max_frame_bytes=48, spacing=0.3)


@cocotb.test()
async def random_long_stalls(dut):
    """Large frames and code changes with long output stalls, so frames overflow."""
    await random_run(dut, 12, 10, 400_000,
                     lambda rng: Backpressure(rng, high=0.4, low=0.3, max_low=10_000),
                     max_frame_bytes=8000, spacing=0.5, large_codes=True)


@cocotb.test()
async def random_backstop(dut):
    """Gaps past the backstop inside frames; later bursts of a closed frame are dropped."""
    max_bytes = 1500
    longest = (16 * BURST_OVERHEAD + 8 * max_bytes + 100) * (PERIOD_100MSYM + 1)
    await random_run(dut, 13, 30, 1_000_000, lambda rng: Backpressure(rng, max_low=1000),
                     max_frame_bytes=max_bytes, long_gap=longest)


@cocotb.test()
async def random_backstop_meets_token(dut):
    """Frames held open by a burst without a token or a verdict, each followed by the next frame's
    first token one cycle before, at or one cycle after its backstop instant."""
    bench = await random_run(dut, 24, 50, 1_000_000, lambda rng: Backpressure(rng, max_low=1000),
                             max_frame_bytes=400, meet_backstop=0.6)
    meetings = bench.meetings
    for name in ("start at", "missing at", "before", "after"):
        assert meetings[name] >= 2, f"only {meetings[name]} tokens {name} the backstop"


@cocotb.test()
async def random_ready_high(dut):
    """With ready held high every frame leaves at one byte per cycle."""
    bench = await random_run(dut, 14, 30, 400_000, lambda rng: always(1),
                             max_frame_bytes=4000, spacing=0.5)
    for first, last, beats in bench.frame_spans():
        assert last - first + 1 == beats, f"frame of {beats} beats took {last - first + 1} cycles"
