from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from bdm_bench import (Bench, RegisterAccess, build_paths, check_reports, decode_report, decoder_counter_errors,
                       log_status, log_summary, make_stimulus)
from model.bglmodel import channel as chm
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

QPSK, PSK8 = tx.MOD_QPSK, tx.MOD_8PSK

# REGISTERS
CTRL = 0x008
COMMAND = 0x00C
SEARCH = 0x018
PATH_BASE = 0x100
PATH_STRIDE = 0x40
PATH_FCW = 0x04
PATH_INTEGRATOR = 0x08
PATH_BURSTS = 0x20
RETRY = 0x04C

CTRL_M8 = 0x3201  # enable, roll-off 0.20, M_acq = 8
SEARCH_ONE_FRAME = 0x0200_0001
SEARCH_TWO_FRAMES = 0x0200_0002
SEARCH_RESET = 0x0200_0010
COMMAND_RESTART = 0x1

TICK_CYCLES = 40
SAMPLES_PER_SYMBOL = 4
FCW_PER_RS = 2.0**30
ON_CARRIER_RS = 1e-3
COLD_BUDGET = 2048

# Rule of the line timer: W = 512 x 2^k symbols, k at most 6, and at least the longest UW spacing seen
# in frame lock plus 128. A line with both locks and a steady carrier lock waits for the first verdict
# of the line check (a block of 1,024 symbols) and, once the verdict puts it on the carrier, is held
# for HOLD symbols: the longest UW spacing (UW, header, 2,040 bytes of BPSK), the next UW and header
# and 128 symbols.
LINE_BASE = 512
LINE_EXITS_MAX = 6
LINE_SPACING_MARGIN = 128
CHECK_SYMBOLS = 1024
HOLD = tx.UW_LENGTH + tx.HEADER_SYMBOLS + 8 * 2040 + tx.UW_LENGTH + tx.HEADER_SYMBOLS + 128
# polls are up to about 30 symbols late on each side
POLL_MARGIN = 64

# RS(60,48), m = 1, D = 2
CODE_60 = tx.Code(60, 12, 1, 2)

CHANNEL = dict(rolloff=0.20, clock_ppm=0.0, level=400.0)


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


@dataclass
class Poll:
    sample: int
    state: int
    fcw: int
    integrator: int
    bursts: int

    @property
    def acquisition(self):
        return self.state & 7

    @property
    def locked(self):
        """Both locks in settling or tracking; the lock bits can stay set into a new search."""
        return self.acquisition in (3, 4) and self.state >> 4 & 3 == 3

    @property
    def timing_lock(self):
        return self.state >> 4 & 1

    @property
    def carrier_lock(self):
        return self.state >> 5 & 1

    @property
    def frame_lock(self):
        return self.state >> 6 & 1

    @property
    def total_rs(self):
        return (self.fcw + self.integrator) / FCW_PER_RS

    def describe(self):
        return (f"symbol {self.sample / SAMPLES_PER_SYMBOL:.0f}: PATH_STATE {self.state:#06x}, PATH_FCW "
                f"{self.fcw / FCW_PER_RS:+.4f} Rs, total {self.total_rs:+.5f} Rs")


class PathWatch:
    """PATH_STATE, PATH_FCW, PATH_INTEGRATOR and the bursts counter of every path, polled with the sample count."""

    def __init__(self, bench, registers, period=64):
        self.bench = bench
        self.registers = registers
        self.period = period
        self.polls = {path: [] for path in range(bench.paths)}
        self.restarts = []  # samples of COMMAND[0] writes
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        read = self.registers.read
        while True:
            for path, polls in self.polls.items():
                base = PATH_BASE + PATH_STRIDE * path
                state, _ = await read(base)
                fcw, _ = await read(base + PATH_FCW)
                integrator, _ = await read(base + PATH_INTEGRATOR)
                bursts, _ = await read(base + PATH_BURSTS)
                poll = Poll(self.bench.position, state, signed32(fcw), signed32(integrator), bursts)
                if not polls or polls[-1].state & 0x7F != state & 0x7F or polls[-1].fcw != poll.fcw:
                    self.bench.dut._log.info("path %d %s", path, poll.describe())
                polls.append(poll)
            await self.bench.wait_cycles(self.period)

    async def restart(self):
        self.restarts.append(self.bench.position)
        assert await self.registers.write(COMMAND, COMMAND_RESTART) == 0, "COMMAND write refused"


# CHECKS
def line_hold_errors(polls, longest_spacing, restarts=(), label=""):
    """Rule of the line timer as seen in the registers: no line is kept in settling or tracking without
    frame lock and without both locks past W, and none with both locks past the hold.

    The count starts at a line taken (search result or other-line retry) or a frame lock fall. k counts
    the lines left without frame lock since the last frame lock or COMMAND[0] restart. A change of PATH_FCW
    in settling or tracking is the retry onto the other line. The steady lock and the check verdict are not
    seen in the registers, so a line with both locks may take the later of W and the first check block
    before its hold starts, and the hold and W both count from the start of the latest run of both locks
    or its end. Each hold past its limit is reported once, with its end.

    A line that had frame lock and has no carrier lock is re-seeded on its record every W (k = 0), which
    moves PATH_FCW only at the first re-seed, and never retries the other line. It is re-seeded while the
    timing lock is clear, and is left at most 2 W after the start of a run of the timing lock: a re-seed
    within W of it, then W.
    """
    errors = []
    start = None
    lock_start = None  # first poll of the present run of both locks on this line
    lock_end = None  # first poll after the latest run of both locks on this line
    late = None  # (start poll, limit, k) of a hold past its limit
    exits = 0
    spacing = 0
    framed = False  # frame lock seen on the present line
    timing_start = None  # first poll of the present run of the timing lock alone on a framed line
    previous = None
    restarts = sorted(restarts)

    def close(end):
        first, limit, k = late
        held = symbols(end.sample - first.sample)
        errors.append(f"{label}line kept without frame lock for {held:.0f} symbols against {limit} (k = {k}), "
                      f"from {first.describe()} to {end.describe()}")

    for poll in polls:
        if previous is not None and any(previous.sample < r <= poll.sample for r in restarts):
            exits = 0
        on_line = poll.acquisition in (3, 4)
        was_on_line = previous is not None and previous.acquisition in (3, 4)
        retried = on_line and was_on_line and poll.fcw != previous.fcw and not framed
        ended = poll.frame_lock or not on_line or retried
        if late is not None and ended:
            close(poll)
            late = None
        if poll.frame_lock:
            exits = 0
            spacing = longest_spacing
            framed = True
            start = lock_start = lock_end = timing_start = None
        elif on_line and framed and not poll.carrier_lock:
            # the count starts again when the carrier lock is back
            start = lock_start = lock_end = None
            if not poll.timing_lock:
                timing_start = None
            else:
                timing_start = timing_start or poll
                if late is None and symbols(poll.sample - timing_start.sample) > 2 * LINE_BASE + POLL_MARGIN:
                    late = (timing_start, 2 * LINE_BASE, 0)
        elif on_line:
            timing_start = None
            if retried and not previous.frame_lock:
                exits += 1
            if start is None or not was_on_line or retried:
                start = poll
                lock_start = lock_end = None
            if poll.locked and lock_start is None:
                lock_start = poll
            elif not poll.locked and lock_start is not None:
                lock_start, lock_end = None, poll
            limit = max(LINE_BASE << min(exits, LINE_EXITS_MAX), spacing + LINE_SPACING_MARGIN)
            anchor = start
            if lock_start is not None:
                limit = max(limit, CHECK_SYMBOLS + POLL_MARGIN) + HOLD
                anchor = max(start, lock_start, key=lambda p: p.sample)
            elif lock_end is not None:
                anchor = max(start, lock_end, key=lambda p: p.sample)
            if late is None and symbols(poll.sample - anchor.sample) > limit + POLL_MARGIN:
                late = (anchor, limit, exits)
        else:
            if was_on_line and not previous.frame_lock and poll.acquisition == 1:
                exits += 1
            framed = False
            start = lock_start = lock_end = timing_start = None
        previous = poll
    if late is not None:
        close(polls[-1])
    return errors


def other_line_errors(polls, label=""):
    """The first cold line, left without frame lock, must be left for the other M = 8 line, Rs/8 nearer the
    window centre (BASE_FCW 0), and not for a new search."""
    first = next((i for i in range(1, len(polls)) if polls[i].acquisition in (3, 4)
                  and polls[i - 1].acquisition == 1), None)
    if first is None:
        return []
    line = polls[first]
    for poll in polls[first + 1:]:
        if poll.frame_lock:
            return []
        if poll.acquisition in (3, 4) and poll.fcw == line.fcw:
            continue
        expected = line.fcw / FCW_PER_RS - np.sign(line.fcw) / 8
        if poll.acquisition not in (3, 4) or abs(poll.fcw / FCW_PER_RS - expected) > 1 / 256:
            return [f"{label}the first line ({line.describe()}) was left without frame lock for {poll.describe()}, "
                    f"expected the other line at {expected:+.4f} Rs"]
        return []
    return []


def first_on_carrier(polls, carrier, after_sample=0):
    """First poll from after_sample on with both loops locked and the total frequency on the carrier."""
    return next((poll for poll in polls if poll.sample >= after_sample and poll.locked
                 and abs(poll.total_rs - carrier) <= ON_CARRIER_RS), None)


def first_header(polls, after_sample=0):
    """First poll from after_sample on at which the bursts counter has moved."""
    before = None
    for poll in polls:
        if poll.sample < after_sample:
            before = poll.bursts
            continue
        if before is None:
            before = poll.bursts
        elif poll.bursts != before:
            return poll
    return None


def longest_spacing(schedule):
    starts = schedule.burst_start
    return max(b - a for a, b in zip(starts, starts[1:]))


def frame_start(schedule, index):
    position = next(i for i, (f, _) in enumerate(schedule.bursts) if f == index)
    return schedule.burst_start[position]


def strict_from(schedule, symbol, last):
    """Frames that start from the symbol on and up to last are checked; the others are not required."""
    checks = {}
    for index in range(len(schedule.frames)):
        if frame_start(schedule, index) < symbol or index > last:
            checks[index] = sb.FrameCheck(strict=False)
    return checks


def verdict_errors(packets, strict):
    """Every report of a checked frame must be verified (not slipped, not unverified)."""
    errors = []
    for packet in packets:
        report = decode_report(packet)
        if report["kind"] != 0:
            continue
        frame = report["frame_count"]
        if frame in strict and report["verdict"] != 0:
            errors.append(f"path {report['path']} burst {report['b']} of frame {frame}: verdict {report['verdict']}, "
                          f"expected verified")
    return errors


def second_path(stimulus, channel_args, seed, edit_channel=None):
    """Samples of the same bursts through a channel with its own noise, for path 1."""
    channel = chm.Channel(seed=seed, **channel_args)
    if edit_channel is not None:
        edit_channel(stimulus.schedule, channel)
    x = channel.run(tx.k_to_complex(stimulus.schedule.symbols_k()))
    re, im, _ = chm.quantize(x)
    return chm.pack_samples(re, im)


def stream(code, modulation, symbols):
    """Frames of one code and modulation that cover the given number of symbols."""
    burst = tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(code.payload_bytes, modulation)
    count = -(-symbols // (burst * code.depth))
    return [(code, [modulation] * code.depth) for _ in range(count)]


def channel_for(seed, **fields):
    rng = np.random.default_rng(seed + 7919)
    return dict(CHANNEL, phase=float(rng.uniform(0, 2 * np.pi)), timing=float(rng.uniform(0, 1)), **fields)


async def open_bench(dut, seed, setup=()):
    """Reset, the register writes in order before the first sample, then the watch."""
    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    for address, value in setup:
        assert await registers.write(address, value) == 0, f"write of {address:#05x} refused"
    return bench, registers


async def finish(dut, bench, registers, stimulus, checks, last, esn0=True, need_frames=True):
    """Drain, then the scoreboard, the reports of the checked frames and the decoder counters."""
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(stimulus.schedule, checks)
    scoreboard.compare(codewords, last)
    strict = {i for i in range(len(stimulus.schedule.frames)) if scoreboard.check_for(i).strict}
    packets = bench.reports()
    errors = list(scoreboard.errors)
    for text in check_reports(packets, stimulus, strict, codewords=codewords):
        if esn0 or "Es/N0" not in text:
            errors.append(text)
        else:
            dut._log.info("not checked here: %s", text)
    frame_counts = {stimulus.schedule.frames[i].frame_count for i in strict}
    errors += verdict_errors(packets, frame_counts)
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    log_summary(dut, scoreboard, stimulus, bench)
    await log_status(dut, registers)
    if need_frames and not strict:
        errors.append("no frame was left to check after the lock")
    return errors


def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def symbols(sample):
    return sample / SAMPLES_PER_SYMBOL


# WRONG EIGHTH-POWER LINE
# 8PSK at 22 dB with M_acq = 8 and two-frame searches, so the first line is taken about 450 symbols
# after the first sample. A line Rs/8 off must be left within W, and the other line or a new search
# must bring both locks on the carrier within the cold budget.
WRONG_LINE_CASES = {
    "wrong_line_p0086_s1": (0.0086, 1),
    "wrong_line_p0086_s3": (0.0086, 3),
    "wrong_line_m0884": (-0.0884, 7),
    "wrong_line_p0393": (0.0393, 8),
    "wrong_line_p0880": (0.0880, 9),
}


async def wrong_line(dut, carrier, seed):
    paths = build_paths()
    channel = channel_for(seed, esn0_db=22.0, frequency=carrier)
    specs = stream(CODE_60, PSK8, COLD_BUDGET + 4000)
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(CODE_60, [PSK8, PSK8])])
    schedule = stimulus.schedule
    other = second_path(stimulus, channel, seed + 1000) if paths == 2 else None

    bench, registers = await open_bench(dut, seed, [(CTRL, CTRL_M8), (SEARCH, SEARCH_TWO_FRAMES)])
    watch = PathWatch(bench, registers)
    await watch.restart()
    watch.start()
    bench.load(stimulus.words, words_other=other)
    dut._log.info("8PSK 22 dB, carrier %+.4f Rs, seed %d, %d paths, COMMAND[0] before the first sample",
                  carrier, seed, paths)

    # frames that start after the later lock must all be decoded; the run ends at the last one
    last = len(schedule.frames) - 2
    await bench.run_until(lambda: bench.position >= len(stimulus.words), 2 * len(stimulus.words), "end of samples")
    errors = []
    lock_symbol = 0
    for path in range(paths):
        polls = watch.polls[path]
        label = f"path {path}: " if paths == 2 else ""
        lock = first_on_carrier(polls, carrier)
        if lock is None or symbols(lock.sample) > COLD_BUDGET:
            seen = "never" if lock is None else f"only at symbol {symbols(lock.sample):.0f}"
            errors.append(f"{label}both locks on the carrier (within {ON_CARRIER_RS} Rs) {seen}, expected by symbol "
                          f"{COLD_BUDGET} after COMMAND[0]; last {polls[-1].describe()}")
        else:
            dut._log.info("%sboth locks on the carrier at symbol %.0f", label, symbols(lock.sample))
            lock_symbol = max(lock_symbol, symbols(lock.sample))
        errors += line_hold_errors(polls, longest_spacing(schedule), watch.restarts, label)
        errors += other_line_errors(polls, label)
    watch.stop()
    checks = strict_from(schedule, (lock_symbol or COLD_BUDGET) + 64, last)
    errors += await finish(dut, bench, registers, stimulus, checks, last)
    report(dut, errors)


# NOISE LINE AT START-UP
# Noise alone before a QPSK signal at 20 dB: the first search ends on a noise bin, which must be left
# within W. The lock on the carrier and the first header are logged in symbols after the signal starts,
# and must come within RECOVERY symbols of it.
NOISE_RECOVERY = 4096
NOISE_CASES = {
    # SEARCH written before the first sample
    "noise_two_frames_s12": (-0.0344, 540, SEARCH_TWO_FRAMES, False, 12),
    "noise_two_frames_s14": (-0.0480, 1020, SEARCH_TWO_FRAMES, False, 14),
    "noise_two_frames_s16": (-0.0200, 1500, SEARCH_TWO_FRAMES, False, 16),
    # SEARCH and COMMAND[0] written before the first sample
    "noise_two_frames_restart_s12": (-0.0344, 540, SEARCH_TWO_FRAMES, True, 12),
    "noise_two_frames_restart_s14": (-0.0480, 1020, SEARCH_TWO_FRAMES, True, 14),
    "noise_two_frames_restart_s15": (0.0451, 1260, SEARCH_TWO_FRAMES, True, 15),
    "noise_two_frames_restart_s16": (-0.0200, 1500, SEARCH_TWO_FRAMES, True, 16),
    # reset SEARCH, 16 frames
    "noise_reset_frames_s11": (-0.0548, 1500, SEARCH_RESET, False, 11),
    "noise_reset_frames_s26": (0.0342, 1500, SEARCH_RESET, False, 26),
}


async def noise_line(dut, carrier, noise_symbols, search, restart, seed):
    channel = channel_for(seed, esn0_db=20.0, frequency=carrier)
    code = CODE_60
    specs = stream(code, QPSK, noise_symbols + NOISE_RECOVERY + 3000)

    def noise_first(schedule, ch):
        ch.add_blockage(0, noise_symbols * SAMPLES_PER_SYMBOL)

    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(code, [QPSK, QPSK])], edit_channel=noise_first)
    schedule = stimulus.schedule
    signal_sample = noise_symbols * SAMPLES_PER_SYMBOL

    setup = [] if search == SEARCH_RESET else [(SEARCH, search)]
    bench, registers = await open_bench(dut, seed, setup)
    watch = PathWatch(bench, registers)
    if restart:
        await watch.restart()
    watch.start()
    bench.load(stimulus.words)
    dut._log.info("noise alone for %d symbols, then QPSK 20 dB, carrier %+.4f Rs, SEARCH %#010x%s, seed %d",
                  noise_symbols, carrier, search, " and COMMAND[0]" if restart else "", seed)

    last = len(schedule.frames) - 2
    await bench.run_until(lambda: bench.position >= len(stimulus.words), 2 * len(stimulus.words), "end of samples")
    polls = watch.polls[0]
    watch.stop()
    errors = line_hold_errors(polls, longest_spacing(schedule), watch.restarts)
    lock = first_on_carrier(polls, carrier, signal_sample)
    header = first_header(polls, signal_sample)
    for what, poll in (("both locks on the carrier", lock), ("the first accepted header", header)):
        if poll is None or poll.sample - signal_sample > NOISE_RECOVERY * SAMPLES_PER_SYMBOL:
            seen = "never" if poll is None else f"only {symbols(poll.sample - signal_sample):.0f} symbols after it"
            errors.append(f"{what} {seen}, expected within {NOISE_RECOVERY} symbols of the signal start; last "
                          f"{polls[-1].describe()}")
        else:
            dut._log.info("%s %.0f symbols after the signal starts", what, symbols(poll.sample - signal_sample))
    start = symbols(lock.sample) + 64 if lock is not None else noise_symbols + NOISE_RECOVERY
    checks = strict_from(schedule, start, last)
    errors += await finish(dut, bench, registers, stimulus, checks, last)
    report(dut, errors)


# LONG FADE WITHOUT A BLOCKAGE TAG
# Tracking with frame lock, then the signal 26 dB down with the noise 17 dB up, so the energy stays
# high and nothing is tagged, then the signal back. No line may be held past W without frame lock, and
# from at most COLD_BUDGET symbols after the return both locks must stay on the carrier to the end of
# the samples, with clean bursts from there on. Once both locks are on the carrier after the return,
# the path must not search again.
FADE_ATTENUATION_DB = 26.0
FADE_NOISE_DB = 17.0


@dataclass
class Fade:
    esn0_db: float
    code: tx.Code
    start: int  # first faded symbol
    length: int  # symbols
    tail: int  # symbols of samples after the return
    kept: bool = False  # short fade: frame lock held and no search from before the fade to the end
    step: float = 0.0  # carrier move at the fade start, Rs
    retry: int = None  # RETRY written before the first sample, reset value if None
    search: int = None  # SEARCH written before the first sample, reset value if None


def fade_carrier(seed):
    return float(np.random.default_rng(seed).uniform(-0.06, 0.06))


def settled_on_carrier(polls, carrier, after_sample):
    """First poll from after_sample on from which every poll has both locks on the carrier."""
    settled = None
    for poll in polls:
        if poll.sample < after_sample:
            continue
        if poll.locked and abs(poll.total_rs - carrier) <= ON_CARRIER_RS:
            settled = settled or poll
        else:
            settled = None
    return settled


# QPSK at 20 dB, and QPSK at its lowest Es/N0 of 8.5 dB with 4,256 symbols between UWs and a UW in
# the fade, both with 3,000-symbol fades.
CODE_128_8 = tx.Code(128, 32, 8, 1)
FADE_CASES = {f"long_fade_s{seed}": (Fade(20.0, CODE_60, 4000, 3000, 6000), seed) for seed in (31, 33, 40, 71)}
FADE_CASES.update({f"long_fade_qpsk_8db5_s{seed}": (Fade(8.5, CODE_128_8, 10000, 3000, 12000), seed)
                   for seed in (1, 2)})
# The carrier comes back RETURN_STEP away from the recorded one, outside the acquisition gear's pull-in, so
# the re-seeds on the record cannot lock and only a cold search finds the carrier. RETRY at its reset value
# and at 0 (disabled) must not keep the path on the line. Searches are two frames long, as for a cold start.
RETURN_STEP = 0.02
RETURN_SEEDS = (33, 40, 71)
FADE_CASES.update({f"long_fade_return_off{suffix}_s{seed}": (Fade(20.0, CODE_60, 4000, 3000, 6000, step=RETURN_STEP,
                                                                  retry=retry, search=SEARCH_TWO_FRAMES), seed)
                   for seed in RETURN_SEEDS for suffix, retry in (("", None), ("_retry0", 0))})
# A fade of SHORT_FADE symbols inside a payload drops the carrier lock (eight windows below the threshold
# leave it) and gives the loop too little time to walk off, so the path must keep its line and frame lock.
SHORT_FADE = 400
FADE_CASES.update({f"short_fade_qpsk_8db5_s{seed}": (Fade(8.5, CODE_128_8, 10000, SHORT_FADE, 6000, kept=True),
                                                     seed) for seed in (1, 2)})
FADE_CASES.update({f"short_fade_s{seed}": (Fade(20.0, CODE_60, 4000, SHORT_FADE, 4000, kept=True), seed)
                   for seed in (31, 33)})


async def long_fade(dut, fade, seed):
    start_carrier = fade_carrier(seed)
    # the step is taken towards the centre, so the carrier stays well inside the cold search
    carrier = start_carrier - np.copysign(fade.step, start_carrier)
    channel = channel_for(seed, esn0_db=fade.esn0_db, frequency=start_carrier)
    code = fade.code
    specs = stream(code, QPSK, fade.start + fade.length + fade.tail)
    return_sample = (fade.start + fade.length) * SAMPLES_PER_SYMBOL

    def add_fade(schedule, ch):
        ch.add_blockage(fade.start * SAMPLES_PER_SYMBOL, fade.length * SAMPLES_PER_SYMBOL,
                        attenuation_db=FADE_ATTENUATION_DB, noise_db=FADE_NOISE_DB)
        if fade.step:
            ch.add_frequency_step(fade.start * SAMPLES_PER_SYMBOL, carrier - start_carrier)

    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(code, [QPSK] * code.depth)], edit_channel=add_fade)
    schedule = stimulus.schedule

    setup = [(address, value) for address, value in ((RETRY, fade.retry), (SEARCH, fade.search)) if value is not None]
    bench, registers = await open_bench(dut, seed, setup)
    watch = PathWatch(bench, registers)
    watch.start()
    bench.load(stimulus.words)
    dut._log.info("QPSK %.1f dB, carrier %+.4f Rs, back at %+.4f Rs, seed %d, fade from symbol %d to %d%s",
                  fade.esn0_db, start_carrier, carrier, seed, fade.start, fade.start + fade.length,
                  "" if fade.retry is None else f", RETRY {fade.retry}")

    last = len(schedule.frames) - 2
    await bench.run_until(lambda: bench.position >= len(stimulus.words), 2 * len(stimulus.words), "end of samples")
    polls = watch.polls[0]
    watch.stop()
    errors = line_hold_errors(polls, longest_spacing(schedule))
    before = [poll for poll in polls if poll.sample < fade.start * SAMPLES_PER_SYMBOL]
    if not any(poll.frame_lock for poll in before):
        errors.append("stimulus: no frame lock before the fade")
    if fade.kept and before:
        locked_from = max(i for i, poll in enumerate(before) if not poll.frame_lock) + 1
        lost = next((poll for poll in polls[locked_from:] if not poll.frame_lock or poll.acquisition not in (3, 4)),
                    None)
        if lost is not None:
            errors.append(f"frame lock or the line not kept through a {fade.length}-symbol fade: {lost.describe()}")
    first = first_on_carrier(polls, carrier, return_sample)
    if first is not None:
        dut._log.info("both locks on the carrier first %.0f symbols after the return",
                      symbols(first.sample - return_sample))
        search = next((poll for poll in polls if poll.sample > first.sample and poll.acquisition in (1, 2)), None)
        if search is not None:
            errors.append(f"a search after both locks came on the carrier ({first.describe()}): {search.describe()}")
    settled = settled_on_carrier(polls, carrier, return_sample)
    if settled is None or settled.sample - return_sample > COLD_BUDGET * SAMPLES_PER_SYMBOL:
        seen = "never" if settled is None else f"only {symbols(settled.sample - return_sample):.0f} symbols after it"
        errors.append(f"both locks on the carrier (within {ON_CARRIER_RS} Rs) to the end after the return {seen}, "
                      f"expected within {COLD_BUDGET} symbols; last {polls[-1].describe()}")
        start = symbols(return_sample) + COLD_BUDGET
    else:
        dut._log.info("both locks on the carrier to the end from %.0f symbols after the return",
                      symbols(settled.sample - return_sample))
        start = symbols(settled.sample) + 64
    checks = strict_from(schedule, start, last)
    errors += await finish(dut, bench, registers, stimulus, checks, last, esn0=False)
    report(dut, errors)


# FIRST SEARCH AT THE FIRST SAMPLE
# The configuration written after reset and before the first sample must govern the first search.
# The first search is compared with one started by COMMAND[0] later in the same run. Both are timed by
# the search unit's done pulse, because the search after COMMAND[0] holds the carrier loop on the
# line the path had, and frame lock there takes the path back to that line before the search ends.
IDLE_CYCLES = 2000
SEARCH_TOLERANCE = 256  # ingest and timing start from reset at the first sample, not from a restart


async def search_dones(bench, dones):
    """Append the sample position of every done pulse of path 0's frequency search."""
    done = bench.dut._id("g_path[0]", extended=False).u_demod_path.search_acq_done
    while True:
        await RisingEdge(bench.dut.clk_i)
        if int(done.value):
            dones.append(bench.position)


def search_end(polls, after_sample):
    """First poll from after_sample on that shows settling or tracking after a cold search."""
    searching = False
    for poll in polls:
        if poll.sample < after_sample:
            continue
        if poll.acquisition == 1:
            searching = True
        elif searching and poll.acquisition in (3, 4):
            return poll
    return None


async def first_search(dut, modulation, esn0_db, carrier, setup, seed, check_m8):
    channel = channel_for(seed, esn0_db=esn0_db, frequency=carrier)
    code = CODE_60
    specs = stream(code, modulation, 9000)
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(code, [modulation] * 2)])
    schedule = stimulus.schedule

    bench, registers = await open_bench(dut, seed, setup)
    errors = []
    for _ in range(4):
        value, _ = await registers.read(PATH_BASE)
        if value != 0x0080:
            errors.append(f"PATH_STATE {value:#06x} at cycle {bench.cycle} before the first sample, expected 0x0080")
        await bench.wait_cycles(IDLE_CYCLES // 4)
    watch = PathWatch(bench, registers, period=16)
    watch.start()
    dones = []
    cocotb.start_soon(search_dones(bench, dones))
    bench.load(stimulus.words)
    restart_sample = 4500 * SAMPLES_PER_SYMBOL
    await bench.run_until(lambda: bench.position >= restart_sample, 2 * restart_sample, "restart point")
    await watch.restart()
    await bench.run_until(lambda: bench.position >= len(stimulus.words), 2 * len(stimulus.words), "end of samples")
    polls = watch.polls[0]
    watch.stop()

    first = search_end(polls, 0)
    first_done = dones[0] if dones else None
    again_done = next((sample for sample in dones if sample >= watch.restarts[0]), None)
    if first is None or first_done is None or again_done is None:
        errors.append(f"a cold search never ended (first {first}, done at sample {first_done}, after COMMAND[0] "
                      f"done at sample {again_done})")
    else:
        first_symbols = symbols(first_done)
        again_symbols = symbols(again_done - watch.restarts[0])
        dut._log.info("first search ended %.0f symbols after the first sample, the one after COMMAND[0] %.0f symbols "
                      "after it", first_symbols, again_symbols)
        if first_symbols > again_symbols + SEARCH_TOLERANCE:
            errors.append(f"the first search ended {first_symbols:.0f} symbols after the first sample, the same "
                          f"search after COMMAND[0] {again_symbols:.0f} symbols after it")
        if check_m8:
            # the fourth power of 8PSK holds no line, so a line found is one of the eighth power, and it lies
            # a multiple of Rs/8 from the carrier, within a bin (Rs/512)
            found = first.fcw / FCW_PER_RS
            steps = round((found - carrier) * 8)
            if abs(found - carrier - steps / 8) > 1 / 512 or abs(steps) > 1:
                errors.append(f"first line at PATH_FCW {found:+.4f} Rs, no eighth-power line of the carrier "
                              f"{carrier:+.4f} Rs")
    checks = strict_from(schedule, symbols(watch.restarts[0]) + COLD_BUDGET + 1000, len(schedule.frames) - 2)
    errors += await finish(dut, bench, registers, stimulus, checks, len(schedule.frames) - 2)
    report(dut, errors)


@cocotb.test()
async def first_search_takes_search(dut):
    """SEARCH = 0x02000001 written before the first sample: the first search is one frame long."""
    await first_search(dut, QPSK, 20.0, 0.03, [(SEARCH, SEARCH_ONE_FRAME)], 21, check_m8=False)


@cocotb.test()
async def first_search_takes_m_acq(dut):
    """M_acq = 8 and two-frame searches written before the first sample, 8PSK at 22 dB: the first search
    runs with M = 8 and finds an eighth-power line in one search's time."""
    await first_search(dut, PSK8, 22.0, 0.0086, [(CTRL, CTRL_M8), (SEARCH, SEARCH_TWO_FRAMES)], 22, check_m8=True)


# CASE REGISTRATION
def _register(name, body, args, doc):
    async def test(dut):
        await body(dut, *args)
    test.__name__ = test.__qualname__ = name
    test.__doc__ = doc
    globals()[name] = cocotb.test()(test)


for _name, (_carrier, _seed) in WRONG_LINE_CASES.items():
    _register(_name, wrong_line, (_carrier, _seed),
              f"8PSK 22 dB, M_acq = 8, carrier {_carrier:+.4f} Rs, seed {_seed}: both locks on the carrier within "
              f"the cold budget, then clean bursts.")
for _name, (_carrier, _noise, _search, _restart, _seed) in NOISE_CASES.items():
    _register(_name, noise_line, (_carrier, _noise, _search, _restart, _seed),
              f"{_noise} symbols of noise, then QPSK 20 dB at {_carrier:+.4f} Rs, SEARCH {_search:#010x}, "
              f"seed {_seed}: a noise line is left within W.")
for _name, (_fade, _seed) in FADE_CASES.items():
    _register(_name, long_fade, (_fade, _seed),
              f"QPSK {_fade.esn0_db} dB, seed {_seed}: a {_fade.length}-symbol fade with no tag, then both locks on "
              f"the carrier within the cold budget of the return and clean bursts.")
