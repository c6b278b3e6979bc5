import cocotb
import numpy as np

from bdm_line_exit import CTRL, ON_CARRIER_RS, SEARCH, SEARCH_TWO_FRAMES
from bdm_line_hold import (BPSK, CODE_40_3, CODE_100_4, CODE_TAIL, CTRL_M8, HEADER_READ, PSK8, QPSK, STATE_COLD,
                           STORE, STORE_FAST, Event, Link, burst_symbols, bursts, decode_report, frames_of, locked,
                           run_link, sample_of, symbol_of)
from model.bglmodel import transaction as tx

# 2,040-byte payloads: BPSK 16,480, QPSK 8,320 and 8PSK 5,600 symbols between UWs
CODE_LONG = tx.Code(255, 16, 8, 1)
CODE_LONG_PAIR = tx.Code(255, 16, 8, 2)
# 32 parity bytes for the lowest Es/N0 of each modulation
CODE_LONG_STRONG = tx.Code(255, 32, 8, 1)
# the path is entered, restarted or blocked this many symbols into a long burst, after its UW
LONG_INTO = 300
PREFACE_SYMBOLS = 3000
# checked frame between the long bursts and the tail
CODE_CLOSE = tx.Code(40, 16, 1, 3)


def draw(seed):
    rng = np.random.default_rng([seed, 97])
    return float(rng.uniform(-0.06, 0.06)), float(rng.uniform(-50, 50))


def symbols_of(specs):
    return sum(burst_symbols(code, modulation) for code, modulations in specs for modulation in modulations)


# LONGEST BURSTS OF EACH ORDER AFTER RESET
# Entered LONG_INTO symbols after a UW, so the next UW comes about 8,000 (QPSK) or 5,300 (8PSK) symbols
# after the lock. 8PSK takes M_acq = 8 and two-frame searches, as the wrong-line cases.
def long_reset(modulation, seed):
    carrier, ppm = draw(seed)
    specs = [(CODE_LONG, [modulation])] * 3
    setup = [(CTRL, CTRL_M8), (SEARCH, SEARCH_TWO_FRAMES)] if modulation == PSK8 else []
    return Link(specs=specs, esn0_db=22.0 if modulation == PSK8 else 20.0, carrier=carrier, clock_ppm=ppm,
                entry_symbol=LONG_INTO, setup=setup)


# ORDER CHANGED BETWEEN BURSTS OF ONE FRAME
# D = 2 with 2,040-byte bursts of two orders, entered LONG_INTO symbols into the first burst, so the
# first UW after the lock opens a burst of the other order, then a short frame of three orders.
def order_in_frame(first, second, seed):
    carrier, ppm = draw(seed)
    specs = [(CODE_LONG_PAIR, [first, second]), (CODE_CLOSE, [BPSK, QPSK, PSK8])]
    m8 = PSK8 in (first, second)
    setup = [(CTRL, CTRL_M8), (SEARCH, SEARCH_TWO_FRAMES)] if m8 else []
    return Link(specs=specs, esn0_db=22.0 if m8 else 20.0, carrier=carrier, clock_ppm=ppm, entry_symbol=LONG_INTO,
                setup=setup)


# ORDER CHANGED ACROSS AN EVENT
# Short bursts of one order bring frame lock and the offset store's entry (STORE U = 4), then long bursts of
# another order. The event comes LONG_INTO symbols into the first long burst: a COMMAND[0] restart, a
# disable and enable, or a tagged blockage that returns warm.
def order_across(event, preface_modulation, long_modulation, seed):
    carrier, ppm = draw(seed)
    preface = frames_of(CODE_40_3, [preface_modulation], PREFACE_SYMBOLS)
    start = symbols_of(preface)
    specs = preface + [(CODE_LONG, [long_modulation])] * 2
    m8 = PSK8 in (preface_modulation, long_modulation)
    setup = [(STORE, STORE_FAST)]
    if m8:
        setup += [(CTRL, CTRL_M8), (SEARCH, SEARCH_TWO_FRAMES)]
    return Link(specs=specs, esn0_db=22.0 if m8 else 20.0, carrier=carrier, clock_ppm=ppm, setup=setup,
                events=[Event(event, start + LONG_INTO)])


# LONGEST BURSTS AT THE LOWEST Es/N0
# BPSK 6 dB, QPSK 8.5 dB and 8PSK 14 dB from reset, RS(255,223) with m = 8, entered LONG_INTO symbols
# after a UW, with the reset SEARCH (8PSK with M_acq = 8).
LOW_ESN0_DB = {BPSK: 6.0, QPSK: 8.5, PSK8: 14.0}


def long_low(modulation, seed):
    carrier, ppm = draw(seed)
    count = 2 if modulation == BPSK else 3
    setup = [(CTRL, CTRL_M8)] if modulation == PSK8 else []
    return Link(specs=[(CODE_LONG_STRONG, [modulation])] * count, esn0_db=LOW_ESN0_DB[modulation], carrier=carrier,
                clock_ppm=ppm, entry_symbol=LONG_INTO, setup=setup, tail=[(CODE_TAIL, [modulation] * 2)])


# UNTAGGED FADE INSIDE A LONG BURST
# The signal 26 dB down with the noise 17 dB up for 3,000 symbols, so nothing is tagged, inside a long
# burst: FADE_INTO symbols into it after short QPSK bursts that bring frame lock, or FADE_FROM_RESET
# symbols after the first sample with the path entered LONG_INTO symbols into the first long burst, so
# the line is held without frame lock.
FADE_INTO = 300
FADE_FROM_RESET = 2500


def fade_long(modulation, framed, seed):
    carrier, ppm = draw(seed)
    long_frames = [(CODE_LONG, [modulation])] * 2
    setup = [(CTRL, CTRL_M8), (SEARCH, SEARCH_TWO_FRAMES)] if modulation == PSK8 else []
    if framed:
        preface = frames_of(CODE_40_3, [QPSK], PREFACE_SYMBOLS)
        return Link(specs=preface + long_frames, esn0_db=20.0, carrier=carrier, clock_ppm=ppm, setup=setup,
                    events=[Event("fade", symbols_of(preface) + FADE_INTO)])
    return Link(specs=long_frames, esn0_db=20.0, carrier=carrier, clock_ppm=ppm, entry_symbol=LONG_INTO, setup=setup,
                events=[Event("fade", LONG_INTO + FADE_FROM_RESET)])


# FAILED HEADER OF A LONG BURST
# Short QPSK bursts bring frame lock, then the header of the first long burst fails its CRC, so frame sync
# hunts from about 160 symbols into that burst and the next UW comes a whole spacing after its UW.
def header_long(modulation, seed):
    carrier, ppm = draw(seed)
    preface = frames_of(CODE_40_3, [QPSK], PREFACE_SYMBOLS)
    setup = [(CTRL, CTRL_M8), (SEARCH, SEARCH_TWO_FRAMES)] if modulation == PSK8 else []
    return Link(specs=preface + [(CODE_LONG, [modulation])] * 2, esn0_db=20.0, carrier=carrier, clock_ppm=ppm,
                setup=setup, events=[Event("header", symbols_of(preface))])


# RESUME INSIDE A LONG BURST
# A tagged blockage within GAP (100 ticks of 40 samples) from RESUME_INTO symbols into a long burst,
# either within PHASE_GAP (20 ticks), so the held timing phase is kept, or past it (30 or 60 ticks), so
# the timing window restarts and the timing lock bit falls. The path is entered LONG_INTO symbols into
# the first long burst, so the line is held without frame lock, or comes from short QPSK bursts with
# frame lock.
RESUME_INTO = 2500
# From reset the first line is taken about 1,390 symbols after the first sample (symbol 1,690 of the
# transmitter) and has its first line check verdict about 1,056 symbols later, so RESUME_INTO comes
# before that verdict and RESUME_LATE after it.
RESUME_LATE = 3200
RESUME_SAMPLES = {"phase": 400, "timing": 2400, "short_timing": 1200}


def resume_long(modulation, gap, framed, seed, into=RESUME_INTO):
    carrier, ppm = draw(seed)
    long_frames = [(CODE_LONG, [modulation])] * 2
    event = Event("blockage", into, length=RESUME_SAMPLES[gap], resumes=True)
    if framed:
        preface = frames_of(CODE_40_3, [QPSK], PREFACE_SYMBOLS)
        event.symbol += symbols_of(preface)
        return Link(specs=preface + long_frames, esn0_db=20.0, carrier=carrier, clock_ppm=ppm, events=[event])
    return Link(specs=long_frames, esn0_db=20.0, carrier=carrier, clock_ppm=ppm, entry_symbol=LONG_INTO,
                events=[event])


# ENABLE AT SYMBOL 6,787
# RS(40,24) with m = 1 and D = 3 at 20 dB, carrier +0.0148 Rs, +6.9 ppm, the reset SEARCH, STORE = 0x714.
# CTRL.enable is cleared at about symbol 6,660 and set again at about 6,787, because the bench writes it
# at its 256-sample polls, 512 to 768 samples after the event's symbol. In the first form the bursts take
# QPSK and BPSK in turn, in the second eight frames of QPSK are followed from symbol 7,680 by BPSK
# RS(100,84) with m = 4 and D = 1.
ENABLE_SYMBOL = 6787
ENABLE_LEAD_SYMBOLS = 162
# A COMMAND[0] restart instead, written 0 to 256 samples after symbol 6,640, so inside the payload that
# ends at 6,720 and clear of the verdict point at the end of the next UW.
RESTART_SYMBOL = 6640


# The same with CTRL.enable cleared before the first sample, so the path first starts at the enable.
CTRL_DISABLED = 0x2200


def enable_6787(form, seed, kind="enable", disabled=False):
    if form == "alternate":
        specs = frames_of(CODE_40_3, [QPSK, BPSK], 12000)
    else:
        specs = [(CODE_40_3, [QPSK] * 3)] * 8 + [(CODE_100_4, [BPSK])] * 2
    symbol = ENABLE_SYMBOL - ENABLE_LEAD_SYMBOLS if kind == "enable" else RESTART_SYMBOL
    setup = [(STORE, STORE_FAST)] + ([(CTRL, CTRL_DISABLED)] if disabled else [])
    return Link(specs=specs, esn0_db=20.0, carrier=0.0148, clock_ppm=6.9, setup=setup, events=[Event(kind, symbol)],
                disabled=disabled)


# BURSTS AFTER FRAME LOCK ON THE CARRIER
# After a COMMAND[0] restart or an enable the cold search holds the carrier loop with its integrator, so the
# loop keeps demodulating the line it had and frame sync can lock on it before the search ends. A frame
# lock dropped by the search result would abort the burst it reads. After the first sample and the other
# events the check starts at frame lock with both lock bits set.
def framed_burst_errors(polls, stimulus, packets, link):
    """Once a path shows frame lock with the total frequency on the carrier after the first sample or an
    event, every later burst up to the next event or the tail must be reported verified by that path."""
    schedule = stimulus.schedule
    channel = stimulus.channel
    tail_from = len(schedule.frames) - len(link.tail)
    starts = [(0, False)] + [(event.sample, event.kind in ("restart", "enable")) for event in link.events]
    ends = [event.begin for event in link.events] + [None]
    reports = [decode_report(packet) for packet in packets]
    errors = []
    for path, path_polls in polls.items():
        label = f"path {path}: " if len(polls) == 2 else ""
        for (start, held_loop), end in zip(starts, ends):
            stretch = [poll for poll in path_polls if poll.sample >= start and (end is None or poll.sample < end)]
            if held_loop:
                # polls from before the write may still show the old line
                search = next((index for index, poll in enumerate(stretch) if poll.acquisition == STATE_COLD), None)
                stretch = [] if search is None else stretch[search:]
            lock = next((poll for poll in stretch if poll.frame_lock and (held_loop or locked(poll))
                         and abs(poll.total_rs - float(channel.frequency_at(poll.sample))) <= ON_CARRIER_RS), None)
            if lock is None:
                continue
            lock_symbol = symbol_of(channel, lock.sample)
            for frame, b, uw, stop in bursts(schedule):
                if uw < lock_symbol or frame >= tail_from:
                    continue
                if end is not None and sample_of(channel, stop + HEADER_READ) >= end:
                    break
                key = (schedule.frames[frame].frame_count, b, path)
                found = [r for r in reports if r["kind"] == 0 and (r["frame_count"], r["b"], r["path"]) == key]
                if not found or any(r["verdict"] != 0 for r in found):
                    seen = "no report" if not found else f"verdict {[r['verdict'] for r in found]}"
                    errors.append(f"{label}burst b={b} of frame {frame} (UW at symbol {uw}) after frame lock on the "
                                  f"carrier at {lock.describe()}: {seen}, expected verified")
    return errors


# CARRIER NEAR DC FROM RESET
# QPSK RS(40,24) bursts at 20 dB with the carrier within Rs/1000 of BASE_FCW, so the loop held at zero
# through the first cold search already demodulates the bursts and frame sync can lock during it.
def near_dc(carrier, seed):
    return Link(specs=frames_of(CODE_40_3, [QPSK], 6000), esn0_db=20.0, carrier=carrier, clock_ppm=5.0)


CASES = {}
for _modulation, _label, _seed in ((QPSK, "qpsk", 21), (PSK8, "8psk", 22)):
    CASES[f"long_{_label}_reset_s{_seed}"] = (lambda modulation: lambda seed: long_reset(modulation, seed))(
        _modulation), _seed
for _first, _second, _label, _seed in ((BPSK, PSK8, "bpsk_8psk", 23), (PSK8, BPSK, "8psk_bpsk", 24),
                                       (QPSK, BPSK, "qpsk_bpsk", 25), (BPSK, QPSK, "bpsk_qpsk", 26)):
    CASES[f"order_in_frame_{_label}_s{_seed}"] = (lambda first, second: lambda seed: order_in_frame(
        first, second, seed))(_first, _second), _seed
for _event, _preface, _long, _label, _seed in (
        ("restart", BPSK, QPSK, "restart_bpsk_qpsk", 27), ("restart", QPSK, PSK8, "restart_qpsk_8psk", 28),
        ("enable", QPSK, PSK8, "enable_qpsk_8psk", 29), ("enable", PSK8, BPSK, "enable_8psk_bpsk", 30),
        ("blockage", QPSK, PSK8, "warm_qpsk_8psk", 31), ("blockage", BPSK, QPSK, "warm_bpsk_qpsk", 32)):
    CASES[f"across_{_label}_s{_seed}"] = (lambda event, preface, long: lambda seed: order_across(
        event, preface, long, seed))(_event, _preface, _long), _seed
for _modulation, _label in ((BPSK, "bpsk_6db"), (QPSK, "qpsk_8db5"), (PSK8, "8psk_14db")):
    for _seed in (41, 42, 43, 44, 45, 46):
        CASES[f"long_low_{_label}_s{_seed}"] = (lambda modulation: lambda seed: long_low(modulation, seed))(
            _modulation), _seed
for _form in ("alternate", "then_bpsk"):
    for _seed in range(1, 7):
        CASES[f"enable_6787_{_form}_s{_seed}"] = (lambda form: lambda seed: enable_6787(form, seed))(_form), _seed
FADE_SEEDS = {(QPSK, True): (51, 52, 53), (BPSK, True): (51, 52, 53, 57, 58, 59, 60), (QPSK, False): (54, 55, 56),
              (BPSK, False): (54, 55, 56)}
for _modulation, _label in ((QPSK, "qpsk"), (BPSK, "bpsk")):
    for _framed, _kind in ((True, "framed"), (False, "reset")):
        _seeds = FADE_SEEDS[(_modulation, _framed)]
        for _seed in _seeds:
            CASES[f"fade_{_label}_{_kind}_s{_seed}"] = (lambda modulation, framed: lambda seed: fade_long(
                modulation, framed, seed))(_modulation, _framed), _seed
for _modulation, _label, _seed in ((BPSK, "bpsk", 61), (QPSK, "qpsk", 62), (PSK8, "8psk", 63)):
    CASES[f"header_{_label}_s{_seed}"] = (lambda modulation: lambda seed: header_long(modulation, seed))(
        _modulation), _seed
for _carrier, _label, _seed in ((0.0003, "p0003", 71), (-0.0006, "m0006", 72)):
    CASES[f"near_dc_{_label}_s{_seed}"] = (lambda carrier: lambda seed: near_dc(carrier, seed))(_carrier), _seed
for _modulation, _gap, _framed, _label, _seed in (
        (BPSK, "timing", False, "bpsk_timing_reset", 81), (BPSK, "phase", False, "bpsk_phase_reset", 82),
        (QPSK, "timing", False, "qpsk_timing_reset", 83), (BPSK, "timing", True, "bpsk_timing_framed", 84),
        (BPSK, "short_timing", False, "bpsk_short_timing_reset", 85)):
    CASES[f"resume_{_label}_s{_seed}"] = (lambda modulation, gap, framed: lambda seed: resume_long(
        modulation, gap, framed, seed))(_modulation, _gap, _framed), _seed
for _form in ("alternate", "then_bpsk"):
    for _seed in range(1, 4):
        CASES[f"enable_6787_from_idle_{_form}_s{_seed}"] = (lambda form: lambda seed: enable_6787(
            form, seed, disabled=True))(_form), _seed
for _modulation, _label, _seed in ((QPSK, "qpsk", 86), (BPSK, "bpsk", 87)):
    CASES[f"resume_{_label}_timing_late_reset_s{_seed}"] = (lambda modulation: lambda seed: resume_long(
        modulation, "timing", False, seed, RESUME_LATE))(_modulation), _seed
for _seed in (1, 2):
    CASES[f"restart_6787_then_bpsk_s{_seed}"] = (lambda seed: enable_6787("then_bpsk", seed, "restart")), _seed


# CASE REGISTRATION
def _register(name, make, seed):
    async def test(dut):
        await run_link(dut, make(seed), seed, name, extra_checks=framed_burst_errors)
    test.__name__ = test.__qualname__ = name
    test.__doc__ = ("Both locks on the carrier within the budget after each start, the line kept to the next UW "
                    "and its header, and that burst delivered verified.")
    globals()[name] = cocotb.test()(test)


for _name, (_make, _seed) in CASES.items():
    _register(_name, _make, _seed)
