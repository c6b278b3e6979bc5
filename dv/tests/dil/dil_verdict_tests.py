import cocotb

from dil_model import BURST_OVERHEAD, TOK_CLEAN, TOK_SLIPPED, TOK_UNVERIFIED
from dil_stim import Code, burst, desc, whole_frame
from dil_tb import PERIOD_10MSYM, PERIOD_100MSYM, always, new_bench


def burst_beats(bench, frame, code, b):
    """Beats of burst b in the frame-th frame to leave, in codeword order."""
    spans = bench.frame_spans()
    first, last, _ = spans[frame]
    beats = [beat for cycle, beat in bench.beats if first <= cycle <= last]
    codewords = code.m * code.d
    chosen = []
    for index, beat in enumerate(beats):
        c, i = divmod(index, code.n)
        if (i * codewords + c) // code.payload == b:
            chosen.append(beat)
    assert len(chosen) == code.payload, f"{len(chosen)} beats of burst {b}, payload {code.payload}"
    return chosen


def assert_erased(bench, frame, code, b, erased):
    beats = burst_beats(bench, frame, code, b)
    if erased:
        assert all(beat.erased and beat.data == 0 for beat in beats), f"burst {b} of frame {frame} not erased"
    else:
        assert any(not beat.erased for beat in beats), f"burst {b} of frame {frame} erased"


def backstop_cycles(code, period):
    return code.d * (BURST_OVERHEAD + 8 * code.m * code.n) * period


@cocotb.test()
async def next_frame_closes_unchecked_burst(dut):
    """Burst 1 ends and the next frame starts before its verdict: the frame closes with burst 1 read
    as erased, while burst 0, which had its verdict, is read as received."""
    bench = await new_bench(dut, seed=31, watchdog=40_000)
    rng = bench.rng
    code = Code(12, 4, 1, 3)
    items = burst(rng, 40, 0, code, erase_rate=0.0) + [desc(TOK_CLEAN, 40, 0, code)]
    items += burst(rng, 40, 1, code, erase_rate=0.0)
    items += whole_frame(rng, 41, code)
    bench.load(items)
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    assert len(bench.frame_spans()) == 2
    assert_erased(bench, 0, code, 0, erased=False)
    assert_erased(bench, 0, code, 1, erased=True)
    assert_erased(bench, 0, code, 2, erased=True)


@cocotb.test()
async def verdict_after_backstop_ignored(dut):
    """100 Msym/s, burst 0's CLEAN verdict arrives after the backstop has closed its frame: the burst
    stays erased and the late verdict changes nothing."""
    bench = await new_bench(dut, seed=32, watchdog=60_000, symbol_period=PERIOD_100MSYM)
    rng = bench.rng
    code = Code(3, 2, 1, 2)
    wait = backstop_cycles(code, PERIOD_100MSYM) + 200
    items = burst(rng, 50, 0, code, erase_rate=0.0) + [wait, desc(TOK_CLEAN, 50, 0, code)]
    items += whole_frame(rng, 51, code)
    bench.load(items)
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    assert len(bench.frame_spans()) == 2
    assert_erased(bench, 0, code, 0, erased=True)


@cocotb.test()
async def verdict_before_backstop_kept(dut):
    """10 Msym/s, burst 0's CLEAN verdict arrives four symbols before the backstop: the burst is read as
    received when the backstop closes the frame."""
    bench = await new_bench(dut, seed=33, watchdog=60_000, symbol_period=PERIOD_10MSYM)
    rng = bench.rng
    code = Code(3, 2, 1, 2)
    payload = burst(rng, 60, 0, code, erase_rate=0.0)
    wait = backstop_cycles(code, PERIOD_10MSYM) - len(payload) - 4 * PERIOD_10MSYM
    items = payload + [wait, desc(TOK_CLEAN, 60, 0, code)]
    bench.load(items)
    await bench.run(always(1), drain=False)
    await bench.run(always(1), cycles=12 * PERIOD_10MSYM)
    assert bench.frame_spans(), "backstop did not close the frame"
    bench.load(whole_frame(rng, 61, code))
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    assert_erased(bench, 0, code, 0, erased=False)


@cocotb.test()
async def unverified_read_as_received(dut):
    """A frame of three bursts whose middle burst is UNVERIFIED and whose last is SLIPPED: the unverified
    burst is read as received, like a clean one, and only the slipped one is erased."""
    bench = await new_bench(dut, seed=34, watchdog=60_000)
    rng = bench.rng
    code = Code(12, 4, 1, 3)
    items = whole_frame(rng, 70, code, verdicts={1: TOK_UNVERIFIED, 2: TOK_SLIPPED}, erase_rate=0.0)
    items += whole_frame(rng, 71, code, verdicts={0: TOK_UNVERIFIED})
    bench.load(items)
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    assert len(bench.frame_spans()) == 2
    assert_erased(bench, 0, code, 0, erased=False)
    assert_erased(bench, 0, code, 1, erased=False)
    assert_erased(bench, 0, code, 2, erased=True)


async def verdict_gates_read(dut, seed, code, verdict_b):
    """Every burst of a frame with its verdict except the last, which ends and gets UNVERIFIED only
    after a wait: nothing is read before that verdict, and the burst is read as received."""
    bench = await new_bench(dut, seed=seed, watchdog=80_000)
    rng = bench.rng
    items = whole_frame(rng, 80, code, verdicts={verdict_b: TOK_UNVERIFIED}, erase_rate=0.0)
    verdict = items.pop()
    bench.load(items)
    await bench.run(always(1), drain=False)
    # a blocked UW decides the verdict about 66 symbols after the end, 26,400 cycles at 1 Msym/s
    await bench.run(always(1), cycles=26_400)
    assert not bench.beats, "frame read before the verdict of its last burst"
    bench.load([verdict])
    await bench.run(always(1))
    bench.check_events()
    bench.check_drained()
    assert len(bench.frame_spans()) == 1
    assert_erased(bench, 0, code, verdict_b, erased=False)


@cocotb.test()
async def unverified_depth_one(dut):
    """D = 1: the frame is its one burst, and it is read only once the UNVERIFIED verdict is in."""
    await verdict_gates_read(dut, 35, Code(40, 8, 2, 1), 0)


@cocotb.test()
async def unverified_last_burst(dut):
    """D = 4: the last burst of the frame gets UNVERIFIED late, and the frame waits for it."""
    await verdict_gates_read(dut, 36, Code(30, 8, 1, 4), 3)
