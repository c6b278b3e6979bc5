import math
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import reacq_bench as rb
from reacq_bench import (ACQ_TRACK, BURST_OVERHEAD, CTRL, FCW_PER_RS, PSK8, QPSK, ROLLOFF_CODES, SEARCH, SEARCH_WARM,
                         STRESS_DRIFT_FCW, TARGET_SYMBOLS, Gap, Layout, add_variant, burst_position, drift_errors,
                         entry_text, load_stream, open_run, pass_gap, payload_start, read_entry, signed32,
                         store_address)
from reacq_cases import SPARSE_CYCLES, STRESS_LEARN_SYMBOLS

SEED = cocotb.RANDOM_SEED
WARM_UP = 2600  # symbols of BPSK and QPSK bursts for the cold acquisition
CARRIER_LOCK = 0x034
CARRIER_LOCK_RESET = 0x2000_8104
CARRIER_LOCK_DROP = 0x7FFF_1104  # threshold just under 1.0, lock left after one window
CARRIER_LOCK_LOOSE = 0x0000_8104  # threshold 0, any window with a mean cos(M e) of 0 or more
ACQ_BLOCKED = 5
FAST_STORE = (4, 1, 3)  # an update every 16 ticks, 16 symbols at 1 Msym/s


# PATH LAYOUT
LAYOUT = Layout()
SKEW_SYMBOLS = 48


def make_stream(seed, modulation, gaps, **args):
    """Stimulus at 1 Msym/s ticks with the nominal drift unless args give another."""
    for gap in gaps:
        gap.skew = LAYOUT.skew
    args.setdefault("rate_msym", 1)
    args.setdefault("warm_up_symbols", WARM_UP)
    return rb.build_stream(seed, modulation, 0.20, gaps, paths=LAYOUT.paths, **args)


async def start(dut, stream, seed, store=None, sparse_cycles=1):
    bench, registers = await open_run(dut, seed, 0.20, paths=LAYOUT.paths, sparse_cycles=sparse_cycles, store=store,
                                      stream=stream)
    load_stream(bench, stream)
    learn = stream.sample(payload_start(stream.schedule, stream.first_checked))
    await bench.wait_position(learn, 4 * learn + 100_000, "end of the warm-up")
    assert await registers.write(SEARCH, SEARCH_WARM) == 0
    return bench, registers


def paths():
    return list(range(LAYOUT.paths))


def unchanged_errors(what, before, after, path, entry=0):
    """Frequency, drift and timing rate of an entry as they were."""
    errors = []
    for name, index, shift in (("frequency", 0, 0), ("drift", 1, 0), ("timing rate", 3, 12)):
        if before[index] >> shift != after[index] >> shift:
            errors.append(f"{what}: path {path} entry {entry} {name} changed, before {entry_text(before)}, after "
                          f"{entry_text(after)}")
    return errors


async def wait_symbol(bench, stream, symbol, what):
    sample = stream.sample(symbol)
    await bench.wait_position(sample, 4 * (sample - bench.position) + 200_000, what)


@dataclass
class Seen:
    cycles: int = 0
    both_locks: int = 0
    carrier_low: int = 0
    carrier_low_count: int | None = None  # tick count in the first cycle with the carrier lock bit low
    carrier_low_count_new: bool = False  # the count moved in that cycle
    frame_lock: int = 0
    unblocked: int = 0


async def watch_status(bench, watched, seen, until, since=0):
    """Count per cycle from sample since on, on each watched path, the cycles out of the blocked
    state and among them those with both locks, with carrier lock low and with frame lock, until
    until() holds. The block's tick count in a cycle is the number of ticks driven before it."""
    count = None
    while not until():
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        last_count, count = count, bench.ticks - int(bench.dut.time_tick_i.value)
        if bench.position < since:
            continue
        for path in watched:
            status = bench.status_layout.unpack(int(bench.path(path).path_stat_status_o.value))
            record = seen[path]
            record.cycles += 1
            if status["state"] == ACQ_BLOCKED:
                continue
            record.unblocked += 1
            record.both_locks += bool(status["timing_lock"] and status["carrier_lock"])
            record.carrier_low += not status["carrier_lock"]
            if not status["carrier_lock"] and record.carrier_low_count is None:
                record.carrier_low_count = count
                record.carrier_low_count_new = count != last_count
            record.frame_lock += bool(status["frame_lock"])


def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# WRONG LINE
WRONG_LINE_RS = -1 / 8  # loop offset from the carrier on the neighbouring line of the eighth power
WRONG_LINE_TOLERANCE_RS = 1 / 64
WRONG_LINE_INTERVALS = 16  # store update intervals that the hold on the wrong line must span
WRONG_LINE_WATCH_SYMBOLS = 4000  # from the later return
LINE_TIMER_MARGIN = 64  # samples from the end of W to the first cycle that shows the path off its line
# samples from a line found to the end of its first line check block (128 left out, 4,096 summed)
CHECK_SAMPLES = 128 + 4096
CHECK_LATENCY = 128  # samples from the end of a check block to the first cycle off the line, at most
ACQ_SETTLING = 3
PSK8_ORDER_INFO = 1 | 1 << (1 + PSK8)  # valid, order set 8PSK only


def wrong_line_entry(stream, gap, written):
    """Entry writes at the end of the gap: each path's prediction lies Rs/8 below its carrier at the
    return, with the channel's drift and the order set 8PSK. The write stamps the entry, so its age
    at the return is the eight ticks from the pause. written takes the entry as read back."""

    async def write(registers):
        for path in paths():
            back = stream.sample(gap.block_symbols(path)[1], path)
            fcw = round(stream.channel_fcw(back, path) + WRONG_LINE_RS * FCW_PER_RS)
            values = {0: fcw & 0xFFFFFFFF, 1: round(stream.drift_fcw * 2**16) & 0xFFFFFFFF, 3: PSK8_ORDER_INFO}
            for word, value in values.items():
                assert await registers.write(store_address(path, 0, word), value) == 0, "offset store write refused"
            written[path] = await read_entry(registers, path)
            read = {word: written[path][word] & (0xF if word == 3 else 0xFFFFFFFF) for word in values}
            assert read == values, f"path {path}: entry written as {values}, read back as {read}"
    return write


def line_timer_samples(stream, gap, path):
    """W of the first line after the return in samples, with no line-timer exit since the frame lock
    before the gap: 2,048 samples, or more when the longest header spacing of the bursts up to the
    gap's, plus 512 samples, is longer."""
    schedule = stream.schedule
    starts = [stream.sample(symbol, path) for symbol in schedule.burst_start[:burst_position(schedule, gap.frame) + 1]]
    spacing = max(later - earlier for earlier, later in zip(starts, starts[1:]))
    return max(2048, spacing + 512)


@dataclass
class Line:
    found: int | None = None  # sample of the warm line found after the return
    carried_fall: int | None = None  # sample at which the frame lock from before the gap fell
    entered: bool = False  # settling or tracking seen since found
    leave: int | None = None  # first sample out of settling and tracking once entered
    leave_state: int | None = None
    hold_start: tuple | None = None  # present hold on the wrong line: (sample, ticks)
    longest: tuple = (0, 0, None)  # longest hold: (samples, ticks, first sample)
    wrong_frame_lock: int = 0  # cycles with frame lock and the loop on the wrong line, once the carried one fell
    offset: float | None = None  # loop offset from the carrier in the last cycle, Rs
    events: list = field(default_factory=list)  # (sample, text) of the path's changes from the return on
    last: tuple | None = None

    def timer_start(self):
        return max(self.found, self.carried_fall if self.carried_fall is not None else self.found)


async def watch_wrong_line(bench, stream, returns, lines, end):
    """Per cycle from each path's return up to sample end: the first line after the return and the
    longest hold on it in tracking with both locks and the loop's total frequency (FCW plus
    integrator) within the tolerance of the line Rs/8 below the carrier, the sample at which the path
    leaves it, and frame lock with the loop on the wrong line at any time. The frame lock from before
    the gap may still show in the first symbols and counts only once it has fallen."""
    shifts = {name: shift for name, shift, _, _ in bench.status_layout.offsets()}
    carriers = {path: stream.channel_fcw(back, path) for path, back in returns.items()}
    while bench.position < end:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        for path, back in returns.items():
            if bench.position < back:
                continue
            line = lines[path]
            sample = bench.position
            word = int(bench.status_handles[path].value)
            state, timing, carrier = bench.status_fields(path)
            total = signed32(word >> shifts["fcw"]) + signed32(word >> shifts["integrator"])
            frame_lock = word >> shifts["frame_lock"] & 1
            line.offset = signed32(round(total - carriers[path])) / FCW_PER_RS
            on_wrong_line = abs(line.offset - WRONG_LINE_RS) <= WRONG_LINE_TOLERANCE_RS

            # trace of the path
            found = int(bench.done_handles[path].value) and int(bench.found_handles[path].value)
            now = (state, timing, carrier, frame_lock)
            if now != line.last or found:
                line.events.append((sample, f"state {state} timing lock {timing} carrier lock {carrier} frame lock "
                                    f"{frame_lock}{', line found' if found else ''}, loop {line.offset:+.5f} Rs"))
            line.last = now

            if line.carried_fall is None and not frame_lock:
                line.carried_fall = sample
            if frame_lock and on_wrong_line and line.carried_fall is not None:
                line.wrong_frame_lock += 1

            # first line after the return
            if line.found is None:
                if found:
                    line.found = sample
                continue
            if line.leave is not None:
                continue
            settled = state in (ACQ_SETTLING, ACQ_TRACK)
            line.entered = line.entered or settled
            if line.entered and not settled:
                line.leave, line.leave_state = sample, state
                line.hold_start = None
                continue
            if state == ACQ_TRACK and timing and carrier and on_wrong_line:
                if line.hold_start is None:
                    line.hold_start = (sample, bench.ticks)
                held = (sample - line.hold_start[0], bench.ticks - line.hold_start[1], line.hold_start[0])
                if held[0] > line.longest[0]:
                    line.longest = held
            else:
                line.hold_start = None


async def poll_entries(bench, registers, end, changes):
    """Each path's entry read over and over up to sample end, each new value kept with the sample at
    which its read ended. The four words are read one by one, so a write can land between them. A
    value counts once two reads in a row agree."""
    last = {}
    while bench.position < end:
        for path in paths():
            words, previous = await read_entry(registers, path), None
            while words != previous:
                words, previous = await read_entry(registers, path), words
            if words != last.get(path):
                changes[path].append((bench.position, words))
                last[path] = words


@cocotb.test()
async def trust_wrong_line(dut):
    """8PSK at 20 dB. At the end of a 10 ms blockage software writes each path's entry Rs/8 below its
    carrier, with the channel's drift and order set 8PSK, so the warm search with M = 8 finds the
    neighbouring line of the eighth power at the prediction and the loops lock Rs/8 off the
    carrier, where no UW is ever accepted.

    The path may hold such a line without frame lock only until the line check judges it (Line
    timer), so the case no longer asks for a long hold. It asks that the path track the wrong line
    with both locks over at least 16 store update intervals (an update every 16 ticks, one tick a
    symbol) and that no update writes the entry before the path leaves the line. The path must leave
    it W after the warm line found or the fall of the frame lock from before the gap, give or take a
    64-sample margin, when its carrier lock is not yet steady then, and otherwise at the first line
    check verdict, 4,224 samples after the line found. The steady lock is not seen from outside, so
    either is taken while W ends first, and the verdict alone once it ends later. W is 2,048 samples
    or the longest header spacing before the gap plus 512 samples. After that the
    path may find the carrier and learn, and every value then written must lie on the carrier.
    What the case can no longer show is that trust stays shut over a wrong-line lock of thousands
    of symbols, nor over the alpha-beta steps that such a lock would give with the reset STORE."""
    seed = SEED + 61
    gap = Gap(0.01)
    stream = make_stream(seed, PSK8, [gap], esn0_db=20.0, learn_symbols=1200, after_symbols=4400,
                         noise_blockage=False, phase_gap_ticks=None)
    bench, registers = await start(dut, stream, seed, store=FAST_STORE)
    written = {}
    lines = {path: Line() for path in paths()}
    changes = {path: [] for path in paths()}
    returns = {path: stream.sample(gap.block_symbols(path)[1], path) for path in paths()}
    end = max(returns.values()) + 4 * WRONG_LINE_WATCH_SYMBOLS
    watcher = cocotb.start_soon(watch_wrong_line(bench, stream, returns, lines, end))

    async def write_and_poll(registers):
        await wrong_line_entry(stream, gap, written)(registers)
        cocotb.start_soon(poll_entries(bench, registers, end, changes))

    errors = await pass_gap(dut, bench, registers, stream, gap, before_return=write_and_poll)
    await watcher
    interval = 1 << FAST_STORE[0]
    for path in paths():
        line = lines[path]
        back = returns[path]
        carrier = stream.channel_fcw(back, path)
        after = await read_entry(registers, path)
        window = line_timer_samples(stream, gap, path)
        held, ticks, held_from = line.longest
        dut._log.info("path %d: entry written %s, at the end %s; prediction %+.6f Rs from the carrier", path,
                      entry_text(written[path]), entry_text(after), gap.prediction_error.get(path, float("nan")))
        for sample, text in line.events[:40]:
            dut._log.info("path %d: %.2f symbols after the return: %s", path, (sample - back) / 4, text)
        for sample, words in changes[path][:8]:
            dut._log.info("path %d: entry read %.2f symbols after the return: %s", path, (sample - back) / 4,
                          entry_text(words))
        if line.found is None:
            errors.append(f"path {path}: no line found after the return")
            continue
        start_count = line.timer_start()
        dut._log.info("path %d: line found %.2f symbols after the return, frame lock from before the gap fell at "
                      "%s, line left at %s in state %s, W %d samples; longest hold on the wrong line %.2f symbols "
                      "from %s, %d ticks (%d update intervals); loop %+.5f Rs from the carrier at the end", path,
                      (line.found - back) / 4, line.carried_fall and (line.carried_fall - back) / 4,
                      line.leave and (line.leave - back) / 4, line.leave_state, window, held / 4,
                      held_from and (held_from - back) / 4, ticks, ticks // interval, line.offset)
        if ticks < WRONG_LINE_INTERVALS * interval:
            errors.append(f"path {path}: no lock on the wrong line to test, longest hold {held / 4:.2f} symbols and "
                          f"{ticks} ticks against {WRONG_LINE_INTERVALS} update intervals of {interval} ticks")
        if line.leave is None:
            errors.append(f"path {path}: still on the line found {(line.found - back) / 4:.2f} symbols after the "
                          f"return at the end of the watch, W {window} samples")
        else:
            at_window = abs(line.leave - start_count - window) <= LINE_TIMER_MARGIN
            at_verdict = -LINE_TIMER_MARGIN <= line.leave - line.found - CHECK_SAMPLES <= CHECK_LATENCY
            if not (at_verdict or (at_window and start_count + window < line.found + CHECK_SAMPLES)):
                errors.append(f"path {path}: line left {line.leave - start_count} samples after the count started "
                              f"and {line.leave - line.found} after the line found, W {window} samples, the first "
                              f"check verdict {CHECK_SAMPLES} samples after the line found, margin "
                              f"{LINE_TIMER_MARGIN}")
        left = line.leave if line.leave is not None else end
        for sample, words in changes[path][1:]:
            if sample < left:
                errors.append(f"lock on the wrong line: path {path} entry written {(sample - back) / 4:.2f} symbols "
                              f"after the return, before the line was left, as {entry_text(words)}, written "
                              f"{entry_text(written[path])}")
            offset = signed32(round(signed32(words[0]) - carrier)) / FCW_PER_RS
            if abs(offset) > WRONG_LINE_TOLERANCE_RS:
                errors.append(f"path {path}: entry written {(sample - back) / 4:.2f} symbols after the return "
                              f"{offset:+.5f} Rs from the carrier, {entry_text(words)}")
        if not changes[path] or changes[path][0][1] != written[path]:
            errors.append(f"path {path}: first entry read after the write is not the written one")
        if line.wrong_frame_lock:
            errors.append(f"path {path}: frame lock in {line.wrong_frame_lock} cycles with the loop Rs/8 off the "
                          "carrier")
    report(dut, errors)


# FALSE LOCK ON NOISE AT A TUNNEL MOUTH
NOISE_RETURN_SYMBOLS = 1000


@cocotb.test()
async def trust_noise_at_tunnel_mouth(dut):
    """QPSK at 12 dB. A 10 ms dead blockage ends in 1,000 symbols of noise alone, raised to the level
    of signal plus noise so that the detector lets the path return, then 10 ms more of dead input
    before the signal comes back. The carrier lock threshold is 0 over the noise, so that the loops
    lock on it for at least one update interval. The entry keeps its frequency, drift and rate up
    to the real return."""
    seed = SEED + 62
    first, second = Gap(0.01), Gap(0.01)
    stream = make_stream(seed, QPSK, [first, second], esn0_db=12.0, learn_symbols=1200, after_symbols=1600,
                         noise_blockage=False, phase_gap_ticks=None)
    second.block_symbol = first.return_symbol + NOISE_RETURN_SYMBOLS
    second.pause_symbol = second.block_symbol + 128
    second.return_symbol = second.pause_symbol + 8
    # noise alone at the power of signal plus noise
    noise = rb.SAMPLES_PER_SYMBOL / 10 ** (stream.channel_args["esn0_db"] / 10)
    level = 10 * math.log10((1 + noise) / noise)
    # the noise lasts until the later path's second blockage
    stream.stretches.append((first.return_symbol, NOISE_RETURN_SYMBOLS + LAYOUT.skew, dict(noise_db=level)))
    bench, registers = await start(dut, stream, seed, store=FAST_STORE)
    seen = {path: Seen() for path in paths()}
    noise_end = stream.sample(second.block_symbol)
    bench.watch[noise_end] = None
    watcher = cocotb.start_soon(watch_status(bench, paths(), seen, lambda: bench.position >= noise_end,
                                             since=stream.sample(first.return_symbol)))


    async def loosen(registers):
        assert await registers.write(CARRIER_LOCK, CARRIER_LOCK_LOOSE) == 0

    # the second blockage comes before an alternating search would end, and this entry holds QPSK only
    errors = await pass_gap(dut, bench, registers, stream, first, limit_symbols=300, before_return=loosen,
                            count_after=NOISE_RETURN_SYMBOLS - 100)
    await watcher
    assert await registers.write(CARRIER_LOCK, CARRIER_LOCK_RESET) == 0
    errors += await pass_gap(dut, bench, registers, stream, second)
    for path in paths():
        record = seen[path]
        dut._log.info("path %d over the noise: out of blockage in %d of %d cycles, both locks in %d of them, frame "
                      "lock (flywheel) in %d", path, record.unblocked, record.cycles, record.both_locks,
                      record.frame_lock)
        errors += unchanged_errors("return onto noise", first.stored[path], second.stored[path], path)
        if not record.unblocked:
            errors.append(f"path {path}: never left the blockage over the noise, nothing to test")
        if record.both_locks < 4 * 16:
            errors.append(f"path {path}: both locks on the noise in only {record.both_locks} cycles, less than one "
                          "update interval, so the case was not reached")
    report(dut, errors)


# LOCK DROP BETWEEN UPDATE TICKS
@cocotb.test()
async def trust_lock_drop(dut):
    """QPSK at 12 dB, an update every 128 ticks (128 symbols). 64 symbols after a header the carrier
    lock detector is made to leave lock for about one 32-symbol window (threshold raised with one
    window to leave), and it relocks on the next window. The entry was being updated before the
    drop, and it keeps its frequency, drift and rate from the fall of the lock up to the next UW.
    The lock falls up to two windows after the register write, and an update whose interval ended
    before the fall is a trusted one, so the check starts at the fall. An update is written only if
    the lock bits are still set in the first cycle in which the tick count holds the tick that ends
    its interval, and that count is its stamp. A write is therefore late if its stamp is above the
    count in the first cycle with the carrier lock bit low, or equal to it when the count moved in
    that very cycle."""
    seed = SEED + 63
    stream = make_stream(seed, QPSK, [], esn0_db=12.0, learn_symbols=6000, noise_blockage=False,
                         phase_gap_ticks=None)
    bench, registers = await start(dut, stream, seed, store=(7, 1, 3))
    schedule = stream.schedule
    errors = []
    position = burst_position(schedule, stream.first_checked + 4)
    drop = schedule.burst_start[position] + BURST_OVERHEAD + 64
    next_uw = schedule.burst_start[position + 1]
    if next_uw - drop < 512:
        errors.append(f"stimulus: only {next_uw - drop} symbols from the drop to the next UW")
    await wait_symbol(bench, stream, drop - 600, "600 symbols before the drop")
    earlier = {path: await read_entry(registers, path) for path in paths()}
    await wait_symbol(bench, stream, drop, "the drop")
    before = {path: await read_entry(registers, path) for path in paths()}
    seen = {path: Seen() for path in paths()}
    assert await registers.write(CARRIER_LOCK, CARRIER_LOCK_DROP) == 0
    dropped_by = bench.position + 4 * 160
    await watch_status(bench, paths(), seen,
                       lambda: all(seen[p].carrier_low for p in paths()) or bench.position >= dropped_by)
    assert await registers.write(CARRIER_LOCK, CARRIER_LOCK_RESET) == 0
    await wait_symbol(bench, stream, next_uw - 16, "16 symbols before the next UW")
    for path in paths():
        after = await read_entry(registers, path)
        if earlier[path][2] == before[path][2]:
            errors.append(f"path {path}: the entry was not written in the 600 symbols before the drop, so the drop "
                          "shows nothing")
        if not seen[path].carrier_low:
            errors.append(f"path {path}: the carrier lock never dropped")
        fall = seen[path].carrier_low_count
        if fall is not None and after[2] != before[path][2]:
            moved = seen[path].carrier_low_count_new
            fell_at = f"tick count {fall}{', in the cycle the count moved' if moved else ''}"
            if after[2] > fall or (after[2] == fall and moved):
                errors.append(f"lock drop: path {path} entry 0 written with stamp {after[2]}, but the carrier lock "
                              f"bit read 0 at {fell_at}: before {entry_text(before[path])}, after "
                              f"{entry_text(after)}")
            else:
                dut._log.info("path %d: update stamped %d, before the carrier lock bit read 0 at %s", path,
                              after[2], fell_at)
        else:
            errors += unchanged_errors("lock drop", before[path], after, path)
        dut._log.info("path %d: stamps %d, %d before the drop and %d before the next UW, %d symbols after it, "
                      "carrier lock bit first 0 at tick count %s%s", path, earlier[path][2], before[path][2],
                      after[2], next_uw - drop, fall, " (the count moved in that cycle)"
                      if seen[path].carrier_low_count_new else "")
    report(dut, errors)


# CARRIER CHANGE WITHOUT A GAP
CHANGE_STEP_RS = 0.002
OTHER_ENTRY = 5


@cocotb.test()
async def trust_carrier_change(dut):
    """QPSK at 12 dB, tracking carrier 0. Software preloads entry 5 with a carrier 0.002 Rs higher,
    and in mid-burst selects it while the channel moves onto that carrier, with no gap. Entry 0 keeps
    its frequency, drift and rate, and entry 5 is written on the new carrier after the restart."""
    seed = SEED + 64
    stream = make_stream(seed, QPSK, [], esn0_db=12.0, learn_symbols=6000, noise_blockage=False,
                         phase_gap_ticks=None)
    schedule = stream.schedule
    change = payload_start(schedule, stream.first_checked + 3) + 100
    stream.frequency_steps.append((change, CHANGE_STEP_RS))
    bench, registers = await start(dut, stream, seed, store=FAST_STORE)
    errors = []
    other = round((stream.base_frequency + CHANGE_STEP_RS) * FCW_PER_RS)
    for path in paths():
        for word, value in ((0, other), (1, 0), (3, 1 | 1 << (1 + QPSK))):
            assert await registers.write(store_address(path, OTHER_ENTRY, word), value & 0xFFFFFFFF) == 0
    await wait_symbol(bench, stream, change, "the carrier change")
    assert await registers.write(CTRL, 1 | OTHER_ENTRY << 4 | ROLLOFF_CODES[0.20] << 8 | 2 << 12) == 0
    before = {path: await read_entry(registers, path) for path in paths()}
    preload = {path: await read_entry(registers, path, OTHER_ENTRY) for path in paths()}
    await wait_symbol(bench, stream, change + 3000, "3,000 symbols after the change")
    for path in paths():
        after = await read_entry(registers, path)
        errors += unchanged_errors("carrier change", before[path], after, path)
        selected = await read_entry(registers, path, OTHER_ENTRY)
        carrier = stream.channel_fcw(bench.position, path)
        dut._log.info("path %d: entry 0 %s; entry 5 %s, channel %.0f FCW", path, entry_text(after),
                      entry_text(selected), carrier)
        if selected[2] == preload[path][2]:
            errors.append(f"path {path}: entry {OTHER_ENTRY} was not written in the 3,000 symbols after the change")
        elif abs(signed32(round(signed32(selected[0]) - carrier))) > 0.0005 * FCW_PER_RS:
            errors.append(f"path {path}: entry {OTHER_ENTRY} holds {signed32(selected[0])} FCW, the carrier is at "
                          f"{carrier:.0f}")
    report(dut, errors)


# LONG GAPS CLOSE TOGETHER
def warm_lock_errors(gap):
    errors = []
    for path in sorted(gap.path_counters):
        if not gap.blocks(path, LAYOUT.paths):
            continue
        warm, cold, _ = gap.path_counters[path]
        if warm != 1 or cold != 0:
            errors.append(f"{gap.seconds} s gap, path {path}: {warm} warm and {cold} cold acquisitions, expected one "
                          "warm")
        symbols = gap.lock_symbols.get(path)
        if symbols is None or symbols > TARGET_SYMBOLS:
            errors.append(f"{gap.seconds} s gap, path {path}: both locks after {symbols} symbols, target "
                          f"{TARGET_SYMBOLS}")
    return errors


STATE_NAMES = ("idle", "cold", "warm", "settle", "track", "blocked")
RETURN_LOG_SYMBOLS = 700


async def log_return(bench, stream, gap, watched):
    """Log, per watched path, every change of state, locks and FCW and every search result from 64
    symbols before its own return to RETURN_LOG_SYMBOLS after the last one, in symbols from the
    path's return."""
    returns = {path: stream.sample(gap.block_symbols(path)[1], path) for path in watched}
    first = min(returns.values()) - 4 * 64
    end = max(returns.values()) + 4 * RETURN_LOG_SYMBOLS
    while bench.position < first:
        await bench.wait_cycles(64)
    last = {}
    while bench.position < end:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        for path in watched:
            unit = bench.path(path)
            status = bench.status_layout.unpack(int(unit.path_stat_status_o.value))
            symbol = (bench.position - returns[path]) / 4
            if int(unit.search_acq_done.value):
                bench.dut._log.info("%g s gap, path %d, symbol %+.1f: search done, found %d, offset %d FCW",
                                    gap.seconds, path, symbol, int(unit.search_acq_found.value),
                                    signed32(int(unit.search_acq_offset.value)))
            key = (status["state"], status["timing_lock"], status["carrier_lock"], status["frame_lock"],
                   status["fcw"])
            if key == last.get(path):
                continue
            last[path] = key
            state = STATE_NAMES[key[0]] if key[0] < len(STATE_NAMES) else str(key[0])
            carrier = stream.channel_fcw(bench.position, path)
            total = signed32(status["fcw"] + status["integrator"])
            bench.dut._log.info("%g s gap, path %d, symbol %+.1f: %s, timing lock %d, carrier lock %d, frame lock "
                                "%d, FCW %d, FCW plus integrator %+.0f from the channel", gap.seconds, path, symbol,
                                state, key[1], key[2], key[3], signed32(status["fcw"]),
                                signed32(round(total - carrier)))


async def long_gaps(dut, seed, spacing_symbols, stress, seconds=2.0, aged=False):
    """Two blockages of the given length at 1 Msym/s, the second starting spacing_symbols after the
    first return, with the noise through the gaps and a random timing phase after each. Both returns
    are one warm acquisition with both locks within 256 symbols, and under the stress drift the
    stored drift is within its bound before each gap. aged requires the entry to be unwritten
    between the gaps, so that it ages over both."""
    gaps = [Gap(seconds), Gap(seconds)]
    args = dict(drift_fcw=STRESS_DRIFT_FCW, learn_symbols=STRESS_LEARN_SYMBOLS) if stress else {}
    stream = make_stream(seed, QPSK, gaps, esn0_db=rb.ESN0_DB[QPSK], after_symbols=[spacing_symbols + 2000, 1600],
                         **args)
    first, second = gaps
    second.block_symbol = first.return_symbol + spacing_symbols
    second.pause_symbol = second.block_symbol + 128
    second.return_symbol = second.pause_symbol + 8
    bench, registers = await start(dut, stream, seed, sparse_cycles=SPARSE_CYCLES[1])
    errors = []
    for gap in gaps:
        watched = [path for path in paths() if gap.blocks(path, LAYOUT.paths)]
        logger = cocotb.start_soon(log_return(bench, stream, gap, watched))
        errors += await pass_gap(dut, bench, registers, stream, gap)
        if not logger.done():
            logger.cancel()
        for path in watched:
            dut._log.info("%g s gap, path %d: entry before the gap %s, prediction error %s Rs, both locks after "
                          "%s symbols", gap.seconds, path, entry_text(gap.stored[path]),
                          gap.prediction_error.get(path), gap.lock_symbols.get(path))
        if stress:
            errors += drift_errors(gap, [path for path in paths() if gap.blocks(path, LAYOUT.paths)])
    for gap in gaps:
        errors += warm_lock_errors(gap)
    if aged:
        for path in [path for path in paths() if second.blocks(path, LAYOUT.paths)]:
            if path in first.stored and first.stored[path] != second.stored[path]:
                errors.append(f"path {path}: entry written between the gaps, {entry_text(first.stored[path])} "
                              f"before the first and {entry_text(second.stored[path])} before the second")
    report(dut, errors)


@cocotb.test()
async def trust_second_gap_after_30ms(dut):
    """A 2 s blockage, 30 ms of traffic at 1 Msym/s after the return, and a second 2 s blockage,
    with the nominal drift: the second return resumes warm."""
    await long_gaps(dut, SEED + 65, 30_000, stress=False)


@cocotb.test()
async def trust_two_long_gaps_stress(dut):
    """Two 2 s blockages 200 ms apart at 1 Msym/s under the stress drift: both returns resume warm
    and the stored drift is within its bound before each."""
    await long_gaps(dut, SEED + 66, 200_000, stress=True)


@cocotb.test()
async def trust_two_tunnels_20ms(dut):
    """Two 1.5 s blockages 20 ms apart at 1 Msym/s with the nominal drift: both returns resume warm.
    Whether the entry is written between them depends on when the first UW comes."""
    await long_gaps(dut, SEED + 67, 20_000, stress=False, seconds=1.5)


@cocotb.test()
async def trust_two_tunnels_unwritten(dut):
    """Two 1.5 s blockages at 1 Msym/s, the second 1,500 symbols after the first return, before any
    trusted write, so the entry is about 3 s old at the second return: both returns resume warm,
    because the error bound at that age is still below half the window."""
    await long_gaps(dut, SEED + 68, 1500, stress=False, seconds=1.5, aged=True)


# DIVERSITY BUILD
TESTS = ["trust_wrong_line", "trust_noise_at_tunnel_mouth", "trust_lock_drop", "trust_carrier_change",
         "trust_second_gap_after_30ms", "trust_two_long_gaps_stress", "trust_two_tunnels_20ms",
         "trust_two_tunnels_unwritten"]


for _name in TESTS:
    add_variant(globals(), _name, Layout(2, SKEW_SYMBOLS), "staggered",
                f"path 1 blocked {SKEW_SYMBOLS} symbols after path 0")
