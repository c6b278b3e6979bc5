import random

import cocotb

from model.bglmodel import selector as sm
from sel_bench import SelectorBench
from sel_stim import (Plan, Shape, add_fates, build_streams, copy_tokens, followed_by, missing_tokens, plan_frames,
                      random_desc, with_closing)

SEED = cocotb.RANDOM_SEED
DRAIN = 3000


def predict(streams, timeout):
    model = sm.SelectorModel(timeout)
    expected = model.run(streams)
    return model, expected


def usable(model, expected):
    return not (expected.ambiguous or expected.force_risk or any(model.left) or model.stray)


def draw(rng, make, timeout, attempts=40):
    """A stimulus whose every decision the model can call; make(rng) returns per-path streams."""
    reasons = []
    for _ in range(attempts):
        streams = make(rng)
        model, expected = predict(streams, timeout)
        if usable(model, expected):
            return streams, model, expected
        reasons.append((expected.ambiguous + expected.force_risk + [f"left {len(model.left[0])}, "
                                                                    f"{len(model.left[1])}"])[0])
    raise AssertionError(f"stimulus: no predictable draw in {attempts} attempts, e.g. {reasons[:3]}")


def summary(dut, expected):
    rules = {}
    for burst in expected.bursts:
        name = burst.rule.split(",")[0]
        rules[name] = rules.get(name, 0) + 1
    copies = [0, 0, 0, 0]
    for burst in expected.bursts:
        copies[burst.report.copy] += 1
    dut._log.info("model: %d bursts %s, copies none/0/1/mixed %s, late bytes %d, absent %d, mismatches %d",
                  len(expected.bursts), rules, copies, expected.late_bytes, expected.absent,
                  expected.header_mismatches)


async def run_streams(dut, streams, expected, timeout, seed, label="", bench=None):
    """Drive the streams and check them; a bench passed in is reset and reused."""
    if bench is None:
        bench = SelectorBench(dut, seed)
        await bench.start(timeout)
    else:
        await bench.restart(timeout)
    bench.load(streams)
    await bench.run_until(bench.last_cycle + DRAIN)
    # the specification fixes only the sum of the late bytes over the reports
    errors = bench.check(expected, tolerate_late_split=True)
    summary(dut, expected)
    for text in errors:
        dut._log.error("%s%s", label, text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    return bench


async def random_case(dut, seed, frames, shape_fn, rates, timeout_fn, payload=(3, 160), draws=3):
    """Several independent draws, each on a freshly reset unit."""
    bench = None
    for draw_number in range(draws):
        rng = random.Random(seed + 1000 * draw_number)
        timeout = timeout_fn(rng)

        def make(rng):
            plans = plan_frames(rng, frames, min_payload=payload[0], max_payload=payload[1])
            add_fates(rng, plans, rates)
            return with_closing(rng, plans, shape_fn(rng))

        streams, model, expected = draw(rng, make, timeout)
        label = f"draw {draw_number}, timeout {timeout}: "
        dut._log.info("%s%d and %d tokens", label, len(streams[0]), len(streams[1]))
        bench = await run_streams(dut, streams, expected, timeout, seed, label, bench)


# RANDOM
@cocotb.test()
async def random_matched(dut):
    """Skews well inside the timeout either way, random erasure runs, reliabilities and ties; every copy
    is matched and every byte is the better copy."""
    def shape(rng):
        spacing = rng.randint(2, 4)
        return Shape(spacing=spacing, skew=rng.randint(-40, 40) * spacing)
    await random_case(dut, SEED, 12, shape, {}, lambda rng: rng.randint(60, 176))


@cocotb.test()
async def random_events(dut):
    """Missing, dropped, aborted and slipped copies on either path, and header disagreements, with skews
    inside the timeout."""
    def shape(rng):
        spacing = rng.randint(2, 4)
        return Shape(spacing=spacing, skew=rng.randint(-20, 20) * spacing)
    rates = dict(missing=0.08, drop=0.08, abort=0.08, slip=0.1, mismatch=0.05)
    await random_case(dut, SEED + 1, 14, shape, rates, lambda rng: rng.randint(80, 176))


@cocotb.test()
async def random_unverified(dut):
    """Unverified verdicts, and slips shown or not shown at a UW, on either path with missing, dropped and
    aborted copies: a shown slip of a copy that supplied bytes wins, then a verified copy, then an
    unshown slip, and the burst is unverified only when every voting copy is."""
    def shape(rng):
        spacing = rng.randint(2, 4)
        return Shape(spacing=spacing, skew=rng.randint(-20, 20) * spacing)
    rates = dict(unverified=0.3, slip=0.1, unchecked=0.15, missing=0.06, drop=0.06, abort=0.06)
    await random_case(dut, SEED + 7, 14, shape, rates, lambda rng: rng.randint(80, 176))


@cocotb.test()
async def random_skew_limit(dut):
    """Skews of 100 to 150 bytes, up to the buffer's limit, with long bursts and the timeout at its
    effective maximum (a value above 176 acts as 176)."""
    def shape(rng):
        spacing = rng.randint(2, 3)
        lag = rng.randint(100, 150) * spacing
        return Shape(spacing=spacing, skew=lag if rng.random() < 0.5 else -lag)
    rates = dict(slip=0.1, abort=0.03)
    await random_case(dut, SEED + 2, 6, shape, rates, lambda rng: rng.choice([176, 300, 511]),
                      payload=(300, 900))


@cocotb.test()
async def random_absent_late(dut):
    """Skews well beyond a short timeout: the lagging path is absent for each burst, and its copies
    arrive late, are dropped and are counted byte by byte."""
    def shape(rng):
        spacing = rng.randint(2, 4)
        lag = rng.randint(40, 90) * spacing
        return Shape(spacing=spacing, skew=lag if rng.random() < 0.5 else -lag)
    rates = dict(missing=0.05, drop=0.05, abort=0.05, slip=0.1)
    await random_case(dut, SEED + 3, 10, shape, rates, lambda rng: rng.randint(4, 24), payload=(40, 200))


@cocotb.test()
async def random_heavy_loss(dut):
    """Half the copies missing, dropped or aborted on each path, so bursts leave alone, as missing on
    both, and through the earlier-key rule."""
    def shape(rng):
        spacing = rng.randint(2, 4)
        return Shape(spacing=spacing, skew=rng.randint(-10, 10) * spacing)
    rates = dict(missing=0.15, drop=0.2, abort=0.15)
    await random_case(dut, SEED + 4, 14, shape, rates, lambda rng: rng.randint(100, 176))


# DIRECTED
def frame_plans(rng, frame_count, code, fates=None, other=None):
    plans = [Plan(random_desc(rng, frame_count, b, code)) for b in range(code[3])]
    for b, (fate0, fate1) in (fates or {}).items():
        plans[b].fates = [fate0, fate1]
    for b in other or ():
        desc = plans[b].desc
        plans[b].other_desc = sm.Desc(desc.frame_count, desc.b, desc.n, desc.p + 1, desc.m, desc.d, desc.modulation)
    return plans


@cocotb.test()
async def header_mismatch(dut):
    """Copies with one key and different headers (p, then modulation) leave as missing with path 0's
    header, both copies flushed, not counted as late."""
    rng = random.Random(SEED + 5)
    plans = frame_plans(rng, 7, (40, 8, 1, 4), other=[1, 3])
    desc = plans[2].desc
    plans[2].other_desc = sm.Desc(desc.frame_count, desc.b, desc.n, desc.p, desc.m, desc.d, (desc.modulation + 1) % 3)
    streams = with_closing(rng, plans, Shape(spacing=3, skew=30))
    model, expected = predict(streams, 128)
    assert usable(model, expected), expected.ambiguous + expected.force_risk
    assert expected.header_mismatches == 3
    await run_streams(dut, streams, expected, 128, SEED + 5)


@cocotb.test()
async def missing_and_aborts(dut):
    """Each row of the abort table and each missing combination, on either path."""
    rng = random.Random(SEED + 6)
    code = (30, 6, 1, 8)
    fates = {0: ("abort", "normal"), 1: ("normal", "abort"), 2: ("abort", "abort"), 3: ("abort", "missing"),
             4: ("missing", "abort"), 5: ("missing", "missing"), 6: ("missing", "normal"), 7: ("normal", "missing")}
    plans = frame_plans(rng, 4094, code, fates)
    for plan in plans:
        for path in range(2):
            if plan.fates[path] == "abort":
                plan.abort_at[path] = rng.randrange(plan.desc.payload)
    plans[2].abort_at = [5, 0]  # both aborted, one before its first byte
    plans += frame_plans(rng, 4095, code, {0: ("slip", "normal"), 1: ("normal", "slip"), 2: ("slip", "slip")})
    plans += frame_plans(rng, 0, (20, 4, 1, 2))  # frame counter wraps
    streams = with_closing(rng, plans, Shape(spacing=2, skew=-20))
    model, expected = predict(streams, 100)
    assert usable(model, expected), expected.ambiguous + expected.force_risk
    await run_streams(dut, streams, expected, 100, SEED + 6)


@cocotb.test()
async def slip_of_copy_without_bytes(dut):
    """A slipped copy that lost every byte choice does not vote; one that supplied a byte does."""
    rng = random.Random(SEED + 7)
    code = (12, 4, 1, 4)
    plans = frame_plans(rng, 100, code, {0: ("normal", "slip"), 1: ("slip", "normal")})
    streams = build_streams(rng, plans, Shape(spacing=3, skew=6))
    # path 1 erased in burst 0 and path 0 erased in burst 1: the slipped copy supplies nothing
    for path, b in ((1, 0), (0, 1)):
        key = plans[b].desc.key
        inside = False
        stream = streams[path]
        for i, (time, token) in enumerate(stream):
            if token.kind == sm.START:
                inside = token.desc.key == key
            elif token.kind == sm.BYTE and inside:
                stream[i] = (time, sm.Token(sm.BYTE, data=token.data, erased=1, reliability=255))
    # the other path's copies of those bursts are unerased
    for path, b in ((0, 0), (1, 1)):
        key = plans[b].desc.key
        inside = False
        stream = streams[path]
        for i, (time, token) in enumerate(stream):
            if token.kind == sm.START:
                inside = token.desc.key == key
            elif token.kind == sm.BYTE and inside:
                stream[i] = (time, sm.Token(sm.BYTE, data=token.data, erased=0, reliability=token.reliability))
    end = max(s[-1][0] for s in streams) + 600
    tail = with_closing(rng, frame_plans(rng, 101, (20, 4, 1, 1)), Shape(spacing=3))
    streams = [s + [(t + end, tok) for t, tok in extra] for s, extra in zip(streams, tail)]
    model, expected = predict(streams, 100)
    assert usable(model, expected), expected.ambiguous + expected.force_risk
    verdicts = [burst.tokens[-1].kind for burst in expected.bursts[:2]]
    assert verdicts == [sm.CLEAN, sm.CLEAN], f"stimulus: verdicts {verdicts}"
    await run_streams(dut, streams, expected, 100, SEED + 7)


@cocotb.test()
async def abort_after_slip(dut):
    """A copy that supplied bytes and then aborted has no verdict and does not vote, also when its
    path's burst before it was SLIPPED: the burst takes the other copy's CLEAN."""
    rng = random.Random(SEED + 28)
    plans = frame_plans(rng, 2200, (20, 4, 1, 2), {0: ("slip", "normal"), 1: ("abort", "normal")})
    plans[1].abort_at = [12, 0]
    streams = build_streams(rng, plans, Shape(spacing=3, skew=6))

    # path 0 wins the bytes before its abort
    key = plans[1].desc.key
    for path, erased in ((0, 0), (1, 1)):
        inside = False
        stream = streams[path]
        for i, (time, token) in enumerate(stream):
            if token.kind == sm.START:
                inside = token.desc.key == key
            elif token.kind == sm.BYTE and inside:
                stream[i] = (time, sm.Token(sm.BYTE, data=token.data, erased=erased, reliability=token.reliability))

    end = max(s[-1][0] for s in streams) + 600
    tail = with_closing(rng, frame_plans(rng, 2201, (20, 4, 1, 1)), Shape(spacing=3))
    streams = [s + [(t + end, tok) for t, tok in extra] for s, extra in zip(streams, tail)]
    model, expected = predict(streams, 100)
    assert usable(model, expected), expected.ambiguous + expected.force_risk
    aborted = expected.bursts[1]
    assert aborted.report.path0_bytes > 0, f"stimulus: path 0 supplied nothing, {aborted.describe()}"
    assert aborted.tokens[-1].kind == sm.CLEAN, f"stimulus: {aborted.describe()}"
    await run_streams(dut, streams, expected, 100, SEED + 28)


@cocotb.test()
async def late_keys(dut):
    """Path 1 sends a frame again that has already left (1 to 15 frames behind, and the same frame with a
    lower burst index); its copies are late and dropped."""
    rng = random.Random(SEED + 8)
    code = (24, 4, 1, 2)
    first = frame_plans(rng, 50, code) + frame_plans(rng, 51, code) + frame_plans(rng, 52, code)
    streams = build_streams(rng, first, Shape(spacing=2, skew=0))
    end = max(s[-1][0] for s in streams) + 400
    # path 1 repeats frames 51 and 40 and b = 0 of 52, path 0 is silent meanwhile
    again = frame_plans(rng, 51, code) + frame_plans(rng, 40, code) + frame_plans(rng, 52, code)[:1]
    for plan in again:
        plan.fates = ["drop", "normal"]
    repeat = build_streams(rng, again, Shape(spacing=2))
    streams[1] += [(t + end, tok) for t, tok in repeat[1]]
    end = max(s[-1][0] for s in streams) + 600
    tail = with_closing(rng, frame_plans(rng, 53, code), Shape(spacing=2))
    streams = [s + [(t + end, tok) for t, tok in extra] for s, extra in zip(streams, tail)]
    model, expected = predict(streams, 60)
    assert usable(model, expected), expected.ambiguous + expected.force_risk
    assert expected.late_bytes == 5 * 24, f"stimulus: model late bytes {expected.late_bytes}"
    await run_streams(dut, streams, expected, 60, SEED + 8)


@cocotb.test()
async def key_order(dut):
    """Path 1 skips a burst (no token at all) and path 0 another: the earlier key leaves alone with the
    other path absent, and the next key is matched."""
    rng = random.Random(SEED + 9)
    plans = frame_plans(rng, 300, (30, 6, 1, 6), {1: ("normal", "drop"), 3: ("drop", "normal"),
                                                   4: ("drop", "drop")})
    streams = with_closing(rng, plans, Shape(spacing=3, skew=12))
    model, expected = predict(streams, 150)
    assert usable(model, expected), expected.ambiguous + expected.force_risk
    assert expected.absent == 2, f"stimulus: model absent {expected.absent}"
    await run_streams(dut, streams, expected, 150, SEED + 9)


async def boundary_runs(dut, cases, seed):
    """cases: (register timeout, path 0's byte at which path 1 starts, expected rule of that burst)."""
    bench = None
    for number, (timeout, position, want) in enumerate(cases):
        rng = random.Random(seed + number)
        spacing = 3
        # a late copy waits in its buffer until the other burst has left, so the burst is kept short
        plans = frame_plans(rng, 600 + 2 * number, (min(position, 160) + 40, 8, 1, 1))
        probe = build_streams(random.Random(1), plans, Shape(spacing=spacing))
        byte_time = [t for t, tok in probe[0] if tok.kind == sm.BYTE][position - 1]
        streams = build_streams(random.Random(1), plans, Shape(spacing=spacing, skew=byte_time))
        end = max(s[-1][0] for s in streams) + 600
        tail = with_closing(rng, frame_plans(rng, 601 + 2 * number, (20, 4, 1, 1)), Shape(spacing=spacing))
        streams = [s + [(t + end, tok) for t, tok in extra] for s, extra in zip(streams, tail)]
        model, expected = predict(streams, timeout)
        assert expected.bursts[0].rule.startswith(want), expected.bursts[0].describe()
        if want == "alone":
            assert usable(model, expected), expected.ambiguous + expected.force_risk
        label = f"timeout {timeout}, path 1 starts with path 0's byte {position}: "
        dut._log.info("%sexpected %s", label, want)
        bench = await run_streams(dut, streams, expected, timeout, seed + number, label, bench)


@cocotb.test()
async def timeout_boundary(dut):
    """For several timeouts, path 1 starts exactly at path 0's timeout-th byte (matched, the specification's
    guarantee), then 24 bytes past it (absent, and its copy late)."""
    cases = []
    for timeout in (1, 17, 64, 160):
        cases += [(timeout, timeout, "matched"), (timeout, timeout + 24, "alone")]
    await boundary_runs(dut, cases, SEED + 10)


@cocotb.test()
async def timeout_clamp(dut):
    """Register values above 160 act as 160: a copy starting at path 0's 160th byte is matched, one
    starting at its 176th byte is absent, for the values 176 and 511."""
    cases = []
    for timeout in (176, 511):
        cases += [(timeout, 160, "matched"), (timeout, 176, "alone")]
    await boundary_runs(dut, cases, SEED + 14)


@cocotb.test()
async def timeout_zero(dut):
    """A timeout of 0 never waits: a copy whose partner is not at its FIFO head leaves alone."""
    rng = random.Random(SEED + 15)
    plans = frame_plans(rng, 900, (40, 8, 1, 3))
    streams = with_closing(rng, plans, Shape(spacing=3, skew=90))
    model, expected = predict(streams, 0)
    assert usable(model, expected), expected.ambiguous + expected.force_risk
    assert expected.absent >= 3, f"stimulus: model absent {expected.absent}"
    await run_streams(dut, streams, expected, 0, SEED + 15)


# FORCE RULE AND OVERFLOW
def stall_path(streams, path, key, index, cycles):
    """Hold back one path's tokens from byte index of the burst with key on by cycles."""
    stream = streams[path]
    inside = False
    count = 0
    for i, (time, token) in enumerate(stream):
        if token.kind == sm.START:
            inside = token.desc.key == key
            count = 0
        elif token.kind == sm.BYTE and inside:
            if count == index:
                streams[path] = stream[:i] + [(t + cycles, tok) for t, tok in stream[i:]]
                return
            count += 1
    raise AssertionError("stimulus: byte to stall not found")


def as_aborted(stream, key, index):
    """The copy of key as the selector keeps it once cut at byte index: index bytes, then an abort."""
    out = []
    state = None  # None outside the copy, "keep" before the cut, "cut" after it
    count = 0
    for time, token in stream:
        if token.kind in (sm.START, sm.MISSING):
            state = "keep" if token.kind == sm.START and token.desc.key == key else None
            count = 0
            out.append((time, token))
            if state == "keep" and index == 0:
                out.append((time + 1, sm.Token(sm.ABORT, token.desc)))
                state = "cut"
            continue
        if state is None:
            out.append((time, token))
        elif state == "keep" and token.kind == sm.BYTE:
            out.append((time, token))
            count += 1
            if count == index:
                desc = next(t.desc for _, t in reversed(out) if t.kind == sm.START)
                out.append((time + 1, sm.Token(sm.ABORT, desc)))
                state = "cut"
        elif token.kind in sm.VERDICTS or token.kind == sm.ABORT:
            state = None
    return out


@cocotb.test()
async def forced_cut(dut):
    """Path 1 stops sending in mid-burst while path 0 goes on: when path 0's buffer reaches 176 bytes,
    path 1's copy is cut at the byte the selector waits for, the burst ends from path 0 alone with path
    0's verdict, path 1's later bytes of it are late, and overflow counts once."""
    rng = random.Random(SEED + 16)
    spacing = 2
    plans = frame_plans(rng, 1200, (250, 16, 2, 1), {0: ("normal", "slip")})
    streams = build_streams(rng, plans, Shape(spacing=spacing, skew=10))
    key = plans[0].desc.key
    cut = 120
    stall_path(streams, 1, key, cut, 700 * spacing)
    end = max(s[-1][0] for s in streams) + 800
    tail = with_closing(rng, frame_plans(rng, 1201, (40, 8, 1, 2)), Shape(spacing=spacing))
    streams = [s + [(t + end, tok) for t, tok in extra] for s, extra in zip(streams, tail)]
    # the model sees the copy the selector keeps; the cut adds the late bytes and one overflow
    kept = [streams[0], as_aborted(streams[1], key, cut)]
    model, expected = predict(kept, 150)
    assert not expected.ambiguous, expected.ambiguous
    expected.late_bytes += plans[0].desc.payload - cut
    expected.overflows += 1
    first = expected.bursts[0]
    assert first.tokens[-1].kind == sm.CLEAN and first.tokens[-2].kind == sm.END, first.describe()
    await run_streams(dut, streams, expected, 150, SEED + 16)


@cocotb.test()
async def missing_releases_head(dut):
    """Path 0 flywheels 20 missing tokens while path 1 is silent: each waits for no bytes but leaves when
    path 0's next MISSING shows, with path 1 absent; nothing is forced."""
    rng = random.Random(SEED + 17)
    count = 20
    plans = []
    for frame in range(count // 4):
        plans += frame_plans(rng, 1500 + frame, (30, 6, 1, 4))
    for plan in plans:
        plan.fates = ["missing", "drop"]
    streams = build_streams(rng, plans, Shape(spacing=3, header_gap=(40, 60)))
    end = max(s[-1][0] for s in streams if s) + 200
    tail = with_closing(rng, frame_plans(rng, 1500 + count // 4, (40, 8, 1, 2)), Shape(spacing=3, skew=-50))
    streams = [s + [(t + end, tok) for t, tok in extra] for s, extra in zip(streams, tail)]
    model, expected = predict(streams, 100)
    assert usable(model, expected), expected.ambiguous + expected.force_risk
    assert expected.absent == count, f"stimulus: model absent {expected.absent}"
    await run_streams(dut, streams, expected, 100, SEED + 17)


@cocotb.test()
async def control_force(dut):
    """Path 0 sends 16 bursts of three bytes while path 1 is silent and the timeout asks for 100 bytes:
    from the twelfth held control token on, each burst that completes forces the oldest out with path 1
    absent and counts an overflow (13 of them); the last three leave by the earlier-key rule."""
    rng = random.Random(SEED + 19)
    count = 16
    plans = [Plan(sm.Desc(2000 + i, 0, 3, 2, 1, 1, rng.randrange(3))) for i in range(count)]
    for plan in plans:
        plan.fates = ["normal", "drop"]
    streams = build_streams(rng, plans, Shape(spacing=4, verdict_gap=(20, 30), header_gap=(30, 40)))
    end = max(s[-1][0] for s in streams if s) + 200
    # path 1's next start comes first, so the held bursts leave by the earlier-key rule
    tail = with_closing(rng, frame_plans(rng, 2000 + count, (40, 8, 1, 2)), Shape(spacing=3, skew=-50))
    streams = [s + [(t + end, tok) for t, tok in extra] for s, extra in zip(streams, tail)]
    model, expected = predict(streams, 100)
    assert not any(model.left), "stimulus: tokens left in the model"
    assert expected.absent == count, f"stimulus: model absent {expected.absent}"
    expected.overflows += count - (sm.FORCE_CONTROL // 3 - 1)
    await run_streams(dut, streams, expected, 100, SEED + 19)


# INPUT DROPS AND CUTS
# The selector has no ready towards a path or from the deinterleaver. A path's buffer fills when the
# selector sends the other path's copy at that path's full pace, because nothing then waits and the
# force rule never acts.
def admitted_case(streams, timeout):
    """The model's prediction with the input rules applied; every drop must be called without doubt."""
    model = sm.SelectorModel(timeout)
    expected = sm.run_admitted(model, streams)
    assert not expected.ambiguous, expected.ambiguous
    assert not any(model.left), "stimulus: tokens left in the model"
    assert not model.stray, f"stimulus: tokens outside the grammar {model.stray[:3]}"
    return model, expected


def later_traffic(rng, first_frame):
    """Two random frames matched on both paths, then the closing frame."""
    plans = plan_frames(rng, 2, first_frame=first_frame)
    return with_closing(rng, plans, Shape(spacing=3, skew=rng.randint(-10, 10) * 3))


def lone_burst(rng, frame_count):
    """A 400-byte burst that path 1 sends at one byte a cycle and aborts after 300 bytes while path 0
    reports it missing: the selector sends it from path 1 alone for 300 cycles."""
    desc = random_desc(rng, frame_count, 0, (200, 16, 2, 1))
    return desc, missing_tokens([desc], 0, 1), copy_tokens(rng, desc, 0, count=300, close=sm.ABORT)


def drops(model):
    return [[text for _, text in admission.overflows] for admission in model.admitted]


@cocotb.test()
async def byte_fifo_cut(dut):
    """Path 0 sends a 400-byte burst at one byte a cycle while the selector is busy with path 1's
    burst: its 193rd byte finds the byte FIFO full and cuts the burst, which leaves from path 0 alone
    as START, 192 bytes and ABORT (its END written as ABORT, its SLIPPED verdict dropped), with one
    overflow pulse for the 208 bytes lost. The bursts after it are selected as usual."""
    rng = random.Random(SEED + 20)
    timeout = 100
    _, path0, path1 = lone_burst(rng, 1300)
    cut = random_desc(rng, 1301, 0, (200, 16, 2, 1))
    path0 += copy_tokens(rng, cut, 1, verdict=sm.SLIPPED)
    streams = followed_by([path0, path1], later_traffic(rng, 1302), 300)
    model, expected = admitted_case(streams, timeout)
    assert drops(model) == [["byte with the byte FIFO full, burst cut"], []], drops(model)
    assert expected.overflows == 1
    burst = expected.bursts[1]
    kinds = [token.kind for token in burst.tokens]
    assert burst.report.desc == cut and kinds == [sm.START] + [sm.BYTE] * sm.BYTE_DEPTH + [sm.ABORT], \
        burst.describe()
    await run_streams(dut, streams, expected, timeout, SEED + 20)


@cocotb.test()
async def byte_fifo_cut_matched(dut):
    """A copy cut at the input still takes part in a matched burst. Path 0's copy of a 400-byte burst is
    cut at its 193rd byte as in byte_fifo_cut, and path 1 sends the same burst after its lone burst.
    Path 0 also sent a MISSING for a frame that has already left, which the selector drops as late
    in the cycle after the lone burst, so path 1's copy is at its FIFO head when the burst is
    decided. The burst is matched: 192 bytes chosen between the copies, the rest from path 1, then
    END and path 1's verdict, since the cut copy ended with ABORT and does not vote. Path 0 then stays
    silent while path 1 sends a 250-byte burst alone. Were the cut copy's END kept, the selector
    would wait for its verdict until path 1's buffer forced it, and overflow would count twice."""
    rng = random.Random(SEED + 26)
    timeout = 100
    _, path0, path1 = lone_burst(rng, 1900)
    code = (200, 16, 2, 1)
    cut = random_desc(rng, 1901, 0, code)
    path0 += missing_tokens([random_desc(rng, 1899, 0, code)], 1, 1)
    path0 += copy_tokens(rng, cut, 2, verdict=sm.SLIPPED)
    path1 += copy_tokens(rng, cut, 302)
    alone = random_desc(rng, 1902, 0, (250, 16, 1, 1))
    path1 += copy_tokens(rng, alone, path1[-1][0] + 1)
    streams = followed_by([path0, path1], later_traffic(rng, 1903), 300)
    model, expected = admitted_case(streams, timeout)
    assert drops(model) == [["byte with the byte FIFO full, burst cut"], []], drops(model)
    assert expected.overflows == 1
    burst = next(burst for burst in expected.bursts if burst.report.desc == cut)
    kinds = [token.kind for token in burst.tokens]
    assert burst.rule == "matched" and kinds == [sm.START] + [sm.BYTE] * 400 + [sm.END, sm.CLEAN], burst.describe()
    assert burst.report.path0_bytes + burst.report.path1_bytes == 400 and burst.report.path0_bytes <= 192
    await run_streams(dut, streams, expected, timeout, SEED + 26)


@cocotb.test()
async def cut_burst_verdict_dropped(dut):
    """The verdict of a cut burst takes no control entry. While the selector is busy with path 1's
    burst, path 0 sends a 200-byte burst at one byte a cycle, cut at its 193rd byte, then its END and
    verdict and 15 MISSING tokens. The START and ABORT of the cut burst and 14 MISSING tokens fill the
    16 control entries, so only the last MISSING is dropped (two overflow pulses with the cut). Had
    the verdict been written, the last two would have been dropped."""
    rng = random.Random(SEED + 27)
    timeout = 100
    _, path0, path1 = lone_burst(rng, 2100)
    cut = random_desc(rng, 2101, 0, (200, 16, 1, 1))
    path0 += copy_tokens(rng, cut, 1)
    frame = [random_desc(rng, 2102, b, (3, 2, 1, 15)) for b in range(15)]
    path0 += missing_tokens(frame, 210, 1)
    streams = followed_by([path0, path1], later_traffic(rng, 2103), 300)
    model, expected = admitted_case(streams, timeout)
    assert drops(model) == [["byte with the byte FIFO full, burst cut",
                             f"MISSING {frame[14]} with the control FIFO full, dropped"], []], drops(model)
    assert expected.overflows == 2
    left = [burst.report.desc for burst in expected.bursts]
    assert frame[13] in left and frame[14] not in left, [str(desc) for desc in left]
    await run_streams(dut, streams, expected, timeout, SEED + 27)


@cocotb.test()
async def control_fifo_start_drop(dut):
    """While the selector is busy with path 1's burst, path 0 sends 14 MISSING tokens and then a
    START: with 14 of 16 control entries held the START finds fewer than three free and its whole
    burst is dropped (bytes, END and verdict) with one overflow pulse. The two MISSING tokens that
    follow are both taken, since nothing of the dropped burst was written. Path 1's copy of the
    dropped burst then leaves alone with path 0 absent, and the bursts after it are selected as
    usual."""
    rng = random.Random(SEED + 21)
    timeout = 100
    _, path0, path1 = lone_burst(rng, 1400)
    code = (3, 2, 1, 16)
    frame = [random_desc(rng, 1401, b, code) for b in range(16)]
    path0 += missing_tokens(frame[:14], 4, 4)
    path0 += copy_tokens(rng, frame[14], 60, spacing=2)
    after = random_desc(rng, 1402, 0, (3, 2, 1, 1))
    path0 += missing_tokens(frame[15:] + [after], 80, 4)
    path1 += copy_tokens(rng, frame[14], 302, spacing=2)
    streams = followed_by([path0, path1], later_traffic(rng, 1403), 300)
    model, expected = admitted_case(streams, timeout)
    assert drops(model) == [[f"START {frame[14]} without three free control entries, burst dropped"], []], \
        drops(model)
    assert expected.overflows == 1
    rules = {burst.report.desc: burst.rule for burst in expected.bursts}
    assert rules[frame[14]].startswith("earlier key on path 1"), rules[frame[14]]
    for desc in (frame[15], after):
        assert rules[desc].startswith("earlier key on path 0") or rules[desc].startswith("alone on path 0"), \
            rules[desc]
    await run_streams(dut, streams, expected, timeout, SEED + 21)


@cocotb.test()
async def control_fifo_missing_drop(dut):
    """While the selector is busy with path 1's burst, path 0 sends 13 MISSING tokens and a short
    burst, which is taken because 13 entries leave exactly three free, and fills the control FIFO
    with its END and verdict. The two MISSING tokens after it find the FIFO full and are dropped,
    one overflow pulse each, so those two bursts never leave the selector. The held burst leaves
    from path 0 alone whole, and the bursts after it are selected as usual."""
    rng = random.Random(SEED + 22)
    timeout = 100
    _, path0, path1 = lone_burst(rng, 1500)
    code = (3, 2, 1, 16)
    frame = [random_desc(rng, 1501, b, code) for b in range(16)]
    path0 += missing_tokens(frame[:13], 4, 4)
    path0 += copy_tokens(rng, frame[13], 56, spacing=2, verdict=sm.SLIPPED)
    path0 += missing_tokens(frame[14:], 70, 4)
    streams = followed_by([path0, path1], later_traffic(rng, 1502), 300)
    model, expected = admitted_case(streams, timeout)
    assert drops(model) == [[f"MISSING {desc} with the control FIFO full, dropped" for desc in frame[14:]], []], \
        drops(model)
    assert expected.overflows == 2
    left = [burst.report.desc for burst in expected.bursts]
    assert frame[13] in left and frame[14] not in left and frame[15] not in left, [str(desc) for desc in left]
    held = next(burst for burst in expected.bursts if burst.report.desc == frame[13])
    assert [token.kind for token in held.tokens] == [sm.START] + [sm.BYTE] * 3 + [sm.END, sm.SLIPPED], \
        held.describe()
    await run_streams(dut, streams, expected, timeout, SEED + 22)


@cocotb.test()
async def both_paths_cut(dut):
    """Both paths send a 480-byte burst at one byte a cycle with headers that disagree: both copies
    are flushed, and the single flush port drains each path at one byte in two cycles, so both byte
    FIFOs fill and each burst is cut once (two overflow pulses, no late bytes). The burst leaves as
    MISSING and the bursts after the flushes are selected as usual. Where exactly each copy is cut
    cannot be seen at the ports, because the flushed bytes never leave."""
    rng = random.Random(SEED + 23)
    timeout = 100
    desc = random_desc(rng, 1600, 0, (240, 16, 2, 1))
    other = sm.Desc(desc.frame_count, desc.b, desc.n, desc.p, desc.m, desc.d, (desc.modulation + 1) % 3)
    streams = [copy_tokens(rng, desc, 0), copy_tokens(rng, other, 0)]
    # the flushes take about 870 cycles, so the next heads come after them
    streams = followed_by(streams, later_traffic(rng, 1601), 700)
    model = sm.SelectorModel(timeout)
    expected = sm.run_admitted(model, streams)
    doubt = [text for text in expected.ambiguous if not (f"of {desc}" in text or f"of {other}" in text)]
    assert not doubt, doubt
    assert not any(model.left) and not model.stray, "stimulus: tokens left in the model or outside the grammar"
    cuts = [[time for time, _ in admission.overflows] for admission in model.admitted]
    assert all(len(path_cuts) == 1 and path_cuts[0] < 470 for path_cuts in cuts), f"stimulus: cuts at {cuts}"
    assert expected.overflows == 2 and expected.header_mismatches == 1 and expected.late_bytes == 0
    await run_streams(dut, streams, expected, timeout, SEED + 23)


# VERDICTS AT THE FORCE LEVEL
def verdict_at_force_level(rng, frame_count, verdict_time):
    """Path 1 sends a 150-byte burst at one byte a cycle with its SLIPPED verdict at verdict_time, and
    path 0 reports it missing only at cycle 155, then sends 12 MISSING tokens, one a cycle. The
    selector sends the burst from path 1's buffer from cycle 158 to 307 while path 0 holds 12 control
    entries, the force level."""
    desc = random_desc(rng, frame_count, 0, (150, 8, 1, 1))
    path1 = copy_tokens(rng, desc, 0, verdict=sm.SLIPPED, verdict_gap=verdict_time - 151)
    frame = [random_desc(rng, frame_count + 1, b, (3, 2, 1, 12)) for b in range(12)]
    path0 = missing_tokens([desc], 155, 1) + missing_tokens(frame, 156, 1)
    return desc, [path0, path1]


@cocotb.test()
async def verdict_late_at_force_level(dut):
    """A verdict not yet received when path 0 is at the force level is given up: with no other copy's
    verdict in, the burst from path 1 leaves SLIPPED, overflow counts the forced step once, and the late
    verdict is flushed."""
    rng = random.Random(SEED + 24)
    timeout = 160
    desc, streams = verdict_at_force_level(rng, 1700, 400)
    streams = followed_by(streams, later_traffic(rng, 1702), 300)
    # the model sees the copy as the selector keeps it, a given-up verdict with none other in is SLIPPED
    unused = [(152, sm.Token(sm.SLIPPED, desc)) if token.kind == sm.SLIPPED and token.desc == desc else (time, token)
              for time, token in streams[1]]
    kept = [streams[0], unused]
    _, expected = admitted_case(kept, timeout)
    assert expected.overflows == 0, expected.overflows
    assert expected.bursts[0].report.desc == desc and expected.bursts[0].tokens[-1].kind == sm.SLIPPED
    expected.overflows += 1
    await run_streams(dut, streams, expected, timeout, SEED + 24)


@cocotb.test()
async def verdict_received_at_force_level(dut):
    """A verdict that has been received is used at the force level too: path 1's SLIPPED verdict
    arrives at cycle 152, about 160 cycles before the selector needs it, so the burst leaves SLIPPED
    and nothing is forced, although path 0 holds 12 control entries meanwhile."""
    rng = random.Random(SEED + 25)
    timeout = 160
    desc, streams = verdict_at_force_level(rng, 1800, 152)
    streams = followed_by(streams, later_traffic(rng, 1802), 300)
    _, expected = admitted_case(streams, timeout)
    assert expected.overflows == 0, expected.overflows
    burst = expected.bursts[0]
    assert burst.report.desc == desc and burst.rule.startswith("path 1 against a missing copy"), burst.describe()
    assert burst.tokens[-1].kind == sm.SLIPPED, burst.describe()
    await run_streams(dut, streams, expected, timeout, SEED + 25)


# RESET
@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-burst on both paths with bytes in both buffers: nothing leaves in reset, what left
    before it is a prefix of the model's stream, and a stream that starts in the first cycle after
    reset is selected as from a fresh unit."""
    rng = random.Random(SEED + 18)
    timeout = 120

    def make(rng):
        plans = plan_frames(rng, 8)
        add_fates(rng, plans, dict(missing=0.05, abort=0.05, slip=0.1))
        return with_closing(rng, plans, Shape(spacing=3, skew=rng.randint(-30, 30) * 3))

    before, _, expected_before = draw(rng, make, timeout)
    after, _, expected_after = draw(rng, make, timeout)
    bench = SelectorBench(dut, SEED + 18)
    await bench.start(timeout)
    bench.load(before)
    cut = bench.cycle + 2 + before[0][len(before[0]) // 2][0]
    await bench.run_until(cut)
    errors = []
    observed = [token for _, token in bench.outputs]
    wanted = expected_before.tokens()
    for index, token in enumerate(observed):
        if index >= len(wanted) or not token.same(wanted[index]):
            errors.append(f"before reset, token {index}: {token}, model {wanted[index] if index < len(wanted) else None}")
            break
    if not observed:
        errors.append("stimulus: nothing left the unit before the reset")
    dut._log.info("reset at cycle %d after %d output tokens", bench.cycle, len(observed))
    await bench.restart(timeout)
    bench.load(after, offset=1)
    await bench.run_until(bench.last_cycle + DRAIN)
    errors += bench.check(expected_after, tolerate_late_split=True)
    summary(dut, expected_after)
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def verdict_given_up_after_copy(dut):
    """Path 1's copy has left whole, and its verdict is still about 250 cycles away, when path 0 reaches the
    force level: the burst leaves SLIPPED, overflow counts one forced step, and the late verdict
    changes nothing in the bursts after it."""
    rng = random.Random(SEED + 26)
    timeout = 160
    desc = random_desc(rng, 1900, 0, (150, 8, 1, 1))
    path1 = copy_tokens(rng, desc, 0, verdict=sm.SLIPPED, verdict_gap=600 - 151)
    frame = [random_desc(rng, 1901, b, (3, 2, 1, 12)) for b in range(12)]
    path0 = missing_tokens([desc], 155, 1) + missing_tokens(frame, 330, 1)
    streams = followed_by([path0, path1], later_traffic(rng, 1902), 300)
    # the model sees the given-up verdict as received at once, with none other in it is SLIPPED
    kept = [streams[0], [(152, token) if token.kind == sm.SLIPPED and token.desc == desc else (time, token)
                         for time, token in streams[1]]]
    _, expected = admitted_case(kept, timeout)
    assert expected.overflows == 0, expected.overflows
    assert expected.bursts[0].report.desc == desc and expected.bursts[0].tokens[-1].kind == sm.SLIPPED
    expected.overflows += 1
    await run_streams(dut, streams, expected, timeout, SEED + 26)
