import copy
import dataclasses

import cocotb
import numpy as np

from bdm_bench import (Bench, RegisterAccess, build_paths, check_reports, decode_report, decoder_counter_errors,
                       log_status, log_summary, make_stimulus)
from acquisition_cases import DC_CASES, DISABLE_CASES
from bdm_cases import CODE_SHORT, QPSK, configure, lenient_before
from model.bglmodel import channel as chm
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

# REGISTERS (interface specification, Registers)
CTRL = 0x008
IRQ_STATUS = 0x080
IRQ_RAW = 0x088
PATH_STATE = 0x100
PATH_FCW = 0x104
PATH_INTEGRATOR = 0x108
PATH_BURSTS = 0x120
PATH_UW_MISSES = 0x124
PATH_HEADER_FAILS = 0x128
PATH_COLD_ACQS = 0x134
PATH_STRIDE = 0x40

CTRL_ENABLE = 0x1
STATE_IDLE = 0
STATE_COLD = 1
LOCK_BITS = 0x70  # timing, carrier and frame lock
TIMING_CARRIER = 0x30
FRAME_LOCK = 0x40
IRQ_FRAME_LOCK = 4  # path p gained frame lock, bit 4 + 4p

FCW_PER_RS = 2.0**32 / 4
COLD_SYMBOLS = 2048
# cold budget, then the UW hunt and a frame boundary
DELIVERY_SYMBOLS = 3072
ON_CARRIER_RS = 1e-3
TICK_CYCLES = 40
POLL_CYCLES = 64

# RS(40,24), m = 1, D = 3: a lost burst leaves 14 erasures per codeword, which p = 16 repairs
CODE = tx.Code(40, 16, 1, 3)
BURST_OVERHEAD = tx.UW_LENGTH + tx.HEADER_SYMBOLS
FRAME_SYMBOLS = CODE.depth * (BURST_OVERHEAD + tx.payload_symbol_count(CODE.payload_bytes, QPSK))


def channel_args(seed, frequency, level=400.0):
    rng = np.random.default_rng([seed, 17])
    return dict(rolloff=0.20, esn0_db=20.0, frequency=frequency, clock_ppm=float(rng.uniform(-50, 50)),
                phase=float(rng.uniform(-np.pi, np.pi)), timing=float(rng.uniform(0, 1)), level=level)


def qpsk_specs(symbols):
    return [(CODE, [QPSK] * CODE.depth) for _ in range(-(-symbols // FRAME_SYMBOLS))]


def bursts_with_start(schedule):
    """(position, frame index, b, UW start, payload end) of every burst."""
    out = []
    for position, (frame_index, burst) in enumerate(schedule.bursts):
        start = schedule.burst_start[position]
        out.append((position, frame_index, burst.header.b, start, start + burst.symbol_count()))
    return out


class PathPoll:
    """PATH_STATE, PATH_FCW and PATH_INTEGRATOR of each path every POLL_CYCLES cycles."""

    def __init__(self, bench, registers, paths):
        self.bench = bench
        self.registers = registers
        self.paths = paths
        self.rows = []  # (sample, path, state, fcw, integrator)

    async def run(self):
        while True:
            for path in range(self.paths):
                base = PATH_STRIDE * path
                position = self.bench.position
                state, _ = await self.registers.read(PATH_STATE + base)
                fcw, _ = await self.registers.read(PATH_FCW + base)
                integrator, _ = await self.registers.read(PATH_INTEGRATOR + base)
                self.rows.append((position, path, state, signed32(fcw), signed32(integrator)))
            await self.bench.wait_cycles(POLL_CYCLES)


def signed32(value):
    return value - (1 << 32) if value & 0x80000000 else value


def frequency_error_rs(row, carrier_rs):
    _, _, _, fcw, integrator = row
    total = signed32((fcw + integrator) & 0xFFFFFFFF)
    return total / FCW_PER_RS - carrier_rs


def on_carrier(row, carrier_rs):
    state = row[2]
    return state & TIMING_CARRIER == TIMING_CARRIER and abs(frequency_error_rs(row, carrier_rs)) < ON_CARRIER_RS


def state_changes(rows, path):
    changes = []
    for row in rows:
        if row[1] != path:
            continue
        if not changes or changes[-1][2] & 0x77 != row[2] & 0x77:
            changes.append(row)
    return changes


def log_changes(dut, rows, path, carrier_rs, origin=0):
    for row in state_changes(rows, path):
        dut._log.info("path %d symbol %7.1f: PATH_STATE %#06x, FCW %+.5f Rs, total less the carrier %+.2e Rs",
                      path, (row[0] - origin) / 4, row[2], row[3] / FCW_PER_RS, frequency_error_rs(row, carrier_rs))


def report(dut, errors):
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def finish(dut, bench, registers, stimulus, checks, last, esn0_checked=True):
    limit = int(len(stimulus.words) * 1.2) + 20000
    await bench.drain(3000, limit)
    codewords = bench.codewords()
    packets = bench.reports()
    scoreboard = sb.Scoreboard(stimulus.schedule, checks)
    scoreboard.compare(codewords, last)
    strict = {i for i in range(len(stimulus.schedule.frames)) if scoreboard.check_for(i).strict}
    errors = list(scoreboard.errors)
    checked = stimulus
    if not esn0_checked:
        channel = copy.copy(stimulus.channel)
        channel.esn0_db = None
        checked = dataclasses.replace(stimulus, channel=channel)
    errors += check_reports(packets, checked, strict, codewords=codewords)
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    log_summary(dut, scoreboard, stimulus, bench)
    await log_status(dut, registers)
    return scoreboard, packets, errors


# DC OFFSET AT START-UP
DC_RMS = 450.0


def add_dc(stimulus, offset):
    """Add a complex DC offset to the quantized samples; no rail may be reached."""
    re, im = chm.unpack_samples(stimulus.words)
    re = re + int(round(offset.real))
    im = im + int(round(offset.imag))
    clipped = int(np.sum((re > chm.ADC_MAX) | (re < chm.ADC_MIN) | (im > chm.ADC_MAX) | (im < chm.ADC_MIN)))
    assert clipped == 0 and stimulus.clipped == 0, f"stimulus: {clipped + stimulus.clipped} samples reach a rail"
    stimulus.words = chm.pack_samples(re, im)


async def dc_startup(dut, seed, dc_rms, frequency):
    rng = np.random.default_rng([seed, 29])
    angle = float(rng.uniform(-np.pi, np.pi))
    specs = qpsk_specs(DELIVERY_SYMBOLS + 3 * FRAME_SYMBOLS)
    tail_index = len(specs)
    stimulus = make_stimulus(specs, seed, channel_args(seed, frequency, DC_RMS),
                             tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    add_dc(stimulus, dc_rms * DC_RMS * np.exp(1j * angle))
    schedule = stimulus.schedule
    checks = lenient_before(schedule, DELIVERY_SYMBOLS)
    checks[tail_index] = sb.FrameCheck(strict=False)
    assert sum(1 for i in range(tail_index) if i not in checks) >= 2, "stimulus: too few frames after the budget"
    dut._log.info("carrier %+.4f Rs, DC offset %.1f x RMS at %+.2f rad, %d samples", frequency, dc_rms, angle,
                  len(stimulus.words))

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    poll = PathPoll(bench, registers, 1)
    poller = cocotb.start_soon(poll.run())
    bench.load(stimulus.words)
    # The reported Es/N0 is not checked, because the model has no DC loop. The block's M2M4 estimate also
    # counts the offset that its DC loop has not yet removed, which at 1.5 times the RMS still cost 1.5 to
    # 3 dB against the model on the samples without the offset, 4,000 to 6,700 symbols after the start.
    scoreboard, _, errors = await finish(dut, bench, registers, stimulus, checks, tail_index - 1,
                                         esn0_checked=False)
    poller.cancel()

    rows = poll.rows
    log_changes(dut, rows, 0, frequency)
    first = next((row for row in rows if on_carrier(row, frequency)), None)
    at_budget = next((row for row in rows if row[0] >= 4 * COLD_SYMBOLS), None)
    if first is None or first[0] > 4 * COLD_SYMBOLS:
        errors.append(f"both locks on the carrier first at symbol {None if first is None else first[0] / 4}, "
                      f"budget {COLD_SYMBOLS}")
    if at_budget is None:
        errors.append("no status read after the cold budget")
    elif not on_carrier(at_budget, frequency):
        errors.append(f"symbol {at_budget[0] / 4:.0f}: PATH_STATE {at_budget[2]:#06x}, total frequency "
                      f"{frequency_error_rs(at_budget, frequency):+.2e} Rs off the carrier, expected both locks "
                      f"within {ON_CARRIER_RS} Rs")
    report(dut, errors)


# DISABLED PATH
DISABLE_SYMBOL = 3100
DISABLED_SYMBOLS = 1500
# cycles from the CTRL write response to the status read that must show the new state
EFFECT_CYCLES = 16


def mid_payload(schedule, symbol):
    """Middle of the first payload that ends after symbol."""
    for position, (_, burst) in enumerate(schedule.bursts):
        start = schedule.burst_start[position] + BURST_OVERHEAD
        end = schedule.burst_start[position] + burst.symbol_count()
        if end > symbol + 40:
            return max(symbol, (start + end) // 2)
    raise AssertionError("stimulus: no payload after the disable point")


async def read_paths(registers, address, paths):
    return [(await registers.read(address + PATH_STRIDE * path))[0] for path in range(paths)]


async def disabled_path(dut, seed, frequency):
    paths = build_paths()
    specs = qpsk_specs(DISABLE_SYMBOL + DISABLED_SYMBOLS + DELIVERY_SYMBOLS + 4 * FRAME_SYMBOLS)
    tail_index = len(specs)
    stimulus = make_stimulus(specs, seed, channel_args(seed, frequency), tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    schedule = stimulus.schedule
    channel = stimulus.channel
    disable_symbol = mid_payload(schedule, DISABLE_SYMBOL)
    enable_symbol = disable_symbol + DISABLED_SYMBOLS
    bursts = bursts_with_start(schedule)
    # no report for the burst cut by the disable or any later one up to the enable
    silent = {(schedule.frames[f].frame_count, b): start for _, f, b, start, end in bursts
              if end > disable_symbol and start < enable_symbol}
    # frames sent whole while disabled must not leave the decoder
    dark_frames = [f for f in range(tail_index)
                   if all(disable_symbol <= start < enable_symbol for _, g, _, start, _ in bursts if g == f)]
    checks = lenient_before(schedule, DELIVERY_SYMBOLS)
    for index in range(tail_index + 1):
        start = min(start for _, g, _, start, _ in bursts if g == index)
        end = max(end for _, g, _, _, end in bursts if g == index)
        if end > disable_symbol - 200 and start < enable_symbol + DELIVERY_SYMBOLS:
            checks[index] = sb.FrameCheck(strict=False)
    checks[tail_index] = sb.FrameCheck(strict=False)
    assert sum(1 for i in range(tail_index) if i not in checks) >= 3, "stimulus: too few checked frames"
    dut._log.info("carrier %+.4f Rs; disable at symbol %d, enable at %d; bursts without report %s, frames %s "
                  "sent while disabled", frequency, disable_symbol, enable_symbol, sorted(silent), dark_frames)

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    ctrl, _ = await registers.read(CTRL)
    poll = PathPoll(bench, registers, paths)
    poller = cocotb.start_soon(poll.run())
    bench.load(stimulus.words)
    errors = []

    # disable in mid-payload
    disable_sample = int(channel.sample_of_symbol(disable_symbol))
    await bench.run_until(lambda: bench.position >= disable_sample, 4 * disable_sample, "disable point")
    before = await read_paths(registers, PATH_STATE, paths)
    for path, state in enumerate(before):
        if state & FRAME_LOCK == 0:
            errors.append(f"path {path}: PATH_STATE {state:#06x} before the disable, the case needs frame lock")
    assert await registers.write(CTRL, ctrl & ~CTRL_ENABLE) == 0, "CTRL write refused"
    disabled_at = bench.position
    await bench.wait_cycles(EFFECT_CYCLES)
    states = await read_paths(registers, PATH_STATE, paths)
    counts = await read_paths(registers, PATH_BURSTS, paths)
    framing = [await read_paths(registers, address, paths) for address in (PATH_UW_MISSES, PATH_HEADER_FAILS)]
    assert await registers.write(IRQ_STATUS, 0xFFFFFFFF) == 0, "IRQ_STATUS write refused"
    for path, state in enumerate(states):
        if state & 7 != STATE_IDLE or state & LOCK_BITS:
            errors.append(f"path {path}: PATH_STATE {state:#06x} {EFFECT_CYCLES} cycles after CTRL.enable was "
                          "cleared, expected idle with timing, carrier and frame lock clear")
    dut._log.info("disabled at sample %d: PATH_STATE %s before, %s after; PATH bursts %s", disabled_at,
                  [hex(s) for s in before], [hex(s) for s in states], counts)

    # held idle
    enable_sample = int(channel.sample_of_symbol(enable_symbol))
    first_row = len(poll.rows)
    await bench.run_until(lambda: bench.position >= enable_sample, 4 * DISABLED_SYMBOLS * 4, "enable point")
    held = [row for row in poll.rows[first_row:] if row[0] > disabled_at]
    for row in held:
        if row[2] & 7 != STATE_IDLE or row[2] & LOCK_BITS:
            errors.append(f"path {row[1]}: PATH_STATE {row[2]:#06x} at symbol {row[0] / 4:.0f} while disabled")
            break
    after = await read_paths(registers, PATH_BURSTS, paths)
    for path, (first, last) in enumerate(zip(counts, after)):
        if first != last:
            errors.append(f"path {path}: PATH bursts went from {first} to {last} while disabled")
    for name, address, before_disable in zip(("UW misses", "header failures"), (PATH_UW_MISSES, PATH_HEADER_FAILS),
                                             framing):
        for path, (first, last) in enumerate(zip(before_disable, await read_paths(registers, address, paths))):
            if first != last:
                errors.append(f"path {path}: PATH {name} went from {first} to {last} while disabled")
    raw, _ = await registers.read(IRQ_RAW)
    for path in range(paths):
        if raw >> (IRQ_FRAME_LOCK + 4 * path) & 1:
            errors.append(f"path {path}: IRQ_RAW {raw:#x}, frame lock gained while disabled")

    # enable again
    cold_before = await read_paths(registers, PATH_COLD_ACQS, paths)
    assert await registers.write(CTRL, ctrl) == 0, "CTRL write refused"
    enabled_at = bench.position
    await bench.wait_cycles(EFFECT_CYCLES)
    states = await read_paths(registers, PATH_STATE, paths)
    for path, state in enumerate(states):
        if state & 7 != STATE_COLD or state & LOCK_BITS:
            errors.append(f"path {path}: PATH_STATE {state:#06x} {EFFECT_CYCLES} cycles after CTRL.enable was "
                          "set, expected a cold search")
    dut._log.info("enabled at sample %d: PATH_STATE %s", enabled_at, [hex(s) for s in states])

    scoreboard, packets, stream_errors = await finish(dut, bench, registers, stimulus, checks, tail_index - 1)
    poller.cancel()
    errors += stream_errors
    cold_after = await read_paths(registers, PATH_COLD_ACQS, paths)
    dut._log.info("cold acquisitions %s at the enable, %s at the end", cold_before, cold_after)
    for path in range(paths):
        log_changes(dut, poll.rows, path, frequency)

    # The selector of the diversity build reports missing and aborted bursts, so only path reports count.
    for index, packet in enumerate(packets):
        fields = decode_report(packet)
        key = (fields["frame_count"], fields["b"])
        if key in silent and not (paths > 1 and fields["kind"] == 1):
            errors.append(f"path {fields['path']} report {index} for burst {key[1]} of frame count {key[0]}, UW at "
                          f"symbol {silent[key]}, which was cut or sent while disabled ({disable_symbol} to "
                          f"{enable_symbol})")
    for index, _ in scoreboard.matched:
        if index in dark_frames:
            errors.append(f"frame {index}, sent whole while the path was disabled, left the decoder")
    report(dut, errors)


def _register(name, body, arguments):
    async def test(dut):
        await body(dut, *arguments)
    test.__name__ = test.__qualname__ = name
    globals()[name] = cocotb.test()(test)


for _name, _arguments in DC_CASES.items():
    _register(_name, dc_startup, _arguments)
for _name, _arguments in DISABLE_CASES.items():
    _register(_name, disabled_path, _arguments)
