import cocotb
import numpy as np

from bdm_line_exit import COLD_BUDGET, CTRL, FCW_PER_RS
from bdm_line_hold import (BPSK, CODE_TAIL, CTRL_M8, PSK8, QPSK, STATE_COLD, Link, burst_symbols,
                           first_locked_on_carrier, frames_of, locked, run_link, symbol_of)
from bdm_line_hold_long import CODE_LONG_STRONG, LOW_ESN0_DB
from model.bglmodel import transaction as tx

# COLD START ON THE CUSTOMER'S 8PSK LINK
# 8PSK at 14 dB, carrier -0.04995 Rs, +42.8 ppm, CTRL with M_acq = 8 and every other register at reset, so
# the search runs 16 frames. RS(255,223) with m = 8 and D = 1 (5,600 symbols between UWs), the first UW
# at symbol 0.
CUSTOMER_CARRIER = -0.04995
CUSTOMER_PPM = 42.8


def customer(seed):
    return Link(specs=[(CODE_LONG_STRONG, [PSK8])] * 3, esn0_db=14.0, carrier=CUSTOMER_CARRIER,
                clock_ppm=CUSTOMER_PPM, setup=[(CTRL, CTRL_M8)], tail=[(CODE_TAIL, [PSK8] * 2)])


# SEEDED COLD STARTS
# Carrier within +-0.06 Rs and clock within +-50 ppm, 8PSK with M_acq = 8 and the reset search, the first
# sample at a random point of a burst, 2,040-byte payloads or a shorter code drawn per seed. At 10 dB the
# byte error rate of 8PSK is about 21 %, beyond what 32 parity bytes of these codes repair, so only the
# acquisition is checked there: both locks on the carrier by the cold budget and the line kept to its next
# UW and header.
SHORT_CODES = (tx.Code(128, 32, 4, 1), tx.Code(191, 32, 2, 1), tx.Code(255, 32, 4, 1), tx.Code(120, 32, 1, 3))
COLD_SET_SYMBOLS = 9000


def cold_set(esn0_db, form, seed):
    rng = np.random.default_rng([seed, 131])
    carrier = float(rng.uniform(-0.06, 0.06))
    ppm = float(rng.uniform(-50, 50))
    if form == "long":
        code = CODE_LONG_STRONG
        specs = [(code, [PSK8])] * 3
    else:
        code = SHORT_CODES[int(rng.integers(len(SHORT_CODES)))]
        specs = frames_of(code, [PSK8], COLD_SET_SYMBOLS)
    entry = float(rng.uniform(0, burst_symbols(code, PSK8) * code.depth))
    return Link(specs=specs, esn0_db=esn0_db, carrier=carrier, clock_ppm=ppm, entry_symbol=entry,
                setup=[(CTRL, CTRL_M8)], tail=[(CODE_TAIL, [PSK8] * 2)], decoded=esn0_db >= LOW_ESN0_DB[PSK8])


# RIGHT LINE KEPT TO ITS FIRST UW
# From reset the 16-frame search takes its line about SEARCH_END symbols after the first sample, W is 512
# symbols and the first verdict of the line check comes about 1,056 symbols after the line is taken. The
# first UW of the samples is placed after the search ends: past W and before the first verdict, past the
# first verdict and inside the W that follows it, and past the second verdict, where only a held line is
# still kept. Each burst is just long enough to hold the first sample before it. The 2,040-byte bursts of
# the longest spacings are in the line hold tests of the long bursts.
SEARCH_END = 1376
FIRST_UW_AFTER_SEARCH = (700, 1300, 2300)
RIGHT_LINE_CODES = {
    700: {BPSK: tx.Code(255, 32, 1, 1), QPSK: tx.Code(255, 32, 2, 1), PSK8: tx.Code(255, 32, 3, 1)},  # 2,200
    1300: {BPSK: tx.Code(160, 32, 2, 1), QPSK: tx.Code(160, 32, 4, 1), PSK8: tx.Code(160, 32, 6, 1)},  # 2,720
    2300: {BPSK: tx.Code(224, 32, 2, 1), QPSK: tx.Code(224, 32, 4, 1), PSK8: tx.Code(224, 32, 6, 1)},  # 3,744
}
RIGHT_LINE_BURSTS = 3


def right_line(modulation, after_search, seed):
    rng = np.random.default_rng([seed, 137])
    carrier = float(rng.uniform(-0.06, 0.06))
    ppm = float(rng.uniform(-50, 50))
    code = RIGHT_LINE_CODES[after_search][modulation]
    entry = burst_symbols(code, modulation) - SEARCH_END - after_search
    setup = [(CTRL, CTRL_M8)] if modulation == PSK8 else []
    return Link(specs=[(code, [modulation])] * RIGHT_LINE_BURSTS, esn0_db=LOW_ESN0_DB[modulation], carrier=carrier,
                clock_ppm=ppm, entry_symbol=entry, setup=setup, tail=[(CODE_TAIL, [modulation] * 2)])


# ACQUISITION LOG
def first_line(polls):
    """First poll in settling or tracking after a cold search."""
    searched = False
    for poll in polls:
        searched = searched or poll.acquisition == STATE_COLD
        if searched and poll.acquisition in (3, 4):
            return poll
    return None


def acquisition_log(polls, channel, label):
    """The first line and its distance from the carrier in Rs/8 steps, the first lock, the state at the
    cold budget and the first lock on the carrier."""
    start = symbol_of(channel, 0)
    carrier = float(channel.frequency_at(0))
    line = first_line(polls)
    if line is None:
        return f"{label}no line taken"
    steps = round((line.fcw / FCW_PER_RS - carrier) * 8)
    text = (f"{label}first line at symbol {symbol_of(channel, line.sample) - start:.0f}, PATH_FCW "
            f"{line.fcw / FCW_PER_RS:+.4f} Rs, {steps:+d} Rs/8 from the carrier {carrier:+.5f} Rs")
    lock = next((poll for poll in polls if poll.sample >= line.sample and locked(poll)), None)
    if lock is not None:
        text += f"; both locks first at {symbol_of(channel, lock.sample) - start:.0f}, total {lock.total_rs:+.5f} Rs"
    budget = [poll for poll in polls if symbol_of(channel, poll.sample) - start <= COLD_BUDGET]
    if budget:
        at = budget[-1]
        text += (f"; at symbol {symbol_of(channel, at.sample) - start:.0f} PATH_STATE {at.state:#06x}, total "
                 f"{at.total_rs:+.5f} Rs")
    on_carrier = first_locked_on_carrier(polls, channel, 0)
    seen = "never" if on_carrier is None else f"at {symbol_of(channel, on_carrier.sample) - start:.0f}"
    return text + f"; both locks on the carrier {seen}"


def log_acquisition(dut):
    def check(polls, stimulus, packets, link):
        for path, path_polls in polls.items():
            dut._log.info(acquisition_log(path_polls, stimulus.channel, f"path {path}: " if len(polls) == 2 else ""))
        return []
    return check


# CASE REGISTRATION
# seed 7 takes the line Rs/8 off first, as the customer's run did
CASES = {"cold_line_customer": (customer, 7)}
COLD_SET_SEEDS = tuple(range(1, 7))
for _esn0, _label in ((14.0, "14db"), (10.0, "10db")):
    for _form in ("long", "short"):
        for _seed in COLD_SET_SEEDS:
            CASES[f"cold_line_8psk_{_label}_{_form}_s{_seed}"] = (
                (lambda esn0, form: lambda seed: cold_set(esn0, form, seed))(_esn0, _form), _seed)
RIGHT_LINE_SEEDS = tuple(range(1, 4))
for _modulation, _label in ((BPSK, "bpsk_6db"), (QPSK, "qpsk_8db5"), (PSK8, "8psk_14db")):
    for _after in FIRST_UW_AFTER_SEARCH:
        for _seed in RIGHT_LINE_SEEDS:
            CASES[f"right_line_{_label}_uw_{SEARCH_END + _after}_s{_seed}"] = (
                (lambda modulation, after: lambda seed: right_line(modulation, after, seed))(_modulation, _after),
                _seed)


def _register(name, make, seed):
    async def test(dut):
        await run_link(dut, make(seed), seed, name, extra_checks=log_acquisition(dut))
    test.__name__ = test.__qualname__ = name
    test.__doc__ = ("Both locks on the carrier within 2,048 symbols of the first sample and the line kept to the next "
                    "UW and its header" + (", that burst verified and the frames from the lock on decoded."
                                           if make(seed).decoded else "."))
    globals()[name] = cocotb.test()(test)


for _name, (_make, _seed) in CASES.items():
    _register(_name, _make, _seed)

