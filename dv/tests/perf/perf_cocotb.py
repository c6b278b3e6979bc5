"""Target measurements on bgl_demod_path: EVM against the floating-point receiver and implementation loss."""

import dataclasses
import math

import cocotb
import numpy as np

import perf_bench as pb
from model.bglmodel import receiver as rx
from model.bglmodel import transaction as tx

ROLLOFF = 0.20
CLOCK_PPM = 50.0
# carrier at the edge of the warm window above the base FCW of 0 (SEARCH_WINDOW reset value)
CARRIER_RS = pb.WINDOW_EDGE_FCW / pb.FCW_PER_RS

EVM_ESN0_DB = 30.0
EVM_TARGET_DB = -40.0
EVM_MIN_SYMBOLS = 2000
EVM_SETTLE_SYMBOLS = 1000  # after the design's UW confirmation and the model's carrier lock
EVM_CODE = tx.Code(120, 16, 2, 2)
EVM_DC_CARRIER_RS = -3e-5

LOSS_SER = 1e-2
LOSS_TARGET_DB = 0.5
LOSS_SYMBOLS = 20000  # counted per Es/N0 point
LOSS_STEPS_DB = (0.0, 0.25, 0.5)  # above the theoretical Es/N0
LOSS_CODE = tx.Code(255, 32, 2, 1)
LOSS_SEED = 40
ACQUISITION_ALLOWANCE = 4000  # symbols before the first UW confirmation
# A cold search with M_acq = 8 may take the eighth-power line Rs/8 off, which a
# stored window of +-Rs/128 would exclude. 8PSK is therefore acquired at 20 dB,
# where a wrong line holds its false lock until the controller tries the other
# line after RETRY ticks (64 cycles each in the harness), and the noise then
# rises to the measured Es/N0. Symbols are counted from 500 symbols after that.
ACQUISITION_8PSK = (6000, 20.0)  # symbols, Es/N0 dB
SETTLE_8PSK = 500
RETRY_TICKS_8PSK = 128


def evm_ratio(design, model, rotation, gain):
    reference = model * np.exp(1j * rotation * np.pi / 4)
    return float(np.sum(np.abs(gain * design - reference) ** 2) / np.sum(np.abs(reference) ** 2))


def window_evm(design, model):
    """(EVM ratio, rotation, gain) of the design against the model after a positive real gain and the
    best rotation by a multiple of pi/4."""
    best = None
    for rotation in range(8):
        reference = model * np.exp(1j * rotation * np.pi / 4)
        gain = np.real(np.vdot(design, reference)) / np.real(np.vdot(design, design))
        if gain <= 0:
            continue
        ratio = evm_ratio(design, model, rotation, gain)
        if best is None or ratio < best[0]:
            best = (ratio, rotation, gain)
    return best


async def evm(dut, carrier_rs):
    """EVM of the symbols out of carrier recovery against the floating-point receiver on the same
    samples: QPSK bursts at Es/N0 30 dB, 50 ppm and roll-off 0.20, -40 dB or better.

    The receiver copies the path in floating point with the same structure, gains and event timing, and
    its DC loop runs the start-up gears and the decision steps. Where it differs: its frequency
    search is a plain floating-point sketch, so its FCW may differ by a fraction of a bin, which its
    carrier loop absorbs before the window; it has no blockage detector (none is needed here); and it
    does not copy frame sync, so its loop keeps M_acq (exact for QPSK bursts at this Es/N0) and the
    M-fold ambiguity is removed as one pi/4 rotation over the window. Nothing else is removed but one
    positive real gain. The receiver must take DC decision steps, which run at any carrier frequency
    once the carrier is locked.
    """
    stimulus = pb.make_stimulus(EVM_CODE, tx.MOD_QPSK, 12000, EVM_ESN0_DB, 31, carrier_rs, CLOCK_PPM, ROLLOFF)
    cfg = pb.config(ROLLOFF, 4)
    log = await pb.Harness(dut).run(stimulus, cfg)
    settings = dataclasses.replace(pb.mirror_settings(cfg, ROLLOFF, 4), dc_gears=True, dc_decisions=True)
    mirror = rx.PathMirror(settings)
    model = mirror.run(stimulus.re, stimulus.im)
    search, carrier = mirror.log["search"], mirror.log["carrier"]
    dut._log.info("design search (sample, mf index, found, offset, fcw) %s; model offset %d, done at mf index %d; "
                  "model seed at symbol %d, carrier lock at symbol %s, %d DC decision steps", log.searches,
                  search.offset, search.done, carrier.seed_start, carrier.lock, len(mirror.log["dc_decisions"].at))

    crec = log.carrier
    seq = crec["seq"]
    design = crec["magnitude"] * np.exp(1j * pb.phase_of(crec["phase"]))
    confirmed = np.flatnonzero(crec["unconfirmed"] == 0)
    assert len(confirmed), "the design never confirmed a UW"
    assert carrier.lock is not None, "the floating-point receiver never locked"
    steps = len(mirror.log["dc_decisions"].at)
    assert steps > 0, "the floating-point receiver took no DC decision step"
    start = max(int(seq[confirmed[0]]), carrier.lock) + EVM_SETTLE_SYMBOLS
    stop = min(int(seq[-1]), len(model) - 1) - 8

    # design seq n against model symbol n + shift
    inside = (seq >= start) & (seq < stop) & (crec["blocked"] == 0)
    shifts = {shift: window_evm(design[inside], model[seq[inside] + shift])[0] for shift in range(-4, 5)}
    shift = min(shifts, key=shifts.get)
    ratio, rotation, gain = window_evm(design[inside], model[seq[inside] + shift])
    count = int(np.sum(inside))
    evm_db = 10 * math.log10(ratio)

    blocks = []
    for first in range(start, stop - 500, 1000):
        part = inside & (seq >= first) & (seq < first + 1000)
        blocks.append(10 * math.log10(evm_ratio(design[part], model[seq[part] + shift], rotation, gain)))
    dut._log.info("EVM %.2f dB over %d symbols (seq %d to %d), sequence shift %d, rotation %d x pi/4, gain %.4f; "
                  "worst 1,000-symbol block %.2f dB", evm_db, count, start, stop, shift, rotation, gain, max(blocks))
    dut._log.info("EVM of each 1,000-symbol block from seq %d: %s dB", start, ", ".join(f"{b:.2f}" for b in blocks))
    dut._log.info("saturation mask %#x, %d clipped ADC samples", log.saturation_mask, stimulus.clipped)
    assert count >= EVM_MIN_SYMBOLS, f"only {count} symbols after lock, {EVM_MIN_SYMBOLS} needed"
    assert evm_db <= EVM_TARGET_DB, f"EVM {evm_db:.2f} dB over {count} symbols, target {EVM_TARGET_DB} dB"


@cocotb.test()
async def evm_30db(dut):
    """EVM with the carrier at the window edge."""
    await evm(dut, CARRIER_RS)


@cocotb.test()
async def evm_30db_carrier_at_dc(dut):
    """EVM with the carrier at -3e-5 Rs, where the repeated UW and header put a mean at DC."""
    await evm(dut, EVM_DC_CARRIER_RS)


# IMPLEMENTATION LOSS
def payload_symbol_errors(log, stimulus, modulation, first_symbol=0):
    """(errors, symbols, left out) of the design's payload decisions after UW confirmation.

    Demapper symbols of SEC_PAYLOAD sections that are not erased are matched
    with the transmitted symbols from first_symbol on. The sequence offset is
    taken from the first payload section, trying every sent payload and
    keeping the one with the fewest errors.
    """
    demap = log.demap
    seq, bits = demap["seq"], demap["bits"]
    counted = (demap["section"] == pb.SEC_PAYLOAD) & (demap["erased"] == 0)
    # a payload behind a failed header runs as 8PSK; it is left out and reported
    other = counted & (demap["modulation"] != modulation)
    counted &= ~other
    ks = stimulus.schedule.symbols_k()
    width = tx.bits_per_symbol(modulation)
    labels = np.array([tx.LABEL_OF_K[k % 8] for k in range(8)]) >> (3 - width)
    decided = bits[counted] >> (3 - width)
    counted_seq = seq[counted]
    if len(counted_seq) == 0:
        raise AssertionError("no confirmed payload symbol")
    section = counted_seq[:np.argmax(np.diff(counted_seq) != 1) + 1] if np.any(np.diff(counted_seq) != 1) \
        else counted_seq
    best = None
    for first in stimulus.payload_first:
        offset = int(first - section[0])
        sent = ks[section + offset]
        errors = int(np.sum(labels[sent] != decided[:len(section)]))
        if best is None or errors < best[0]:
            best = (errors, offset)
    offset = best[1]
    position = counted_seq + offset
    if position.max() >= len(ks):
        raise AssertionError("payload symbols beyond the transmitted stream")
    in_payload = np.zeros(len(ks), dtype=bool)
    for first, length in zip(stimulus.payload_first, stimulus.payload_length):
        in_payload[first:first + length] = True
    outside = int(np.sum(~in_payload[position]))
    if outside:
        raise AssertionError(f"{outside} payload decisions map outside the sent payloads (offset {offset})")
    late = position >= first_symbol
    errors = labels[ks[position[late]]] != decided[late]
    return int(np.sum(errors)), len(errors), int(np.sum(other))


async def implementation_loss(dut, modulation):
    order = 2 ** tx.bits_per_symbol(modulation)
    m_acq = 8 if modulation == tx.MOD_8PSK else 4
    theory_db = rx.psk_esn0_at(order, LOSS_SER)
    eighth = modulation == tx.MOD_8PSK
    cfg = pb.config(ROLLOFF, m_acq, **({"RETRY": RETRY_TICKS_8PSK} if eighth else {}))
    acquisition = ACQUISITION_8PSK if eighth else None
    first_symbol = ACQUISITION_8PSK[0] + SETTLE_8PSK if eighth else 0
    payload_share = tx.payload_symbol_count(LOSS_CODE.payload_bytes, modulation) / (
        tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(LOSS_CODE.payload_bytes, modulation))
    symbols = int(LOSS_SYMBOLS / payload_share * 1.05) + (first_symbol if eighth else ACQUISITION_ALLOWANCE)
    harness = pb.Harness(dut)
    points = []
    for index, step in enumerate(LOSS_STEPS_DB):
        esn0_db = theory_db + step
        stimulus = pb.make_stimulus(LOSS_CODE, modulation, symbols, esn0_db, LOSS_SEED + index, CARRIER_RS,
                                    CLOCK_PPM, ROLLOFF, acquisition=acquisition)
        log = await harness.run(stimulus, cfg)
        errors, count, other = payload_symbol_errors(log, stimulus, modulation, first_symbol)
        ser = errors / count
        found = [f"{s[3] / pb.FCW_PER_RS:+.5f}" for s in log.searches if s[2]]
        dut._log.info("%s at %.3f dB: %d symbol errors in %d payload symbols, SER %.3e (theory %.3e); lines "
                      "found at %s Rs; frame lock at matched-filter sample %s; %d payload symbols of another "
                      "modulation left out; %d clipped ADC samples",
                      tx.MOD_NAMES[modulation], esn0_db, errors, count, ser, rx.psk_ser(order, esn0_db),
                      ", ".join(found), log.first_event(5), other, stimulus.clipped)
        assert count >= LOSS_SYMBOLS, f"{count} payload symbols counted at {esn0_db:.2f} dB, {LOSS_SYMBOLS} needed"
        assert errors > 0, f"no symbol error at {esn0_db:.2f} dB, the SER curve cannot be fitted"
        points.append((esn0_db, ser))

    # straight line through log10(SER) against Es/N0, solved for the target SER
    esn0 = np.array([p[0] for p in points])
    log_ser = np.log10([p[1] for p in points])
    slope, intercept = np.polyfit(esn0, log_ser, 1)
    assert slope < 0, f"SER does not fall with Es/N0: {points}"
    measured_db = (math.log10(LOSS_SER) - intercept) / slope
    loss_db = measured_db - theory_db
    dut._log.info("%s: SER %.0e at %.3f dB, theory %.3f dB, implementation loss %.3f dB (target %.1f dB)",
                  tx.MOD_NAMES[modulation], LOSS_SER, measured_db, theory_db, loss_db, LOSS_TARGET_DB)
    assert abs(loss_db) <= LOSS_TARGET_DB, (f"{tx.MOD_NAMES[modulation]} implementation loss {loss_db:.3f} dB, "
                                            f"target {LOSS_TARGET_DB} dB")


@cocotb.test()
async def implementation_loss_qpsk(dut):
    """QPSK payload SER at the theoretical Es/N0 for 1e-2 and 0.25 and 0.5 dB above it, at least 20,000
    symbols each after UW confirmation, AWGN, 50 ppm, roll-off 0.20, carrier 2^23 FCW (the SEARCH_WINDOW
    edge) above the base FCW and found by a cold search with M_acq = 4. A line through log10(SER) gives
    the Es/N0 at 1e-2, which must be within 0.5 dB of the SciPy curve."""
    await implementation_loss(dut, tx.MOD_QPSK)


@cocotb.test()
async def implementation_loss_8psk(dut):
    """8PSK payload SER as for QPSK, with M_acq = 8. The first 6,000 symbols run at 20 dB so that the
    cold search and, if it takes the line Rs/8 off, the controller's retry settle before the noise rises;
    symbols are counted from 500 symbols after that."""
    await implementation_loss(dut, tx.MOD_8PSK)


@cocotb.test()
async def wrong_line_retry_8psk(dut):
    """8PSK at 13.80 dB with M_acq = 8 from a cold start, where the search takes the line Rs/8 off:
    the controller must reach frame lock within 12,000 symbols through its retry of the other line.

    Seen failing: the false carrier lock drops and returns every few hundred symbols, each change
    clears the retry timer, and the path never leaves the wrong line.
    """
    cfg = pb.config(ROLLOFF, 8, RETRY=RETRY_TICKS_8PSK)
    esn0_db = rx.psk_esn0_at(8, LOSS_SER) + 0.25
    stimulus = pb.make_stimulus(LOSS_CODE, tx.MOD_8PSK, 12000, esn0_db, LOSS_SEED + 1, CARRIER_RS, CLOCK_PPM,
                                ROLLOFF)
    log = await pb.Harness(dut).run(stimulus, cfg)
    found = [f"{s[3] / pb.FCW_PER_RS:+.5f}" for s in log.searches if s[2]]
    states = [event[2] for event in log.events]
    entries = sum(1 for before, now in zip(states, states[1:]) if now == 4 and before != 4)
    frame_lock = log.first_event(5)
    dut._log.info("lines found at %s Rs (carrier %+.5f Rs), %d entries to tracking, frame lock at matched-filter "
                  "sample %s", ", ".join(found), CARRIER_RS, entries, frame_lock)
    assert frame_lock is not None, f"no frame lock in {len(stimulus.re) // 4} symbols, {entries} entries to tracking"
