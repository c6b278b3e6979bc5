from dataclasses import dataclass, field

import numpy as np

import cocotb

from bdm_bench import build_paths, decode_report, make_stimulus
from bdm_line_exit import (COLD_BUDGET, CTRL, FCW_PER_RS, ON_CARRIER_RS, SEARCH, SEARCH_TWO_FRAMES, PathWatch, finish,
                           open_bench, report, second_path)
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

BPSK, QPSK, PSK8 = tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_8PSK

# REGISTERS
SEARCH_WINDOW = 0x01C
STORE = 0x058

CTRL_M8 = 0x3201  # enable, roll-off 0.20, M_acq = 8
STORE_FAST = 0x714  # U = 4, alpha shift 1, beta shift 7

STATE_COLD, STATE_WARM, STATE_SETTLE, STATE_TRACK = 1, 2, 3, 4
BURST_OVERHEAD = tx.UW_LENGTH + tx.HEADER_SYMBOLS
WARM_BUDGET = 256
# A warm result moves PATH_FCW by at most the window (Rs/128 at the reset SEARCH_WINDOW), the other
# M = 8 line by Rs/8, so a larger move is a new line.
LINE_MOVE = FCW_PER_RS / 64
# the UW and header of the next burst are read this many symbols after its first symbol
HEADER_READ = BURST_OVERHEAD + 32
# CTRL.enable stays cleared this many samples
DISABLED_SAMPLES = 400
# signal at 1 % (40 dB down) with the noise going on: a tagged blockage
BLOCKAGE_SAMPLES = 8000
BLOCKAGE_ATTENUATION_DB = 40.0
# signal 26 dB down with the noise 17 dB up, so the energy stays high and nothing is tagged
FADE_SAMPLES = 12000
FADE_ATTENUATION_DB = 26.0
FADE_NOISE_DB = 17.0

# codes
CODE_255_1 = tx.Code(255, 32, 1, 1)      # QPSK: 1,180 symbols between UWs
CODE_116_1 = tx.Code(116, 16, 1, 1)      # BPSK: 1,088
CODE_191_2 = tx.Code(191, 32, 2, 1)      # 8PSK: 1,179
CODE_240_2 = tx.Code(240, 32, 1, 2)      # QPSK: 1,120
CODE_120_1 = tx.Code(120, 16, 1, 1)      # BPSK: 1,120
CODE_240_1 = tx.Code(240, 32, 1, 1)      # QPSK: 1,120
CODE_40_3 = tx.Code(40, 16, 1, 3)        # QPSK: 320
CODE_100_4 = tx.Code(100, 16, 4, 1)      # BPSK: 3,360
CODE_255_8 = tx.Code(255, 16, 8, 1)      # 2,040 bytes: BPSK 16,480, QPSK 8,320, 8PSK 5,600
CODE_TAIL = tx.Code(40, 8, 1, 2)         # QPSK: 320, follows the checked frames


def burst_symbols(code, modulation):
    return BURST_OVERHEAD + tx.payload_symbol_count(code.payload_bytes, modulation)


def frames_of(code, modulations, symbols):
    """Frames of one code, the modulations taken in turn per burst, covering the given symbols."""
    specs = []
    count = 0
    turn = 0
    while count < symbols:
        burst_mods = [modulations[(turn + b) % len(modulations)] for b in range(code.depth)]
        turn += code.depth
        specs.append((code, burst_mods))
        count += sum(burst_symbols(code, m) for m in burst_mods)
    return specs


@dataclass
class Event:
    """A COMMAND[0] restart, a disable and enable, a tagged blockage, an untagged fade or a failed header, at
    a transmitter symbol."""

    kind: str  # "restart", "enable", "blockage", "fade" (untagged) or "header" (the next burst's fails its CRC)
    symbol: float
    length: int = BLOCKAGE_SAMPLES  # samples of a blockage
    resumes: bool = False  # a blockage within GAP, after which the lock bits may stay set
    begin: int = 0  # sample of the write, the disable or the blockage or fade start
    sample: int = 0  # sample from which the path acquires again: the write, the enable, the return or the fade end


@dataclass
class Link:
    specs: list
    esn0_db: float
    carrier: float
    clock_ppm: float = 0.0
    entry_symbol: float = 0.0  # transmitter symbol of the first sample
    setup: list = field(default_factory=list)  # register writes before the first sample
    events: list = field(default_factory=list)
    tail: list = field(default_factory=lambda: [(CODE_TAIL, [QPSK, QPSK])])
    rolloff: float = 0.20
    return_budget: int = WARM_BUDGET  # symbols from a return to both locks
    dead_blockage: bool = False  # the noise stops too, so the energy falls far enough to be tagged at low Es/N0
    disabled: bool = False  # CTRL.enable cleared before the first sample, so the path starts at the first enable
    decoded: bool = True  # frames after the lock decoded and the first whole burst verified, else acquisition only


# TIMELINE
def symbol_of(channel, sample):
    """Transmitter symbol at a receiver sample."""
    return float(channel.symbol_time(sample))


def sample_of(channel, symbol):
    return int(np.ceil(channel.sample_of_symbol(symbol)))


def bursts(schedule):
    """(frame index, b, UW start, end) of every burst in sending order."""
    return [(f, burst.header.b, start, start + burst.symbol_count())
            for (f, burst), start in zip(schedule.bursts, schedule.burst_start)]


def locked(poll):
    """Both locks in a warm search, settling or tracking. The lock bits fall within 2 cycles of a search
    start, so in a warm search they belong to its own line."""
    return poll.acquisition in (STATE_WARM, STATE_SETTLE, STATE_TRACK) and poll.state >> 4 & 3 == 3


def first_locked_on_carrier(polls, channel, after_sample, need_clear=True):
    """First poll from after_sample on with both locks on the carrier, once a lock bit has read low (the
    bits are held through a blockage)."""
    cleared = not need_clear
    for poll in polls:
        if poll.sample < after_sample:
            continue
        cleared = cleared or poll.state >> 4 & 3 != 3
        if not cleared or not locked(poll):
            continue
        carrier = float(channel.frequency_at(poll.sample))
        if abs(poll.total_rs - carrier) <= ON_CARRIER_RS:
            return poll
    return None


def describe(poll, channel):
    return (f"symbol {symbol_of(channel, poll.sample):.0f}: PATH_STATE {poll.state:#06x}, PATH_FCW "
            f"{poll.fcw / FCW_PER_RS:+.4f} Rs, total {poll.total_rs:+.5f} Rs")


# CHECKS
def hold_errors(polls, channel, schedule, start_sample, end_sample, budget, what, label, need_clear=True):
    """Both locks on the carrier within budget symbols of start_sample, then the line kept (the locked
    warm search, settling or tracking, PATH_FCW within LINE_MOVE of the lock's) up to the header of the
    next UW, and no search after that up to end_sample. Returns (errors, the first whole burst after the
    lock or None, lock symbol)."""
    errors = []
    start_symbol = symbol_of(channel, start_sample)
    lock = first_locked_on_carrier(polls, channel, start_sample, need_clear)
    if lock is None:
        last = polls[-1] if polls else None
        errors.append(f"{label}no poll with both locks on the carrier (within {ON_CARRIER_RS} Rs) after {what} at "
                      f"symbol {start_symbol:.0f}; last {describe(last, channel) if last else 'none'}")
        return errors, None, None
    lock_symbol = symbol_of(channel, lock.sample)
    if lock_symbol - start_symbol > budget:
        errors.append(f"{label}both locks on the carrier only {lock_symbol - start_symbol:.0f} symbols after {what} "
                      f"at symbol {start_symbol:.0f}, expected within {budget}")
    following = [b for b in bursts(schedule) if b[2] >= lock_symbol]
    if not following:
        errors.append(f"{label}stimulus: no UW after the lock at symbol {lock_symbol:.0f}")
        return errors, None, lock_symbol
    frame, b, uw, _ = following[0]
    header_end = uw + HEADER_READ
    end_symbol = symbol_of(channel, end_sample) if end_sample is not None else None
    # a warm search that locked may still run after the lock, and only a new one is a search
    warm_over = lock.acquisition != STATE_WARM
    for poll in polls:
        if poll.sample <= lock.sample or (end_sample is not None and poll.sample >= end_sample):
            continue
        symbol = symbol_of(channel, poll.sample)
        searching = poll.acquisition == STATE_COLD or (poll.acquisition == STATE_WARM and warm_over)
        warm_over = warm_over or poll.acquisition != STATE_WARM
        if symbol <= header_end:
            if searching or poll.acquisition not in (STATE_WARM, STATE_SETTLE, STATE_TRACK) or \
                    abs(poll.fcw - lock.fcw) > LINE_MOVE:
                errors.append(f"{label}line left {symbol - lock_symbol:.0f} symbols after both locks on the carrier "
                              f"({describe(lock, channel)}), before the UW of burst b={b} of frame {frame} at "
                              f"symbol {uw} and its header: {describe(poll, channel)}")
                break
        elif searching:
            errors.append(f"{label}search after both locks on the carrier ({describe(lock, channel)}), with no "
                          f"blockage or restart, at {describe(poll, channel)}"
                          + ("" if end_symbol is None else f" (checked up to symbol {end_symbol:.0f})"))
            break
    return errors, following[0], lock_symbol


def first_burst_errors(packets, schedule, burst, path, label):
    """The first whole burst after the lock must be reported verified by the path."""
    frame, b, uw, _ = burst
    key = (schedule.frames[frame].frame_count, b, path)
    found = [r for r in map(decode_report, packets) if r["kind"] == 0 and (r["frame_count"], r["b"], r["path"]) == key]
    if not found:
        return [f"{label}no report for the first whole burst after the lock (b={b} of frame {frame}, UW at symbol "
                f"{uw}): not delivered"]
    return [f"{label}first whole burst after the lock (b={b} of frame {frame}, UW at symbol {uw}): verdict "
            f"{r['verdict']}, expected verified" for r in found if r["verdict"] != 0]


def strict_after(schedule, symbol, last):
    """Frames whose first burst starts from the symbol on, up to last, are checked."""
    checks = {}
    for index in range(len(schedule.frames)):
        start = min(s for (f, _), s in zip(schedule.bursts, schedule.burst_start) if f == index)
        if start < symbol or index > last:
            checks[index] = sb.FrameCheck(strict=False)
    return checks


# RUN
async def run_link(dut, link, seed, name, extra_checks=None):
    """extra_checks(polls of each path, stimulus, report packets, link) adds its errors to the run's."""
    paths = build_paths()
    rng = np.random.default_rng([seed, 41])
    channel_args = dict(rolloff=link.rolloff, esn0_db=link.esn0_db, frequency=link.carrier,
                        clock_ppm=link.clock_ppm, phase=float(rng.uniform(-np.pi, np.pi)),
                        timing=link.entry_symbol + float(rng.uniform(0, 1)), level=400.0)
    state = {}

    def blockages(schedule, channel):
        for event in link.events:
            if event.kind == "fade":
                first = sample_of(channel, event.symbol)
                channel.add_blockage(first, FADE_SAMPLES, attenuation_db=FADE_ATTENUATION_DB, noise_db=FADE_NOISE_DB)
                state[id(event)] = first
            elif event.kind == "header":
                position = next(i for i, start in enumerate(schedule.burst_start) if start >= event.symbol)
                tx.corrupt_header_crc(schedule.bursts[position][1])
                state[id(event)] = sample_of(channel, schedule.burst_start[position])
            elif event.kind == "blockage":
                first = sample_of(channel, event.symbol)
                channel.add_blockage(first, event.length, attenuation_db=BLOCKAGE_ATTENUATION_DB,
                                     zero_noise=link.dead_blockage)
                state[id(event)] = first

    stimulus = make_stimulus(link.specs, seed, channel_args, tail_frames=link.tail, edit_channel=blockages)
    schedule = stimulus.schedule
    channel = stimulus.channel
    other = second_path(stimulus, channel_args, seed + 1000, blockages) if paths == 2 else None
    if stimulus.clipped:
        raise AssertionError(f"stimulus: {stimulus.clipped} samples reach a rail")

    bench, registers = await open_bench(dut, seed, link.setup)
    keep_reports(bench)
    watch = PathWatch(bench, registers)
    watch.start()
    bench.load(stimulus.words, words_other=other)
    spacing = sorted({b[3] - b[2] for b in bursts(schedule)})
    dut._log.info("%s: %d paths, Es/N0 %.1f dB, carrier %+.4f Rs, %+.1f ppm, first sample at symbol %.1f, "
                  "spacings between UWs %s, events %s", name, paths, link.esn0_db, link.carrier, link.clock_ppm,
                  channel.symbol_time(0), spacing, [(e.kind, e.symbol) for e in link.events])

    # events, each at its sample
    for event in link.events:
        if event.kind in ("blockage", "fade", "header"):
            event.begin = state[id(event)]
            event.sample = event.begin + {"blockage": event.length, "fade": FADE_SAMPLES, "header": 1}[event.kind]
            continue
        target = sample_of(channel, event.symbol)
        await bench.run_until(lambda: bench.position >= target, 4 * target + 100000, f"{event.kind} point")
        event.begin = bench.position
        if event.kind == "restart":
            event.sample = bench.position
            await watch.restart()
        else:
            ctrl, _ = await registers.read(CTRL)
            assert await registers.write(CTRL, ctrl & ~1) == 0, "CTRL write refused"
            await bench.run_until(lambda: bench.position >= event.begin + DISABLED_SAMPLES, 4 * DISABLED_SAMPLES,
                                  "enable point")
            event.sample = bench.position
            assert await registers.write(CTRL, ctrl | 1) == 0, "CTRL write refused"
        dut._log.info("%s at sample %d (symbol %.0f)", event.kind, event.sample, symbol_of(channel, event.sample))
    await bench.run_until(lambda: bench.position >= len(stimulus.words), 2 * len(stimulus.words), "end of samples")
    watch.stop()

    # each start: reset, then every event
    # the lock bits may hold through an untagged fade or a failed header, so a lock after it need not follow a
    # clear bit
    starts = [("the first sample", 0, COLD_BUDGET, True)]
    for event in link.events:
        what = {"restart": "COMMAND[0]", "enable": "the enable", "blockage": "the return",
                "fade": "the end of the fade", "header": "the UW of the failed header"}[event.kind]
        starts.append((what, event.sample, link.return_budget if event.kind == "blockage" else COLD_BUDGET,
                       event.kind not in ("fade", "header") and not event.resumes))
    errors = []
    checked = []  # first whole bursts to be reported
    strict_symbol = None
    for path in range(paths):
        label = f"path {path}: " if paths == 2 else ""
        polls = watch.polls[path]
        first = 1 if link.disabled else 0
        for index, (what, sample, budget, need_clear) in enumerate(starts):
            # a stretch ends where the next event begins
            end = link.events[index].begin if index < len(link.events) else None
            if index < first:
                continue
            found, burst, lock_symbol = hold_errors(polls, channel, schedule, sample, end, budget, what, label,
                                                    need_clear)
            errors += found
            # its report comes at the next UW, so it is required only when that UW comes before the event
            if burst is not None and (end is None or sample_of(channel, burst[3] + HEADER_READ) < end):
                checked.append((path, label, burst))
            if index == first and lock_symbol is not None:
                strict_symbol = max(strict_symbol or 0, lock_symbol)
    # frames from the first lock on are checked, except those cut by an event
    last = len(schedule.frames) - len(link.tail) - 1
    checks = strict_after(schedule, strict_symbol if strict_symbol is not None else 1e12, last)
    for event in link.events:
        cut_from = symbol_of(channel, event.begin)
        resume = symbol_of(channel, event.sample)
        for f, _, start, stop in bursts(schedule):
            if stop > cut_from and start < resume:
                checks[f] = sb.FrameCheck(strict=False)
        # frames after the event up to its first whole burst are not required
        after = next((burst for _, _, burst in checked if burst[2] >= resume), None)
        for f, _, start, _ in bursts(schedule):
            if resume <= start and (after is None or start < after[2]):
                checks[f] = sb.FrameCheck(strict=False)
    if not link.decoded:
        checks = {index: sb.FrameCheck(strict=False) for index in range(len(schedule.frames))}
        checked = []
    errors += await finish(dut, bench, registers, stimulus, checks, last, esn0=False, need_frames=link.decoded)
    for path, label, burst in checked:
        errors += first_burst_errors(bench.report_log, schedule, burst, path, label)
    if extra_checks is not None:
        errors += extra_checks(watch.polls, stimulus, bench.report_log, link)
    report(dut, errors)


def keep_reports(bench):
    """Keep the report packets that finish() takes from the sink, for the checks after it."""
    take = bench.reports
    bench.report_log = []

    def reports():
        packets = take()
        bench.report_log += packets
        return packets
    bench.reports = reports


# START-UP WITH BURSTS LONGER THAN 512 SYMBOLS
# QPSK at 22 dB, RS(255,223) with m = 1 and D = 1 (1,180 symbols between UWs), the first UW at symbol 0,
# two-frame searches.
def link_1180(seed):
    return Link(specs=frames_of(CODE_255_1, [QPSK], 7200), esn0_db=22.0, carrier=-0.0367, clock_ppm=-6.3,
                setup=[(SEARCH, SEARCH_TWO_FRAMES)])


# Five kinds of link with bursts 1,088 to 1,180 symbols apart, two-frame searches, carrier and clock
# offset drawn from the seed.
def draw(seed):
    rng = np.random.default_rng([seed, 43])
    return float(rng.uniform(-0.06, 0.06)), float(rng.uniform(-50, 50))


def kind_link(kind, seed):
    carrier, ppm = draw(seed)
    setup = [(SEARCH, SEARCH_TWO_FRAMES)]
    if kind == "qpsk_1180":
        specs = frames_of(CODE_255_1, [QPSK], 7200)
    elif kind == "bpsk_1088":
        specs = frames_of(CODE_116_1, [BPSK], 7200)
    elif kind == "psk8_1179":
        # the fourth power of 8PSK holds no line, so the search takes M = 8
        specs = frames_of(CODE_191_2, [PSK8], 7200)
        setup = [(CTRL, CTRL_M8)] + setup
    elif kind == "qpsk_1120_d2":
        specs = frames_of(CODE_240_2, [QPSK], 7200)
    elif kind == "mixed_1120":
        specs = []
        while sum(burst_symbols(code, mods[0]) for code, mods in specs) < 7200:
            specs += [(CODE_120_1, [BPSK]), (CODE_240_1, [QPSK])]
    else:
        raise ValueError(kind)
    return Link(specs=specs, esn0_db=22.0 if kind == "psk8_1179" else 20.0, carrier=carrier, clock_ppm=ppm,
                setup=setup)


START_UP_CASES = {"start_up_1180": (link_1180, 1)}
KIND_SEEDS = {
    "qpsk_1180": (2, 3),
    "bpsk_1088": (4, 5),
    "psk8_1179": (6, 12),
    "qpsk_1120_d2": (8, 9),
    "mixed_1120": (10, 11),
}
for _kind, _seeds in KIND_SEEDS.items():
    for _seed in _seeds:
        START_UP_CASES[f"start_up_{_kind}_s{_seed}"] = ((lambda kind: lambda seed: kind_link(kind, seed))(_kind),
                                                      _seed)


# UNIQUE WORD FOUND AS THE FIRST LINE HAS HELD 512 SYMBOLS
# QPSK at 22 dB as link_1180, entered mid-burst so that a UW starts the given number of symbols after
# the first sample. With two-frame searches the first line is taken about 490 symbols after the first
# sample, so the header of a UW starting at 846 or 876 is read from about 910 or 940 to 1,006 or 1,036,
# across the point 512 symbols after that line.
SPACING_1180 = burst_symbols(CODE_255_1, QPSK)


def uw_at(symbol):
    def make(seed):
        link = link_1180(seed)
        link.entry_symbol = SPACING_1180 - symbol
        return link
    return make


HEADER_CASES = {
    "uw_in_header_876": (uw_at(876), 1),
    "uw_in_header_846": (uw_at(846), 2),
}


# WARM RETURN INTO LONGER BURSTS
# QPSK at 20 dB, RS(40,24) m = 1 D = 3 for eight frames (320 symbols between UWs), then from the frame
# boundary at symbol 7,680 BPSK RS(100,84) m = 4 D = 1 (3,360 symbols between UWs), two-frame searches.
# From symbol 7,980 a tagged blockage of 8,000 samples (800 ticks, past GAP), so the return at about
# 9,980 is warm.
def warm_return_3360(seed):
    carrier, ppm = draw(seed)
    specs = [(CODE_40_3, [QPSK] * 3)] * 8 + [(CODE_100_4, [BPSK])] * 3
    return Link(specs=specs, esn0_db=20.0, carrier=carrier, clock_ppm=ppm,
                setup=[(STORE, STORE_FAST), (SEARCH, SEARCH_TWO_FRAMES)], events=[Event("blockage", 7980)])


WARM_CASES = {f"warm_return_3360_s{seed}": (warm_return_3360, seed) for seed in (1, 2)}


# LONGEST BURSTS
# BPSK RS(255,239) with m = 8 and D = 1, 2,040-byte payloads and 16,480 symbols between UWs, at 20 dB
# with the reset SEARCH. The path is entered 300 symbols after a UW, so the next one comes about 16,000
# symbols after the lock: after reset, or after a COMMAND[0] restart, a disable and enable, or a tagged
# blockage 300 symbols into the first long burst, which follows about 3,000 symbols of short QPSK bursts
# that bring frame lock (and the offset store's entry, at STORE U = 4) first. The blockage returns warm,
# or cold with a stale entry.
LONG_INTO = 300
PREFACE_SYMBOLS = 3000


def long_bpsk(event, seed):
    carrier, ppm = draw(seed)
    long_frames = [(CODE_255_8, [BPSK])] * 2
    if event == "reset":
        return Link(specs=long_frames, esn0_db=20.0, carrier=carrier, clock_ppm=ppm, entry_symbol=LONG_INTO)
    preface = frames_of(CODE_40_3, [QPSK], PREFACE_SYMBOLS)
    start = sum(burst_symbols(code, mods[0]) * code.depth for code, mods in preface)
    link = Link(specs=preface + long_frames, esn0_db=20.0, carrier=carrier, clock_ppm=ppm,
                setup=[(STORE, STORE_FAST)], events=[Event(event, start + LONG_INTO)])
    if event == "cold_return":
        # A window of +-2^16 FCW units makes the stale age 0 at the reset STORE_ERROR (fe = 0x9600 reaches
        # half of it), so the return after the blockage starts a cold search.
        link.setup.append((SEARCH_WINDOW, 0x0001_0000))
        link.events[0].kind = "blockage"
        link.return_budget = COLD_BUDGET
    return link


# Mixed order at 22 dB with M_acq = 8 and two-frame searches: BPSK bursts 480 symbols apart, then the
# longest QPSK burst (8,320 symbols), two of the longest 8PSK bursts (5,600) and QPSK again, with a
# COMMAND[0] 300 symbols into the first QPSK and into the second 8PSK burst.
def long_mixed(seed):
    carrier, ppm = draw(seed)
    preface = frames_of(CODE_40_3, [BPSK], PREFACE_SYMBOLS)
    start = sum(burst_symbols(code, mods[0]) * code.depth for code, mods in preface)
    modulations = [QPSK, PSK8, PSK8, QPSK]
    specs = preface + [(CODE_255_8, [modulation]) for modulation in modulations]
    second = start + sum(burst_symbols(CODE_255_8, modulation) for modulation in modulations[:2])
    return Link(specs=specs, esn0_db=22.0, carrier=carrier, clock_ppm=ppm,
                setup=[(CTRL, CTRL_M8), (SEARCH, SEARCH_TWO_FRAMES)],
                events=[Event("restart", start + LONG_INTO), Event("restart", second + LONG_INTO)])


LONG_CASES = {f"long_bpsk_{event}_s{seed}": ((lambda event: lambda seed: long_bpsk(event, seed))(event), seed)
              for event, seed in (("reset", 1), ("restart", 2), ("enable", 3), ("blockage", 4), ("cold_return", 6))}
LONG_CASES["long_mixed_s5"] = (long_mixed, 5)


# CASE REGISTRATION
def _register(name, make, seed, doc):
    async def test(dut):
        await run_link(dut, make(seed), seed, name)
    test.__name__ = test.__qualname__ = name
    test.__doc__ = doc
    globals()[name] = cocotb.test()(test)


for _name, (_make, _seed) in START_UP_CASES.items():
    _register(_name, _make, _seed, "Start-up on a link with bursts longer than 512 symbols: both locks on the "
              "carrier, the line kept to the next UW, every burst from the lock on delivered.")
for _name, (_make, _seed) in HEADER_CASES.items():
    _register(_name, _make, _seed, "A UW whose header is read as the first line has held 512 symbols: the line "
              "kept while the header is read, and that burst delivered.")
for _name, (_make, _seed) in WARM_CASES.items():
    _register(_name, _make, _seed, "A warm return into BPSK bursts 3,360 symbols apart: the first whole burst "
              "after the return delivered.")
for _name, (_make, _seed) in LONG_CASES.items():
    _register(_name, _make, _seed, "Bursts of 2,040-byte payloads, entered mid-burst: both locks on the carrier, "
              "the line kept to the next UW, and that burst delivered.")
