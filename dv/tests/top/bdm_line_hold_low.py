import cocotb
import numpy as np

from bdm_line_exit import CTRL, SEARCH
from bdm_line_hold import (BLOCKAGE_SAMPLES, BPSK, CTRL_M8, PSK8, QPSK, STORE, STORE_FAST, Event, Link, burst_symbols,
                           frames_of, run_link)
from model.bglmodel import transaction as tx

# LOWEST Es/N0 OF EACH MODULATION
# The requirements' lowest operating points: BPSK 6 dB, QPSK 8.5 dB and 8PSK 14 dB. RS(128,96) bursts
# longer than 1,200 symbols, with m chosen so that a byte error rate of 2 to 5 % leaves the 16 corrections
# of a codeword unused at least half.
ESN0_DB = {BPSK: 6.0, QPSK: 8.5, PSK8: 14.0}
LONG_CODE = {
    BPSK: tx.Code(128, 32, 4, 1),  # 4,256 symbols between UWs
    QPSK: tx.Code(128, 32, 8, 1),  # 4,256
    PSK8: tx.Code(128, 32, 8, 1),  # 2,891
}
SHORT_CODE = tx.Code(40, 16, 1, 3)  # BPSK 480, QPSK 320, 8PSK 267 symbols between UWs
LONG_BURSTS = 3
# symbols from the first sample to the first UW: before any lock, so the next UW comes a whole
# spacing later, at least 1,300 symbols after a cold lock
COLD_FIRST_UW = 1000
# short bursts ahead of the blockage, for frame lock and the offset store's entry (STORE U = 4)
PREFACE_SYMBOLS = 4500
# The blockage ends this many symbols after the UW of the second long burst, which it covers, so the
# header after the return is lost and the next UW comes a spacing less this after the return. At 6 and
# 8.5 dB the noise alone holds more than the entry ratio of the window energy (BLOCK_THRESHOLD), so the
# input goes dead over the blockage, as in the 8.5 dB warm returns of the other top-level tests.
RETURN_AFTER_UW = 100
# eight-frame warm searches (with M = 4 and M = 8 alternating, eight of each), as the 8.5 dB warm
# returns of the other top-level tests
SEARCH_EIGHT_FRAMES = 0x0200_0008


def draw(seed):
    rng = np.random.default_rng([seed, 73])
    return float(rng.uniform(-0.06, 0.06)), float(rng.uniform(-50, 50))


def long_frames(modulation):
    return [(LONG_CODE[modulation], [modulation])] * LONG_BURSTS


def cold_low(modulation, seed):
    """Reset registers (8PSK with M_acq = 8), the first sample COLD_FIRST_UW symbols before a UW."""
    carrier, ppm = draw(seed)
    spacing = burst_symbols(LONG_CODE[modulation], modulation)
    setup = [(CTRL, CTRL_M8)] if modulation == PSK8 else []
    return Link(specs=long_frames(modulation), esn0_db=ESN0_DB[modulation], carrier=carrier, clock_ppm=ppm,
                entry_symbol=spacing - COLD_FIRST_UW, setup=setup, tail=[(SHORT_CODE, [modulation] * 3)])


def warm_low(modulation, seed):
    """Short bursts of the same modulation (so the entry carries it), then the long bursts and a tagged
    blockage over the second UW of them."""
    carrier, ppm = draw(seed)
    preface = frames_of(SHORT_CODE, [modulation], PREFACE_SYMBOLS)
    start = sum(burst_symbols(code, mods[0]) * code.depth for code, mods in preface)
    spacing = burst_symbols(LONG_CODE[modulation], modulation)
    block_symbol = start + spacing + RETURN_AFTER_UW - BLOCKAGE_SAMPLES / 4
    return Link(specs=preface + long_frames(modulation), esn0_db=ESN0_DB[modulation], carrier=carrier,
                clock_ppm=ppm, setup=[(STORE, STORE_FAST), (SEARCH, SEARCH_EIGHT_FRAMES)],
                events=[Event("blockage", block_symbol)], tail=[(SHORT_CODE, [modulation] * 3)],
                dead_blockage=True)


NAMES = {BPSK: "bpsk_6db", QPSK: "qpsk_8db5", PSK8: "8psk_14db"}
# the first two seeds of each run in make ci, the others in make regress
LOW_SEEDS = {"cold": (1, 2, 3, 4), "warm": (5, 7, 6, 8)}
LOW_CASES = {}
for _kind, _seeds in LOW_SEEDS.items():
    for _modulation, _label in NAMES.items():
        for _seed in _seeds:
            _make = cold_low if _kind == "cold" else warm_low
            LOW_CASES[f"{_kind}_{_label}_s{_seed}"] = (_make, _modulation, _seed)


def _register(name, make, modulation, seed, doc):
    async def test(dut):
        await run_link(dut, make(modulation, seed), seed, name)
    test.__name__ = test.__qualname__ = name
    test.__doc__ = doc
    globals()[name] = cocotb.test()(test)


for _name, (_make, _modulation, _seed) in LOW_CASES.items():
    _what = "cold start" if _make is cold_low else "warm return"
    _register(_name, _make, _modulation, _seed,
              f"{_what} at {ESN0_DB[_modulation]} dB {tx.MOD_NAMES[_modulation]} into bursts over 1,200 symbols "
              f"apart: both locks on the carrier, the line kept to the next UW, and that burst delivered.")
