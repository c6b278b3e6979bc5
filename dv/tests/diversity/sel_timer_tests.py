import random

import cocotb

from model.bglmodel import selector as sm
from sel_bench import SelectorBench
from sel_stim import Shape, add_fates, build_streams, closing_plans, followed_by, plan_frames

SEED = cocotb.RANDOM_SEED

# verdict timer and symbol stand-in
VERDICT_SYMBOLS = 104
GIVE_UP_CYCLES = 3  # a given-up verdict leaves within this many cycles of the limit pulse
SILENCE_CYCLES = 1024
TIMEOUT = 100
CODE = (12, 4, 1, 2)
CLOSING_GAP = 60
LATE = ("pulse", 160, 1)  # a verdict held by a blockage, sent long after the limit


def make_desc(b, frame_count=700, code=CODE):
    n, p, m, d = code
    return sm.Desc(frame_count, b, n, p, m, d, 1)


def regular(first, last, spacing, phase=0):
    return list(range(first + phase, last + 1, spacing))


def symbol_plan(path0, path1):
    plan = {}
    for path, cycles in enumerate((path0, path1)):
        for cycle in cycles:
            plan[cycle] = plan.get(cycle, 0) | 1 << path
    return plan


def stand_in_reference(plan, first, last, since=None):
    """Expected sel_dil_symbol_o cycles for the input pulses of plan over [first, last].

    Path 0's pulse passes one cycle later. Path 1's pulse passes when path 0 has given none for more
    than 1,024 cycles. A path 1 pulse 1,024 or 1,025 cycles after path 0's last one is left out of
    every stimulus, because the specification does not fix which of the two is the first to pass.
    since: a cycle to take as path 0's last pulse when none came in the window.
    """
    out = []
    last0 = since
    for cycle in range(first, last + 1):
        bits = plan.get(cycle, 0)
        if bits & 1:
            out.append(cycle + 1)
            last0 = cycle
        elif bits & 2 and last0 is not None:
            gap = cycle - last0
            assert gap not in (SILENCE_CYCLES, SILENCE_CYCLES + 1), f"stimulus: path 1 pulse {gap} cycles after path 0"
            if gap > SILENCE_CYCLES:
                out.append(cycle + 1)
    return out


def drop_boundary(path0, path1):
    """Path 1's pulses without those 1,024 or 1,025 cycles after a pulse of path 0."""
    marks = set()
    for cycle in path0:
        marks.add(cycle + SILENCE_CYCLES)
        marks.add(cycle + SILENCE_CYCLES + 1)
    return [cycle for cycle in path1 if cycle not in marks]


class TimerBench(SelectorBench):
    """The selector bench, recording both paths' symbol inputs and checking the stand-in against
    the reference instead of path 0 alone."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.symbol_bits = {}
        self.window = None  # first input cycle of the reference

    async def step(self):
        bits = self.symbols.get(self.cycle + 1, 0)
        await super().step()
        if bits:
            self.symbol_bits[self.cycle] = bits

    def use_symbols(self, plan):
        self.plan = dict(plan)
        self.symbols = dict(plan)
        self.symbol_bits = {}
        self.window = self.cycle + 1

    def load_keeping_symbols(self, streams, offset=2):
        """Load tokens without the bench's random symbol pulses."""
        symbols = dict(self.symbols)
        placed = self.load(streams, offset)
        self.symbols = symbols
        return placed

    def drive_now(self):
        """Drive the tokens scheduled for the current cycle, whose step has passed."""
        slot = self.schedule.pop(self.cycle, [None, None])
        valid = 0
        value = 0
        for path, token in enumerate(slot):
            if token is not None:
                valid |= 1 << path
                value |= token.pack() << (sm.TOKEN_BITS * path)
        self.dut.path_sel_tok_valid_i.value = valid
        self.dut.path_sel_tok_i.value = value

    async def restart(self, timeout):
        await super().restart(timeout)
        self.symbol_bits = {}
        self.window = None

    def check_symbols(self):
        if self.window is None:
            return []
        wanted = stand_in_reference(self.symbol_bits, self.window, self.cycle - 1)
        observed = [cycle for cycle in self.symbol_out if cycle > self.window]
        if observed != wanted:
            first = next((i for i, (a, b) in enumerate(zip(observed, wanted)) if a != b),
                         min(len(observed), len(wanted)))
            return [f"symbol pulses: {len(observed)} out, reference {len(wanted)}; first difference at pulse "
                    f"{first} (out {observed[first:first + 3]}, reference {wanted[first:first + 3]})"]
        return []


async def open_bench(dut, seed, timeout=TIMEOUT):
    bench = TimerBench(dut, seed)
    await bench.start(timeout)
    return bench


def pulse_after(pulses, cycle, count):
    """Cycle of the count-th pulse later than cycle (the backstop's way of counting), or None."""
    later = [pulse for pulse in pulses if pulse > cycle]
    return later[count - 1] if len(later) >= count else None


# ONE BURST FROM BOTH PATHS
def held(verdict=sm.SLIPPED):
    """A copy whose verdict a blockage holds until 160 pulses after END leaves. A path always sends
    the verdict before its next START, so a verdict that never comes is one that comes this late."""
    return Copy(verdict=verdict, when=LATE)


class Copy:
    """How one path sends burst 0: close is END, ABORT (after abort_at bytes) or MISSING; when is
    ("cycles", n) after the path's END input, or ("pulse", k, offset), the input cycle offset from
    the k-th output pulse after END leaves."""

    def __init__(self, close=sm.END, verdict=sm.CLEAN, when=("cycles", 20), supplies=True, abort_at=0,
                 silent=False):
        self.close = close
        self.verdict = verdict
        self.when = when
        self.supplies = supplies
        self.abort_at = abort_at
        self.silent = silent  # sends nothing for the burst (absent)


class Outcome:
    def __init__(self, bench, end_cycle, verdict_cycle, verdict, placed):
        self.bench = bench
        self.end_cycle = end_cycle
        self.verdict_cycle = verdict_cycle
        self.verdict = verdict
        self.placed = placed  # per path the input cycle of the verdict, or None

    def limit(self):
        """Cycle of the 104th output pulse after END leaves, from the reference."""
        pulses = stand_in_reference(self.bench.symbol_bits, self.bench.window, self.bench.cycle - 1)
        return pulse_after(pulses, self.end_cycle, VERDICT_SYMBOLS)

    def pulses_to_verdict(self):
        return sum(1 for cycle in self.bench.symbol_out if self.end_cycle < cycle <= self.verdict_cycle)


def burst_values(rng, copies, size):
    """Per path the bytes of burst 0 and the expected selected bytes and counts."""
    values = [[], []]
    for position in range(size):
        data = rng.randrange(256)
        for path in range(2):
            if copies[path].supplies:
                # both supply: alternate the winner so each copy wins some bytes
                high = 200 if (position + path) % 2 else 100
                values[path].append(sm.Token(sm.BYTE, data=data ^ path, erased=0, reliability=high))
            else:
                values[path].append(sm.Token(sm.BYTE, data=data ^ path, erased=1, reliability=rng.randrange(256)))
    chosen = []
    counts = [0, 0]
    for position in range(size):
        able = [path for path in range(2) if not copies[path].silent and copies[path].close != sm.MISSING and
                (copies[path].close == sm.END or position < copies[path].abort_at)]
        if len(able) == 2:
            winner = 0 if sm.better(values[0][position], values[1][position]) else 1
        else:
            winner = able[0]
        chosen.append(values[winner][position])
        counts[winner] += 1
    return values, chosen, counts


async def run_burst(bench, rng, copies, symbols, closing=True, horizon=200000, reset_at=None, immediate=False):
    """Burst 0 on both paths as copies say, then, after its verdict has left and every placed verdict
    has come in, a matched closing burst. symbols(first) returns the input pulse plan. immediate
    sends both STARTs in the current cycle."""
    desc = make_desc(0)
    size = desc.payload
    values, chosen, counts = burst_values(rng, copies, size)
    streams = [[], []]
    ends = [None, None]
    for path in range(2):
        copy = copies[path]
        start = 0 if immediate else 10 + 2 * path
        if copy.silent:
            continue
        if copy.close == sm.MISSING:
            streams[path].append((start, sm.Token(sm.MISSING, desc)))
            continue
        streams[path].append((start, sm.Token(sm.START, desc)))
        count = size if copy.close == sm.END else copy.abort_at
        for position in range(count):
            streams[path].append((start + 3 * (position + 1), values[path][position]))
        end = start + 3 * count + 1
        streams[path].append((end, sm.Token(copy.close, desc)))
        if copy.close == sm.END:
            ends[path] = end
            if copy.verdict is not None and copy.when[0] == "cycles":
                streams[path].append((end + copy.when[1], sm.Token(copy.verdict, desc)))
    offset = 0 if immediate else 2
    base = bench.cycle + offset
    placed_streams = bench.load(streams, offset)
    if immediate:
        bench.drive_now()
    placed = [None, None]
    for path in range(2):
        for cycle, token in placed_streams[path]:
            if token.kind in sm.VERDICTS:
                placed[path] = cycle
    bench.use_symbols(symbols(base))

    adaptive = [path for path in range(2) if copies[path].close == sm.END and copies[path].verdict is not None and
                copies[path].when[0] == "pulse"]
    end_cycle = None
    verdict_cycle = None
    verdict = None
    stop = bench.cycle + horizon
    while bench.cycle < stop:
        await bench.step()
        if reset_at is not None and end_cycle is not None and bench.cycle >= reset_at(end_cycle):
            return Outcome(bench, end_cycle, None, None, placed)
        if end_cycle is None:
            end_cycle = next((cycle for cycle, token in bench.outputs if token.kind == sm.END), None)
            if end_cycle is not None:
                pulses = stand_in_reference(bench.plan, bench.window, stop)
                for path in adaptive:
                    _, count, offset = copies[path].when
                    at = pulse_after(pulses, end_cycle, count) + offset
                    assert at > bench.cycle, f"stimulus: verdict of path {path} due at {at}, now {bench.cycle}"
                    slot = bench.schedule.setdefault(at, [None, None])
                    slot[path] = sm.Token(copies[path].verdict, desc)
                    placed[path] = at
        if verdict_cycle is None:
            done = [(cycle, token) for cycle, token in bench.outputs if token.kind in sm.VERDICTS + (sm.ABORT,)]
            if done:
                verdict_cycle, token = done[0]
                verdict = token.kind
        due = max([cycle for cycle in placed if cycle is not None] + [0])
        if verdict_cycle is not None and bench.cycle > due + 20:
            break
    assert verdict_cycle is not None, f"burst 0 left no verdict within {horizon} cycles (END out at {end_cycle})"

    if closing:
        closing_desc = make_desc(1)
        later = [[], []]
        for path in range(2):
            later[path].append((0, sm.Token(sm.START, closing_desc)))
            for position in range(closing_desc.payload):
                later[path].append((1 + 2 * position, sm.Token(sm.BYTE, data=position, erased=0,
                                                                 reliability=50 + 10 * path)))
            end = 2 * closing_desc.payload + 1
            later[path] += [(end, sm.Token(sm.END, closing_desc)), (end + 25, sm.Token(sm.CLEAN, closing_desc))]
        bench.load_keeping_symbols(later, offset=CLOSING_GAP)
        await bench.run_until(bench.last_cycle + 200)
    outcome = Outcome(bench, end_cycle, verdict_cycle, verdict, placed)
    outcome.desc = desc
    outcome.chosen = chosen
    outcome.counts = counts
    return outcome


def burst_errors(outcome, copies, expected_verdict, absent=0, closing=True):
    """Output stream, reports and events of run_burst against the rules."""
    bench = outcome.bench
    errors = list(bench.errors)
    desc = outcome.desc
    if expected_verdict == sm.ABORT:
        wanted = [sm.Token(sm.START, desc)] + outcome.chosen + [sm.Token(sm.ABORT, desc)]
    else:
        wanted = [sm.Token(sm.START, desc)] + outcome.chosen + [sm.Token(sm.END, desc),
                                                               sm.Token(expected_verdict, desc)]
    if closing:
        closing_desc = make_desc(1)
        wanted += [sm.Token(sm.START, closing_desc)]
        wanted += [sm.Token(sm.BYTE, data=position, erased=0, reliability=60)
                   for position in range(closing_desc.payload)]
        wanted += [sm.Token(sm.END, closing_desc), sm.Token(sm.CLEAN, closing_desc)]
    observed = [token for _, token in bench.outputs]
    for index, token in enumerate(wanted):
        if index >= len(observed):
            errors.append(f"output ended before token {index} ({token})")
            break
        if not observed[index].same(token):
            errors.append(f"token {index}: got {observed[index]} at cycle {bench.outputs[index][0]}, "
                          f"expected {token}")
            break
    if len(observed) > len(wanted):
        errors.append(f"{len(observed) - len(wanted)} tokens beyond the expected, first {observed[len(wanted)]}")
    counts = outcome.counts
    copy_kind = sm.COPY_MIXED if all(counts) else (sm.COPY_PATH0 if counts[0] else sm.COPY_PATH1)
    reports = [report for _, report in bench.reports]
    if not reports or (reports[0].copy, reports[0].path0_bytes, reports[0].path1_bytes) != (copy_kind, *counts):
        errors.append(f"report of burst 0: {reports[:1]}, expected copy {copy_kind} and bytes {counts}")
    if len(reports) != (2 if closing else 1):
        errors.append(f"{len(reports)} selection reports")
    events = {name: len(cycles) for name, cycles in bench.event_cycles.items()}
    wanted_events = dict(late_byte=0, header_mismatch=0, overflow=0, absent=absent)
    if events != wanted_events:
        errors.append(f"events {events}, expected {wanted_events}")
    errors += bench.check_symbols()
    return errors


def report(dut, label, outcome):
    limit = outcome.limit()
    dut._log.info("%s: END out at %s, verdict %s out at %s, %d pulses after END, limit pulse at %s, placed %s",
                  label, outcome.end_cycle, sm.KIND_NAMES[outcome.verdict], outcome.verdict_cycle,
                  outcome.pulses_to_verdict(), limit, outcome.placed)


def given_up_errors(outcome):
    """A verdict given up leaves between the 104th pulse after END and three cycles later."""
    limit = outcome.limit()
    if limit is None:
        return [f"stimulus: fewer than {VERDICT_SYMBOLS} pulses after END"]
    if not limit <= outcome.verdict_cycle <= limit + GIVE_UP_CYCLES:
        return [f"verdict out at {outcome.verdict_cycle}, the limit pulse is at {limit} "
                f"({outcome.pulses_to_verdict()} pulses after END)"]
    return []


def steady(spacing, length=60000):
    """Both paths pulse every spacing cycles, path 1 half a period later."""
    def plan(first):
        path0 = regular(first, first + length, spacing)
        path1 = drop_boundary(path0, regular(first, first + length, spacing, spacing // 2))
        return symbol_plan(path0, path1)
    return plan


async def expect_burst(dut, bench, label, copies, symbols, verdict, given_up, absent=0, seed=0):
    """Run one case on a reset unit and return its errors; given_up also checks the timing of the give-up."""
    await bench.restart(bench.timeout)
    outcome = await run_burst(bench, random.Random(seed), copies, symbols)
    report(dut, label, outcome)
    errors = burst_errors(outcome, copies, verdict, absent=absent)
    if given_up:
        errors += given_up_errors(outcome)
    return [f"{label}: {text}" for text in errors], outcome


async def timer_bench(dut, seed, timeout=TIMEOUT):
    bench = await open_bench(dut, seed, timeout)
    bench.timeout = timeout
    return bench


def finish(dut, errors):
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# TIMER BOUNDARY
@cocotb.test()
async def timer_boundary_symbols(dut):
    """The selector waits for a supplier's verdict at most 104 symbol pulses after END leaves, counted as
    the backstop counts them (from the cycle after END). A SLIPPED verdict that comes between the 103rd
    and 104th pulse is at its FIFO head when the limit is reached and is taken: the burst leaves
    SLIPPED. One that comes after the 104th or 105th pulse is given up, and the other copy's CLEAN
    decides. Pulses are 40 cycles apart and each verdict comes 20 cycles after its pulse."""
    bench = await timer_bench(dut, SEED)
    errors = []
    for late in range(2):
        for count, verdict, given_up in ((103, sm.SLIPPED, False), (104, sm.CLEAN, True), (105, sm.CLEAN, True)):
            copies = [Copy(), Copy()]
            copies[late] = Copy(verdict=sm.SLIPPED, when=("pulse", count, 20))
            found, _ = await expect_burst(dut, bench, f"path {late} verdict after pulse {count}", copies,
                                          steady(40), verdict, given_up, seed=SEED + count)
            errors += found
    finish(dut, errors)


@cocotb.test()
async def timer_boundary_end_pulse(dut):
    """A symbol pulse in the very cycle END leaves is not counted, because the verdict wait counts
    symbols as the deinterleaver's backstop does (from the cycle after the opening token). With a
    pulse at END's cycle, a SLIPPED verdict between the 103rd and 104th later pulse is taken, and
    one after the 104th later pulse is given up."""
    bench = await timer_bench(dut, SEED + 1)
    errors = []
    copies = [Copy(), Copy(verdict=sm.SLIPPED, when=("cycles", 20))]
    await bench.restart(TIMEOUT)
    dry = await run_burst(bench, random.Random(SEED + 1), copies, steady(40), closing=False)
    # the unit is deterministic, so END leaves at the same offset from the stimulus when run again
    end_offset = dry.end_cycle - bench.window
    for count, verdict, given_up in ((103, sm.SLIPPED, False), (104, sm.CLEAN, True)):
        def plan(first):
            # the window opens a cycle before first, and a path 0 pulse passes one cycle later
            aligned = first + end_offset - 2
            path0 = regular(aligned - 40 * ((aligned - first) // 40), first + 60000, 40)
            path1 = drop_boundary(path0, [cycle + 20 for cycle in path0])
            return symbol_plan(path0, path1)
        copies = [Copy(), Copy(verdict=sm.SLIPPED, when=("pulse", count, 20))]
        found, outcome = await expect_burst(dut, bench, f"END with a pulse, verdict after pulse {count}", copies,
                                            plan, verdict, given_up, seed=SEED + 1)
        if outcome.end_cycle not in bench.symbol_out:
            found.append(f"stimulus: no pulse in END's cycle {outcome.end_cycle}")
        errors += found
    finish(dut, errors)


@cocotb.test()
async def timer_boundary_cycles(dut):
    """The verdict of path 1 comes from six cycles before to three cycles after the 104th pulse (12
    cycles apart). A verdict that comes four or more cycles before it is at the head by the limit and
    taken. One that comes after it would leave later than three cycles past the limit, which the
    specification excludes, so it is given up. Between them the cycle is not specified and is only
    logged, but the outcome may switch from taken to given up once only."""
    bench = await timer_bench(dut, SEED + 2)
    errors = []
    taken = []
    for offset in range(-6, 4):
        copies = [Copy(), Copy(verdict=sm.SLIPPED, when=("pulse", VERDICT_SYMBOLS, offset))]
        await bench.restart(TIMEOUT)
        outcome = await run_burst(bench, random.Random(SEED + 2), copies, steady(12))
        report(dut, f"offset {offset}", outcome)
        errors += [f"offset {offset}: {text}" for text in burst_errors(outcome, copies, outcome.verdict)]
        taken.append(outcome.verdict == sm.SLIPPED)
        if offset <= -4 and outcome.verdict != sm.SLIPPED:
            errors.append(f"offset {offset}: verdict given up although at its head before the limit")
        if offset >= 1 and outcome.verdict != sm.CLEAN:
            errors.append(f"offset {offset}: verdict taken after the limit")
        if outcome.verdict == sm.CLEAN:
            errors += [f"offset {offset}: {text}" for text in given_up_errors(outcome)]
    dut._log.info("taken at offsets %s", [offset for offset, used in zip(range(-6, 4), taken) if used])
    if taken != sorted(taken, reverse=True):
        errors.append(f"taken and given up interleave over the offsets: {taken}")
    finish(dut, errors)


# A VERDICT HELD BY A BLOCKAGE
@cocotb.test()
async def verdict_held_other_clean(dut):
    """One supplier's SLIPPED verdict is held until long after the limit while the other copy's CLEAN
    is in. At the limit the held verdict is given up and the copy that is in decides, CLEAN whether
    or not it supplied a byte. The held verdict is flushed when it comes. Tried on either path, with
    the other copy supplying and not supplying."""
    bench = await timer_bench(dut, SEED + 3)
    errors = []
    for late in range(2):
        for supplies in (True, False):
            copies = [Copy(), Copy()]
            copies[late] = held()
            copies[1 - late] = Copy(supplies=supplies)
            found, _ = await expect_burst(dut, bench, f"path {late} held, other supplies {supplies}", copies,
                                          steady(4), sm.CLEAN, True, seed=SEED + 3)
            errors += found
    finish(dut, errors)


@cocotb.test()
async def verdict_held_other_slipped(dut):
    """One supplier's CLEAN verdict is held until long after the limit and the other copy sent SLIPPED.
    The burst leaves SLIPPED at the limit. When the other copy supplied no byte its slip would not
    vote, but once the supplier's verdict is given up the copy that is in decides, so the burst is
    still SLIPPED. The selector waits for the supplier's verdict until the limit even when the
    other verdict is SLIPPED."""
    bench = await timer_bench(dut, SEED + 4)
    errors = []
    for late in range(2):
        for supplies in (True, False):
            copies = [Copy(), Copy()]
            copies[late] = held(sm.CLEAN)
            copies[1 - late] = Copy(verdict=sm.SLIPPED, supplies=supplies)
            found, _ = await expect_burst(dut, bench, f"path {late} held, other SLIPPED, supplies {supplies}",
                                          copies, steady(4), sm.SLIPPED, True, seed=SEED + 4)
            errors += found
    finish(dut, errors)


@cocotb.test()
async def held_verdict_of_non_supplier(dut):
    """A copy that supplied no byte does not vote, and the selector waits only for the verdicts of the
    copies that supplied bytes. With path 1 erased throughout and its SLIPPED verdict held, the
    burst leaves with path 0's verdict as soon as that is in, long before the limit, and path 1's
    verdict is flushed when it comes."""
    bench = await timer_bench(dut, SEED + 14)
    errors = []
    for verdict in (sm.CLEAN, sm.SLIPPED):
        copies = [Copy(verdict=verdict), Copy(verdict=sm.SLIPPED, when=LATE, supplies=False)]
        found, outcome = await expect_burst(dut, bench, f"path 0 {sm.KIND_NAMES[verdict]}", copies, steady(4),
                                            verdict, False, seed=SEED + 14)
        if outcome.pulses_to_verdict() > 20:
            found.append(f"path 0 {sm.KIND_NAMES[verdict]}: verdict {outcome.pulses_to_verdict()} pulses after END, "
                         f"path 0's came {outcome.placed[0] - outcome.end_cycle} cycles after it")
        errors += found
    finish(dut, errors)


@cocotb.test()
async def verdicts_none_in(dut):
    """While no copy's verdict is in, the selector waits as one path would, and a first verdict after
    the 104 pulses starts the count again. A lone copy (path 1 MISSING, aborted after four bytes or
    absent) whose CLEAN comes 160 pulses after END leaves CLEAN just after it. With both verdicts
    held to 160 pulses the two are taken together. With path 0's CLEAN at 150 pulses, path 1's
    SLIPPED 50 pulses later is still taken, and one 150 pulses later is given up about 104 pulses
    after path 0's, so the burst leaves CLEAN."""
    bench = await timer_bench(dut, SEED + 5)
    errors = []
    cases = [
        ("path 1 MISSING", [held(sm.CLEAN), Copy(close=sm.MISSING)], sm.CLEAN, 0),
        ("path 1 aborted", [held(sm.CLEAN), Copy(close=sm.ABORT, abort_at=4)], sm.CLEAN, 0),
        ("both held", [held(sm.CLEAN), held(sm.SLIPPED)], sm.SLIPPED, 0),
        ("second 50 pulses later", [Copy(when=("pulse", 150, 1)), Copy(verdict=sm.SLIPPED, when=("pulse", 200, 1))],
         sm.SLIPPED, 0),
        ("second 150 pulses later", [Copy(when=("pulse", 150, 1)), Copy(verdict=sm.SLIPPED, when=("pulse", 300, 1))],
         sm.CLEAN, 0),
        ("path 1 absent", [held(sm.CLEAN), Copy(silent=True)], sm.CLEAN, 1),
    ]
    for label, copies, verdict, absent in cases:
        # a short timeout lets path 0's copy leave alone when path 1 sends nothing
        bench.timeout = 4 if absent else TIMEOUT
        found, outcome = await expect_burst(dut, bench, label, copies, steady(4), verdict, False, absent=absent,
                                            seed=SEED + 5)
        first = min(cycle for cycle in outcome.placed if cycle is not None)
        if outcome.verdict_cycle <= first:
            found.append(f"{label}: verdict out at {outcome.verdict_cycle}, before the first verdict came in at "
                         f"{first}")
        if label == "second 150 pulses later":
            low = pulse_after(bench.symbol_out, first, VERDICT_SYMBOLS - 1)
            high = pulse_after(bench.symbol_out, first + 4, VERDICT_SYMBOLS) + GIVE_UP_CYCLES
            dut._log.info("%s: %d pulses from path 0's verdict in to the burst's verdict out", label,
                          sum(1 for cycle in bench.symbol_out if first < cycle <= outcome.verdict_cycle))
            if not low <= outcome.verdict_cycle <= high:
                found.append(f"{label}: verdict out at {outcome.verdict_cycle}, expected {low} to {high}")
        elif outcome.verdict_cycle > max(cycle for cycle in outcome.placed if cycle is not None) + 8:
            found.append(f"{label}: verdict out at {outcome.verdict_cycle}, the last verdict came in at "
                         f"{max(cycle for cycle in outcome.placed if cycle is not None)}")
        errors += found
    finish(dut, errors)


# FORCE LEVEL
async def force_case(dut, bench, label, matched, path1_verdict_at):
    """Burst (900,0) of 120 bytes one a cycle from path 1, and from path 0 too when matched (else
    path 0 sends MISSING). Path 0 then sends 12 MISSING tokens of later bursts, so it holds 12
    control entries, the force level, while the burst waits for verdicts. Returns the errors of
    the burst's own tokens and the output cycles of its END and verdict."""
    await bench.restart(160)
    rng = random.Random(SEED + 30)
    desc = make_desc(0, frame_count=900, code=(120, 8, 1, 4))
    later = [make_desc(b % 4, frame_count=900 + (b // 4), code=(120, 8, 1, 4)) for b in range(1, 13)]
    values = [[sm.Token(sm.BYTE, data=rng.randrange(256), erased=0, reliability=rng.randrange(256))
               for _ in range(desc.payload)] for _ in range(2)]
    streams = [[], []]
    streams[1] = [(0, sm.Token(sm.START, desc))] + [(1 + i, values[1][i]) for i in range(desc.payload)]
    streams[1] += [(121, sm.Token(sm.END, desc)), (path1_verdict_at, sm.Token(sm.CLEAN, desc))]
    if matched:
        streams[0] = [(0, sm.Token(sm.START, desc))] + [(1 + i, values[0][i]) for i in range(desc.payload)]
        streams[0] += [(121, sm.Token(sm.END, desc)), (123, sm.Token(sm.CLEAN, desc))]
        first = 124
    else:
        streams[0] = [(122, sm.Token(sm.MISSING, desc))]
        first = 123
    streams[0] += [(first + i, sm.Token(sm.MISSING, key)) for i, key in enumerate(later)]
    bench.load(streams)
    bench.use_symbols(steady(4)(bench.cycle + 2))
    await bench.run_until(bench.last_cycle + 1500)
    outputs = [(cycle, token) for cycle, token in bench.outputs if token.desc == desc or token.kind == sm.BYTE]
    chosen = [values[0][i] if matched and sm.better(values[0][i], values[1][i]) else values[1][i]
              for i in range(desc.payload)]
    errors = []
    kinds = [token for _, token in outputs[:desc.payload + 3]]
    wanted = [sm.Token(sm.START, desc)] + chosen + [sm.Token(sm.END, desc)]
    for index, token in enumerate(wanted):
        if index >= len(kinds) or not kinds[index].same(token):
            errors.append(f"{label}: token {index} is {kinds[index] if index < len(kinds) else None}, expected "
                          f"{token}")
            break
    end_cycle = next((cycle for cycle, token in outputs if token.kind == sm.END), None)
    verdict = next(((cycle, token.kind) for cycle, token in outputs if token.kind in sm.VERDICTS), (None, None))
    overflows = [cycle for cycle in bench.event_cycles["overflow"] if verdict[0] and cycle <= verdict[0]]
    dut._log.info("%s: END out at %s, verdict %s at %s, overflow pulses %s (up to the verdict %s), absent %d",
                  label, end_cycle, sm.KIND_NAMES[verdict[1]] if verdict[1] is not None else None, verdict[0],
                  len(bench.event_cycles["overflow"]), overflows, len(bench.event_cycles["absent"]))
    return [text for text in bench.errors] + errors, end_cycle, verdict, overflows


@cocotb.test()
async def force_level_verdicts(dut):
    """A path at the force level stops the wait for the other path's verdict at once, whatever the
    count. Path 0 holds 12 control entries while the burst waits. Matched, with path 0's CLEAN in
    and path 1's verdict 500 cycles away, path 1's is given up: CLEAN (the copy that is in), one
    overflow pulse, long before 104 pulses. Path 1 alone against path 0's MISSING, with its CLEAN
    already at its FIFO head, the verdict is taken: CLEAN and no overflow. With its CLEAN 500 cycles
    away, it is given up with no copy's verdict in: SLIPPED and one overflow pulse."""
    bench = await timer_bench(dut, SEED + 30)
    errors = []
    cases = [
        ("matched, path 1 held", True, 621, sm.CLEAN, 1),
        ("path 1 alone, verdict at its head", False, 122, sm.CLEAN, 0),
        ("path 1 alone, verdict held", False, 621, sm.SLIPPED, 1),
    ]
    for label, matched, at, wanted, overflows in cases:
        found, end_cycle, (cycle, kind), pulses = await force_case(dut, bench, label, matched, at)
        if kind != wanted:
            found.append(f"{label}: verdict {sm.KIND_NAMES[kind] if kind is not None else None}, expected "
                         f"{sm.KIND_NAMES[wanted]}")
        elif cycle - end_cycle > 40:
            found.append(f"{label}: verdict {cycle - end_cycle} cycles after END, the force level did not cut the "
                         "wait")
        if len(pulses) != overflows:
            found.append(f"{label}: {len(pulses)} overflow pulses up to the verdict, expected {overflows}")
        errors += found
    finish(dut, errors)


# SYMBOLS, NOT CYCLES
@cocotb.test()
async def timer_counts_symbols(dut):
    """The limit is 104 symbol pulses whatever their spacing. With pulses 4, 40 and 400 cycles apart, a
    held verdict is given up at the 104th pulse after END, and a SLIPPED verdict that comes after
    the 100th pulse (40,000 cycles after END at the slowest spacing) is still taken."""
    bench = await timer_bench(dut, SEED + 6)
    errors = []
    for spacing in (4, 40, 400):
        symbols = steady(spacing, length=spacing * 200 + 4000)
        copies = [Copy(), held()]
        found, outcome = await expect_burst(dut, bench, f"spacing {spacing}, held", copies, symbols, sm.CLEAN,
                                            True, seed=SEED + 6)
        if outcome.pulses_to_verdict() != VERDICT_SYMBOLS:
            found.append(f"spacing {spacing}: {outcome.pulses_to_verdict()} pulses from END to the verdict")
        errors += found
        copies = [Copy(), Copy(verdict=sm.SLIPPED, when=("pulse", 100, spacing // 2 - 1))]
        found, _ = await expect_burst(dut, bench, f"spacing {spacing}, after pulse 100", copies, symbols,
                                      sm.SLIPPED, False, seed=SEED + 6)
        errors += found
    finish(dut, errors)


@cocotb.test()
async def timer_holds_without_symbols(dut):
    """When both paths stop, nothing is counted, so the wait does not end. With no pulse on either path
    for 6,000 cycles after END, path 1's SLIPPED verdict 3,000 cycles after its END is taken. With
    path 1's verdict held, the burst leaves only at the 104th pulse after the pulses resume."""
    bench = await timer_bench(dut, SEED + 7)
    errors = []

    def paused(first):
        path0 = [cycle for cycle in regular(first, first + 20000, 4) if not first + 40 <= cycle < first + 6040]
        path1 = drop_boundary(path0, [cycle + 2 for cycle in path0])
        return symbol_plan(path0, path1)

    copies = [Copy(), Copy(verdict=sm.SLIPPED, when=("cycles", 3000))]
    found, outcome = await expect_burst(dut, bench, "verdict 3000 cycles after END", copies, paused, sm.SLIPPED,
                                        False, seed=SEED + 7)
    if any(outcome.end_cycle < cycle < outcome.end_cycle + 5000 for cycle in outcome.bench.symbol_out):
        found.append("stimulus: pulses within 5,000 cycles of END")
    errors += found
    copies = [Copy(), held()]
    found, outcome = await expect_burst(dut, bench, "held", copies, paused, sm.CLEAN, True, seed=SEED + 7)
    if outcome.verdict_cycle < outcome.bench.window + 6040:
        found.append(f"verdict out at {outcome.verdict_cycle}, before the pulses resumed")
    errors += found
    finish(dut, errors)


@cocotb.test()
async def wait_with_other_path_ahead(dut):
    """Path 1's SLIPPED verdict is held, and path 0 sends its whole next burst 50 pulses after END while
    the selector still waits. The wait still ends at the 104th pulse with path 0's CLEAN, the held
    verdict is flushed when it comes, and the next burst is matched once path 1 sends it."""
    bench = await timer_bench(dut, SEED + 8)
    copies = [Copy(), held()]
    await bench.restart(TIMEOUT)
    rng = random.Random(SEED + 8)
    desc = make_desc(0)
    closing = make_desc(1)
    streams = [[], []]
    values, chosen, counts = burst_values(rng, copies, desc.payload)
    for path in range(2):
        streams[path].append((10, sm.Token(sm.START, desc)))
        streams[path] += [(13 + 3 * i, values[path][i]) for i in range(desc.payload)]
        end = 11 + 3 * desc.payload
        streams[path].append((end, sm.Token(sm.END, desc)))
        verdict = end + 20 if path == 0 else end + 160 * 4
        streams[path].append((verdict, sm.Token(sm.CLEAN if path == 0 else sm.SLIPPED, desc)))
        start = end + 50 * 4 if path == 0 else verdict + 40
        streams[path].append((start, sm.Token(sm.START, closing)))
        streams[path] += [(start + 1 + 2 * i, sm.Token(sm.BYTE, data=i, erased=0, reliability=50 + 10 * path))
                          for i in range(closing.payload)]
        close = start + 2 * closing.payload + 1
        streams[path] += [(close, sm.Token(sm.END, closing)), (close + 25, sm.Token(sm.CLEAN, closing))]
    base = bench.cycle + 2
    bench.load(streams)
    bench.use_symbols(steady(4)(base))
    await bench.run_until(bench.last_cycle + 1000)
    end_cycle = next(cycle for cycle, token in bench.outputs if token.kind == sm.END)
    verdict_cycle = next((cycle for cycle, token in bench.outputs if token.kind in sm.VERDICTS), None)
    outcome = Outcome(bench, end_cycle, verdict_cycle, sm.CLEAN, [None, None])
    outcome.desc, outcome.chosen, outcome.counts = desc, chosen, counts
    report(dut, "other path ahead", outcome)
    errors = burst_errors(outcome, copies, sm.CLEAN)
    if verdict_cycle is not None:
        errors += given_up_errors(outcome)
    finish(dut, errors)


# SYMBOL STAND-IN
@cocotb.test()
async def stand_in_symbols(dut):
    """sel_dil_symbol_o repeats path 0's pulse one cycle later. Path 1's pulses pass instead once path
    0 has given none for over 1,024 cycles, until path 0 pulses again, and one path is passed at a
    time. Checked against the reference over path 0 pulsing, falling silent for 3,000 cycles and
    resuming in a cycle where path 1 also pulses, and over a probe of path 1 pulses 1,000 to 1,100
    cycles after a single path 0 pulse. The cycles 1,024 and 1,025 after it are only logged."""
    bench = await timer_bench(dut, SEED + 9)
    first = bench.cycle + 2
    path0 = regular(first, first + 2000, 8)
    resume = path0[-1] + 3000
    path0 += regular(resume, resume + 2000, 8)
    path1 = drop_boundary(path0, regular(first + 1, resume + 2000, 6, phase=(resume - first - 1) % 6))
    assert resume in path1, "stimulus: path 0 does not resume in a cycle of path 1"
    probe = resume + 2100
    marks = {}
    for gap in (1000, 1023, 1024, 1025, 1026, 1100):
        path0.append(probe)
        path1.append(probe + gap)
        marks[gap] = probe + gap
        probe += 1400
    # path 1 stands in, and path 0's return in the same cycle as path 1 passes one pulse
    path0.append(probe)
    path1 += [probe + 1100, probe + 1150, probe + 1200, probe + 1210]
    path0.append(probe + 1200)
    ambiguous = {marks[1024], marks[1025]}
    bench.use_symbols(symbol_plan(path0, path1))
    await bench.run_until(probe + 1400)
    plan = {cycle: bits for cycle, bits in bench.symbol_bits.items() if cycle not in ambiguous}
    wanted = stand_in_reference(plan, first, bench.cycle - 1)
    observed = [cycle for cycle in bench.symbol_out if cycle > first and cycle - 1 not in ambiguous]
    errors = list(bench.errors)
    if observed != wanted:
        index = next((i for i, (a, b) in enumerate(zip(observed, wanted)) if a != b), min(len(observed), len(wanted)))
        errors.append(f"{len(observed)} pulses, reference {len(wanted)}; first difference at {index}: out "
                      f"{observed[index:index + 3]}, reference {wanted[index:index + 3]}")
    for gap in (1024, 1025):
        dut._log.info("path 1 pulse %d cycles after path 0's: %s", gap,
                      "passed" if marks[gap] + 1 in bench.symbol_out else "not passed")
    resumed = [cycle for cycle in bench.symbol_out if cycle == resume + 1]
    dut._log.info("%d pulses out, %d of them path 1's", len(observed),
                  sum(1 for cycle in observed if not bench.symbol_bits.get(cycle - 1, 0) & 1))
    if len(resumed) != 1:
        errors.append("no pulse where path 0 resumed")
    finish(dut, errors)


@cocotb.test()
async def stand_in_after_reset(dut):
    """After a reset with path 0 silent and path 1 pulsing, path 0 has given no pulse for over 1,024
    cycles from 1,025 cycles after reset on, so path 1's later pulses must pass. Whether earlier ones
    pass is not specified and is only logged."""
    bench = await timer_bench(dut, SEED + 10)
    await bench.restart(TIMEOUT)
    released = bench.cycle
    path1 = regular(released + 1, released + 3000, 5)
    bench.use_symbols(symbol_plan([], path1))
    await bench.run_until(released + 3010)
    passed = [cycle - 1 for cycle in bench.symbol_out]
    dut._log.info("first path 1 pulse passed %s cycles after reset", passed[0] - released if passed else None)
    wanted = [cycle for cycle in path1 if cycle - released > SILENCE_CYCLES + 1]
    errors = list(bench.errors)
    missed = [cycle for cycle in wanted if cycle not in passed]
    if missed:
        errors.append(f"{len(missed)} path 1 pulses not passed with path 0 silent since reset, first {missed[0]} "
                      f"({missed[0] - released} cycles after reset)")
    finish(dut, errors)


@cocotb.test()
async def stand_in_drives_timer(dut):
    """Path 0's symbols stop after its CLEAN verdict and path 1's SLIPPED verdict is held. The count pauses
    for 1,024 cycles and goes on with path 1's pulses, so the burst leaves CLEAN at the 104th output
    pulse after END. When path 0 resumes 50 pulses into path 1's stand-in, its pulses take over with
    none counted twice, and the limit is again the 104th output pulse."""
    bench = await timer_bench(dut, SEED + 11)
    errors = []
    for resume in (None, 50):
        def plan(first, resume=resume):
            stop = first + 80
            path0 = regular(first, stop, 4)
            path1 = regular(first + 1, first + 20000, 5)
            if resume is not None:
                stand = [cycle for cycle in path1 if cycle - path0[-1] > SILENCE_CYCLES + 1]
                restart = stand[resume]
                path0 += regular(restart, first + 20000, 4)
            path1 = drop_boundary(path0, path1)
            return symbol_plan(path0, path1)
        copies = [Copy(when=("cycles", 5)), held()]
        found, outcome = await expect_burst(dut, bench, f"path 0 resumes after {resume}", copies, plan, sm.CLEAN,
                                            True, seed=SEED + 11)
        if outcome.pulses_to_verdict() != VERDICT_SYMBOLS:
            found.append(f"resume {resume}: {outcome.pulses_to_verdict()} pulses from END to the verdict")
        if outcome.verdict_cycle - outcome.end_cycle < SILENCE_CYCLES:
            found.append(f"resume {resume}: verdict {outcome.verdict_cycle - outcome.end_cycle} cycles after END, "
                         "the count did not pause")
        errors += found
    finish(dut, errors)


# RESET
@cocotb.test()
async def reset_with_timer_running(dut):
    """Reset 50 pulses into a verdict wait. Nothing of the old burst leaves after reset, and a burst
    that starts in the first cycle after reset, with path 1's verdict held, is given up at
    the 104th pulse after its own END, not earlier on the old count. A second burst after that, with
    both verdicts in time, leaves with its verdict."""
    bench = await timer_bench(dut, SEED + 12)
    copies = [Copy(), held()]
    await bench.restart(TIMEOUT)
    old = await run_burst(bench, random.Random(SEED + 12), copies, steady(4),
                          reset_at=lambda end: end + 50 * 4)
    errors = []
    if any(token.kind in sm.VERDICTS for _, token in bench.outputs):
        errors.append("the old burst's verdict left before the reset")
    dut._log.info("reset at cycle %d, old END out at %s", bench.cycle, old.end_cycle)
    await bench.restart(TIMEOUT)
    found, outcome = await expect_burst_no_restart(dut, bench, "after reset", copies, sm.CLEAN, True, SEED + 12)
    errors += found
    copies = [Copy(verdict=sm.SLIPPED, when=("cycles", 30)), Copy(when=("cycles", 60))]
    found, outcome = await expect_burst(dut, bench, "second burst", copies, steady(4), sm.SLIPPED, False,
                                        seed=SEED + 13)
    errors += found
    finish(dut, errors)


async def expect_burst_no_restart(dut, bench, label, copies, verdict, given_up, seed):
    # both STARTs in the first cycle with rst_ni high
    outcome = await run_burst(bench, random.Random(seed), copies, steady(4), immediate=True)
    report(dut, label, outcome)
    errors = burst_errors(outcome, copies, verdict)
    if given_up:
        errors += given_up_errors(outcome)
    first = bench.outputs[0] if bench.outputs else None
    if first is None or first[1].kind != sm.START:
        errors.append(f"first token after reset {first}")
    return [f"{label}: {text}" for text in errors], outcome


# RANDOM STREAMS WITH A BLOCKAGE
def split_bursts(stream):
    groups = []
    for time, token in stream:
        if token.kind in (sm.START, sm.MISSING):
            groups.append([])
        groups[-1].append((time, token))
    return groups


def block_path(rng, stream, kind, gap, number=None):
    """One path's stream cut by a blockage: kind "verdict" holds a burst's verdict (sent as SLIPPED), "cut" ends a burst
    with ABORT in its bytes, "restart" does that and loses the following bursts without MISSING.
    The path returns gap cycles after the cut, sends the held verdict and MISSING tokens for the
    bursts it lost, and goes on with the next burst that starts after that. Returns the new stream
    and the cut cycle."""
    groups = split_bursts(stream)
    choices = [number for number, group in enumerate(groups[:-1]) if number and group[0][1].kind == sm.START and
               any(token.kind == sm.END for _, token in group)]
    number = rng.choice(choices) if number is None else number
    group = groups[number]
    desc = group[0][1].desc
    held = None
    if kind == "verdict":
        cut = next(time for time, token in group if token.kind == sm.END)
        kept = [(time, token) for time, token in group if token.kind not in sm.VERDICTS]
        # SLIPPED, so a held verdict that is taken and one that is given up leave different bursts
        held = sm.Token(sm.SLIPPED, desc)
    else:
        size = sum(1 for _, token in group if token.kind == sm.BYTE)
        count = rng.randrange(1, size)
        kept = group[:1 + count]
        cut = kept[-1][0] + 1
        kept.append((cut, sm.Token(sm.ABORT, desc)))
    back = cut + gap
    out = [item for earlier in groups[:number] for item in earlier] + kept
    lost = [later for later in groups[number + 1:] if later[0][0] <= back + 4 + len(groups)]
    resumed = [later for later in groups[number + 1:] if later[0][0] > back + 4 + len(groups)]
    t = back
    if held is not None:
        out.append((t, held))
    if kind != "restart":
        for later in lost:
            t += 1
            out.append((t, sm.Token(sm.MISSING, later[0][1].desc)))
    out += [item for later in resumed for item in later]
    return out, cut, number


def blockage_draw(rng, timeout):
    """Frames with slips, one path blocked once, and a matched closing frame; symbol pulses every 4
    cycles on each path, path 0's stopping during its own blockage in some draws."""
    plans = plan_frames(rng, 6, min_payload=12, max_payload=60)
    add_fates(rng, plans, dict(slip=0.15))
    spacing = rng.randint(10, 12)
    shape = Shape(spacing=spacing, verdict_gap=(20, 240), header_gap=(200, 600), skew=rng.randint(-3, 3) * spacing)
    streams = build_streams(rng, plans, shape)
    path = rng.randrange(2)
    kind = rng.choice(["verdict", "verdict", "cut", "restart", "both", "both"])
    # half the gaps end near the verdict limit, about 416 cycles after END at a pulse every 4 cycles
    gap = rng.randint(300, 600) if rng.random() < 0.5 else rng.randint(100, 2000)
    if kind == "both":
        # both paths lose the unique word after one burst and return apart
        streams[path], cut, number = block_path(rng, streams[path], "verdict", gap)
        other = rng.randint(100, 2000)
        streams[1 - path], _, _ = block_path(rng, streams[1 - path], "verdict", other, number)
        return followed_by(streams, build_streams(rng, closing_plans(rng, plans[-1].desc), Shape(spacing=spacing)),
                           800), dict(path=path, kind=kind, gap=(gap, other), spacing=spacing, silent=None)
    streams[path], cut, _ = block_path(rng, streams[path], kind, gap)
    tail = build_streams(rng, closing_plans(rng, plans[-1].desc), Shape(spacing=spacing))
    streams = followed_by(streams, tail, 800)
    silent = (cut, cut + gap) if path == 0 and gap > 1100 and rng.random() < 0.6 else None
    return streams, dict(path=path, kind=kind, gap=gap, spacing=spacing, silent=silent)


def blockage_symbols(first, last, silent):
    path0 = regular(first, last, 4)
    if silent is not None:
        path0 = [cycle for cycle in path0 if not silent[0] + first <= cycle < silent[1] + first]
    path1 = drop_boundary(path0, regular(first, last, 4, 2))
    return symbol_plan(path0, path1)


def wait_errors(bench, given_up_keys, waited_keys):
    """A verdict leaves within 104 pulses and three cycles of its END unless no copy's verdict was in
    by then, and one given up at the first limit leaves no earlier than its 104th pulse."""
    errors = []
    end = None
    for cycle, token in bench.outputs:
        if token.kind == sm.END:
            end = cycle
        elif token.kind in sm.VERDICTS and end is not None:
            limit = pulse_after(bench.symbol_out, end, VERDICT_SYMBOLS)
            waited = token.desc.key in waited_keys
            if limit is not None and cycle > limit + GIVE_UP_CYCLES and not waited:
                errors.append(f"verdict of {token.desc} out at {cycle}, the limit pulse is at {limit}")
            if token.desc.key in given_up_keys and (limit is None or cycle < limit) and not waited:
                errors.append(f"verdict of {token.desc} given up at {cycle}, before the limit pulse at {limit}")
            end = None
    return errors


@cocotb.test()
async def random_blockage(dut):
    """Random frames in which one path is cut by a blockage: a burst's verdict held until the path
    returns 100 to 2,000 cycles later, or its bytes cut with ABORT, then MISSING tokens for the
    bursts it lost, or none when the path restarts. Path 0's symbols stop during its own long
    blockages in some draws. In a third of the draws both paths hold the same burst's verdict and
    return apart.
    The selected stream is predicted by the selector model extended with the verdict timer. A
    verdict close to the limit, or a draw the model cannot call, is drawn again."""
    from model.bglmodel.selector_timer import TimerSelectorModel

    bench = await timer_bench(dut, SEED + 20)
    rng = random.Random(SEED + 20)
    errors = []
    kinds = {}
    given_up = 0
    for number in range(16):
        timeout = rng.randint(20, 100)
        for attempt in range(40):
            # the model runs in stimulus cycles, which the bench shifts by a constant
            streams, info = blockage_draw(rng, timeout)
            last = max(stream[-1][0] for stream in streams) + 3000
            plan = blockage_symbols(0, last, info["silent"])
            pulses = stand_in_reference(plan, -1, last)
            model = TimerSelectorModel(timeout, pulses)
            expected = model.run(streams)
            if not (expected.ambiguous or expected.force_risk or any(model.left) or model.stray):
                break
        else:
            raise AssertionError(f"draw {number}: no predictable stimulus in 40 attempts")
        await bench.restart(timeout)
        base = bench.cycle + 2
        bench.load(streams)
        bench.use_symbols({cycle + base: bits for cycle, bits in plan.items()})
        await bench.run_until(bench.last_cycle + 3000)
        found = bench.check(expected, tolerate_late_split=True) + wait_errors(bench, model.given_up_keys, model.waited_keys)
        verdicts = [burst.tokens[-1].kind for burst in expected.bursts]
        dut._log.info("draw %d: %s, timeout %d, %d bursts, %d SLIPPED, absent %d, verdicts given up %d, count "
                      "started again %d", number, info, timeout, len(expected.bursts), verdicts.count(sm.SLIPPED),
                      expected.absent, len(model.given_up), len(model.waited_keys))
        given_up += len(model.given_up)
        key = (info["kind"], min(info["gap"]) > 600 if info["kind"] == "both" else info["gap"] > 600)
        kinds[key] = kinds.get(key, 0) + 1
        errors += [f"draw {number} ({info['kind']} on path {info['path']}): {text}" for text in found]
    dut._log.info("blockages drawn (kind, gap over 600 cycles): %s, verdicts given up %d", kinds, given_up)
    if not given_up:
        errors.append("stimulus: no verdict was given up in any draw")
    finish(dut, errors)
