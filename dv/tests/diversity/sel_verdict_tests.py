import random

import cocotb

from model.bglmodel import selector as sm
from sel_bench import SelectorBench

SEED = cocotb.RANDOM_SEED

# selector specification: verdict timer and symbol stand-in
VERDICT_SYMBOLS = 104
SILENCE_CYCLES = 1024
SYMBOL_PERIOD = 4  # cycles, 100 Msym/s
TIMEOUT = 100
CODE = (12, 4, 1, 2)
UNSHOWN = "unshown"  # SLIPPED with the erased flag: no UW showed the slip


def make_desc(frame_count, b, code=CODE):
    n, p, m, d = code
    return sm.Desc(frame_count, b, n, p, m, d, 1)


def copy_tokens(desc, start, values, end=True, spacing=3):
    """START, one byte per (data, erased, reliability) every spacing cycles, END; returns (tokens, END cycle)."""
    tokens = [(start, sm.Token(sm.START, desc))]
    t = start
    for data, erased, reliability in values:
        t += spacing
        tokens.append((t, sm.Token(sm.BYTE, desc, data, erased, reliability)))
    t += 1
    if end:
        tokens.append((t, sm.Token(sm.END, desc)))
    return tokens, t


def byte_values(rng, size, erased=False, reliability=None):
    return [(rng.randrange(256), int(erased), rng.randrange(1, 256) if reliability is None else reliability)
            for _ in range(size)]


def steady_symbols(bench, first, last, paths=(0, 1), period=SYMBOL_PERIOD, phase=(0, 1)):
    """Replace the bench's random symbol pulses by one every period cycles on the given paths."""
    bench.symbols = {}
    for cycle in range(first, last + 1):
        bits = 0
        for path in paths:
            if (cycle - first) % period == phase[path]:
                bits |= 1 << path
        if bits:
            bench.symbols[cycle] = bits


async def open_bench(dut, seed):
    bench = SelectorBench(dut, seed)
    await bench.start(TIMEOUT)
    return bench


def output_bursts(bench):
    """Output tokens split per burst as (kinds, cycles)."""
    bursts = []
    for cycle, token in bench.outputs:
        if token.kind in (sm.START, sm.MISSING):
            bursts.append(([], []))
        bursts[-1][0].append(token.kind)
        bursts[-1][1].append(cycle)
    return bursts


def pulses_between(bench, first, last):
    return sum(1 for cycle in bench.symbol_out if first < cycle <= last)


async def run_pair(dut, seed, supplies, verdicts, verdict_delay, alone=False, bench=None):
    """One burst from both paths (or path 0 alone, path 1 missing), then a normal closing burst.

    supplies[path]: the path's bytes win every choice (True) or are erased (False).
    verdicts[path]: CLEAN, UNVERIFIED, SLIPPED, UNSHOWN or None (the verdict comes only 3000 cycles later,
    as after a return).
    verdict_delay[path]: cycles from the path's END to its verdict when it comes in time.
    A bench passed in is reset and reused. Returns (verdict kind, symbol pulses from the END to the
    verdict, bench).
    """
    if bench is None:
        bench = await open_bench(dut, seed)
    else:
        await bench.restart(TIMEOUT)
    rng = random.Random(seed)
    desc = make_desc(700, 0)
    size = desc.payload
    streams = [[], []]
    ends = []
    for path in range(2):
        if alone and path == 1:
            streams[1].append((4, sm.Token(sm.MISSING, desc)))
            ends.append(None)
            continue
        # copies that both supply draw their reliabilities apart, so each wins some bytes
        values = byte_values(rng, size, erased=not supplies[path])
        tokens, end = copy_tokens(desc, 10 + 5 * path, values)
        streams[path] += tokens
        ends.append(end)
    for path in range(2):
        if ends[path] is None:
            continue
        late = verdicts[path] is None
        kind = sm.CLEAN if late else verdicts[path]
        token = sm.Token(sm.SLIPPED, desc, erased=1) if kind == UNSHOWN else sm.Token(kind, desc)
        streams[path].append((ends[path] + (3000 if late else verdict_delay[path]), token))
    closing = make_desc(700, 1)
    start = max(time for stream in streams for time, _ in stream) + 200
    values = byte_values(rng, closing.payload)
    for path in range(2):
        tokens, end = copy_tokens(closing, start + path, values)
        streams[path] += tokens + [(end + 30, sm.Token(sm.CLEAN, closing))]
    placed = bench.load(streams)
    steady_symbols(bench, placed[0][0][0] - 10, bench.last_cycle + 200)
    await bench.run_until(bench.last_cycle + 400)
    assert not bench.errors, bench.errors
    bursts = output_bursts(bench)
    assert len(bursts) == 2, f"{len(bursts)} bursts out"
    kinds, cycles = bursts[0]
    assert kinds == [sm.START] + [sm.BYTE] * size + [sm.END, kinds[-1]], f"burst 0: {kinds}"
    kinds_closing, _ = bursts[1]
    assert kinds_closing[-1] == sm.CLEAN and len(kinds_closing) == closing.payload + 3, kinds_closing
    dut._log.info("events late/mismatch/overflow/absent %s", {k: len(v) for k, v in bench.event_cycles.items()})
    assert not bench.event_cycles["overflow"], "the verdict timer counted an overflow"
    assert not bench.event_cycles["late_byte"], "late bytes"
    assert len(bench.reports) == 2, f"{len(bench.reports)} selection reports"
    return kinds[-1], pulses_between(bench, cycles[-2], cycles[-1]), bench


@cocotb.test()
async def verdict_given_up_witness_clean(dut):
    """Both copies supply bytes and path 1's verdict does not come: after 104 symbols the burst leaves
    CLEAN on path 0's verdict, and path 1's verdict, when it comes, is dropped."""
    kind, pulses, bench = await run_pair(dut, SEED + 40, (True, True), (sm.CLEAN, None), (20, 20))
    assert bench.reports[0][1].copy == sm.COPY_MIXED, bench.reports[0][1]
    assert kind == sm.CLEAN, sm.KIND_NAMES[kind]
    assert VERDICT_SYMBOLS <= pulses <= VERDICT_SYMBOLS + 2, f"verdict {pulses} symbols after END"


@cocotb.test()
async def verdict_given_up_witness_without_bytes(dut):
    """Path 1 supplies every byte and its verdict does not come: path 0's CLEAN, whose copy supplied
    nothing, decides; with path 0 SLIPPED the burst leaves SLIPPED."""
    kind, pulses, bench = await run_pair(dut, SEED + 41, (False, True), (sm.CLEAN, None), (20, 20))
    assert kind == sm.CLEAN, sm.KIND_NAMES[kind]
    assert bench.reports[0][1].copy == sm.COPY_PATH1, bench.reports[0][1]
    kind, pulses, _ = await run_pair(dut, SEED + 42, (False, True), (sm.SLIPPED, None), (20, 20), bench=bench)
    assert kind == sm.SLIPPED, sm.KIND_NAMES[kind]


@cocotb.test()
async def verdict_waits_without_witness(dut):
    """Both copies supply bytes and neither verdict has come 104 symbols after END, as when both paths
    lose the unique word: the selector waits as one path would. Path 0's CLEAN 150 symbols after its
    END starts the limit again, so path 1's SLIPPED a few cycles later decides; when path 1's
    verdict does not come, it is given up 104 symbols after path 0's and the burst leaves CLEAN."""
    late = 150 * SYMBOL_PERIOD
    kind, pulses, bench = await run_pair(dut, SEED + 43, (True, True), (sm.CLEAN, sm.SLIPPED), (late, late))
    assert kind == sm.SLIPPED, sm.KIND_NAMES[kind]
    assert pulses > VERDICT_SYMBOLS + 30, f"verdict {pulses} symbols after END"
    kind, pulses, _ = await run_pair(dut, SEED + 48, (True, True), (sm.CLEAN, None), (late, late), bench=bench)
    assert kind == sm.CLEAN, sm.KIND_NAMES[kind]
    assert 150 + VERDICT_SYMBOLS - 2 <= pulses <= 150 + VERDICT_SYMBOLS + 4, f"verdict {pulses} symbols after END"


@cocotb.test()
async def verdict_alone_waits(dut):
    """Path 0 alone against path 1's MISSING, its CLEAN verdict 200 symbols after its END: with no
    other copy the selector waits for it and the burst leaves CLEAN."""
    late = 200 * SYMBOL_PERIOD
    kind, pulses, _ = await run_pair(dut, SEED + 47, (True, False), (sm.CLEAN, None), (late, 20), alone=True)
    assert kind == sm.CLEAN, sm.KIND_NAMES[kind]
    assert pulses > VERDICT_SYMBOLS + 80, f"verdict {pulses} symbols after END"


@cocotb.test()
async def verdict_timer_boundary(dut):
    """Path 1's SLIPPED verdict 96 symbols after its END is used; 112 symbols after it, it is given up
    and path 0's CLEAN decides."""
    near = 96 * SYMBOL_PERIOD
    kind, pulses, bench = await run_pair(dut, SEED + 44, (True, True), (sm.CLEAN, sm.SLIPPED), (20, near))
    assert kind == sm.SLIPPED, f"{sm.KIND_NAMES[kind]} after {pulses} symbols"
    far = 112 * SYMBOL_PERIOD
    kind, pulses, _ = await run_pair(dut, SEED + 45, (True, True), (sm.CLEAN, sm.SLIPPED), (20, far), bench=bench)
    assert kind == sm.CLEAN, f"{sm.KIND_NAMES[kind]} after {pulses} symbols"


@cocotb.test()
async def symbol_stand_in(dut):
    """Path 0's pulses pass one cycle later; once path 0 has been silent for 1,024 cycles path 1's
    pulses pass instead, and path 0's first pulse takes over again, with no pulse counted twice."""
    bench = await open_bench(dut, SEED + 46)
    base = bench.cycle + 4
    bench.symbols = {}
    expected = []
    path0 = [base + 8 * i for i in range(250)] + [base + 6000 + 8 * i for i in range(100)]
    path1 = [base + 3 + 8 * i for i in range(900)]
    for cycle in path0:
        bench.symbols[cycle] = bench.symbols.get(cycle, 0) | 1
    for cycle in path1:
        bench.symbols[cycle] = bench.symbols.get(cycle, 0) | 2
    last0 = None
    for cycle in range(base, base + 8000):
        bits = bench.symbols.get(cycle, 0)
        if bits & 1:
            expected.append(cycle + 1)
            last0 = cycle
        elif bits & 2 and (last0 is None or cycle - last0 > SILENCE_CYCLES) and cycle - base > SILENCE_CYCLES:
            expected.append(cycle + 1)
    bench.last_cycle = base + 8000
    await bench.run_until(base + 8010)
    observed = [cycle for cycle in bench.symbol_out if cycle > base]
    assert observed == expected, (f"{len(observed)} pulses, expected {len(expected)}; first difference at "
                                  f"{next((a, b) for a, b in zip(observed + [0], expected + [0]) if a != b)}")
    stood_in = sum(1 for cycle in observed if cycle - 1 not in set(path0))
    dut._log.info("%d pulses out, %d of them from path 1", len(observed), stood_in)
    # path 0 is silent between its pulses at 1,992 and 6,000, and path 1 stands in 1,024 cycles into that
    assert stood_in == len([c for c in path1 if path0[249] + SILENCE_CYCLES < c < path0[250]])


@cocotb.test()
async def verdict_combinations(dut):
    """The burst's verdict from its copies' verdicts, one case per run on a reset unit: a verified copy
    beats an unverified one, a slip of a copy that supplied bytes beats both, a copy without bytes does
    not vote, a lone copy keeps its own, and a given-up verdict leaves the one that is in. A slip that
    no UW showed (Q) loses to a verified copy and beats an unverified one."""
    C, U, S, Q = sm.CLEAN, sm.UNVERIFIED, sm.SLIPPED, UNSHOWN
    cases = [
        # supplies, verdicts, alone, expected
        ((True, True), (C, U), False, C),
        ((True, True), (U, C), False, C),
        ((True, True), (U, U), False, U),
        ((True, True), (U, S), False, S),
        ((True, True), (S, U), False, S),
        ((False, True), (S, U), False, U),
        ((True, False), (U, C), False, U),
        ((True, True), (U, None), False, U),
        ((True, True), (None, C), False, C),
        ((True, True), (U, S), True, U),
        ((True, True), (C, Q), False, C),
        ((True, True), (Q, U), False, S),
        ((True, True), (Q, Q), False, S),
        ((True, True), (Q, S), False, S),
        ((True, True), (Q, U), True, S),
        ((True, True), (Q, None), False, S),
        ((True, True), (None, Q), False, S),
    ]
    bench = None
    errors = []
    for index, (supplies, verdicts, alone, want) in enumerate(cases):
        got, _, bench = await run_pair(dut, SEED + 60 + index, supplies, verdicts, (40, 50), alone=alone,
                                       bench=bench)
        text = (f"case {index}: supplies {supplies}, verdicts "
                f"{[v if v in (None, UNSHOWN) else sm.KIND_NAMES[v] for v in verdicts]}, alone {alone}: "
                f"{sm.KIND_NAMES[got]}, expected {sm.KIND_NAMES[want]}")
        dut._log.info(text)
        if got != want:
            errors.append(text)
    assert not errors, errors
