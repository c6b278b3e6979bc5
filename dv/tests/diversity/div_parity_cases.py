import dataclasses
import random

import cocotb
import numpy as np

from bdm_bench import RegisterAccess, decode_report, decoder_counter_errors, log_status, register_map, unmapped_addresses
from bdm_cases import (BPSK, CHANNEL, CODE_DEEP, CODE_HALF, CODE_MIXED, CODE_SHORT, CODE_SINGLE, CODE_SMALL, LOCK_SYMBOLS,
                       PSK8, QPSK, corrupt_burst, interrupt_and_clear_errors, missing_checks, random_field_value,
                       stream_checks, traffic_specs, warm_up)
from bdm_directed import (check_after, cut_after_first_header, expect_lost, expect_register, lenient_frames,
                          slip_in_payload, solo_codes, wait_for_sample)
from bdm_registers import bvalid_within, send_address, send_data
from bdm_stats import REPORT_FIFO_PACKETS
from div_bench import (COMMAND, DIVERSITY, IRQ_ENABLE, IRQ_RAW, PATHS, SEL_ABSENT, SEL_COUNTERS,
                       SEL_HEADER_MISMATCHES, SEL_LATE_BYTES, SEL_OVERFLOWS, DualBench, check_path_reports,
                       check_selection_reports, make_dual_stimulus, path_base, read_selector_counters, split_reports)
from div_top_cases import (CLEAN, block_symbols, burst_position, exact_checks, finish_dual, open_dual,
                           payload_span, report, skewed, touched)
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

# REGISTERS (interface specification)
TICK_COUNT = 0x060
SEARCH_WINDOW = 0x01C
STORE_ERROR = 0x048
IRQ_STATUS = 0x080
COMMAND_RESTART = 0x1
SLVERR = 2

# path block offsets
STATE = 0x00
BURSTS = 0x20
HEADER_FAILS = 0x28
SLIPS = 0x2C
COLD_ACQS = 0x34

FRAME_LOCK = 6


def irq_bit(path, source):
    """Interrupt bit of a path source: 0 gained lock, 1 lost lock, 2 blockage, 3 slip."""
    return 4 + 4 * path + source


# OFFSET STORE WINDOW
STORE_ENTRIES = 16
STORE_FCW = 0x0
STORE_DRIFT = 0x4
STORE_STAMP = 0x8
STORE_INFO = 0xC
STORE_INFO_STALE = 0x100


def store_address(path, entry, word):
    return 0x400 + 0x100 * path + 0x10 * entry + word


def store_words():
    return [(path, entry, word) for path in range(PATHS) for entry in range(STORE_ENTRIES)
            for word in (STORE_FCW, STORE_DRIFT, STORE_STAMP, STORE_INFO)]


async def reset_value_errors(registers):
    """Every register of the diversity map and every offset store word against its reset value."""
    errors = []
    for register in register_map(PATHS):
        value, response = await registers.read(register.address)
        if response != 0:
            errors.append(f"{register.name}: read answered {response}")
        elif register.reset is not None and value != register.reset:
            errors.append(f"{register.name}: {value:#010x}, reset value {register.reset:#010x}")
        elif value & ~register.mask:
            errors.append(f"{register.name}: unlisted bits set in {value:#010x}")
    for path, entry, word in store_words():
        value, response = await registers.read(store_address(path, entry, word))
        if (value, response) != (0, 0):
            errors.append(f"path {path} store entry {entry} word {word:#x}: {value:#x} resp {response}, reset value 0")
    return errors


# STIMULUS HELPERS
def path_copy(schedule, broken):
    """A copy of the schedule for one path, with the headers of broken (frame, b, header or None) replaced."""
    copy = tx.Schedule(frames=schedule.frames, bursts=[(f, dataclasses.replace(burst)) for f, burst in schedule.bursts],
                       burst_start=list(schedule.burst_start))
    for frame_index, b, header in broken:
        corrupt_burst(copy, frame_index, b, header)
    return copy


def broken_headers(per_path):
    """path_schedules for make_dual_stimulus: per_path[p] lists (frame, b, header or None) broken on path p."""
    return lambda schedule: [path_copy(schedule, per_path[path]) for path in range(PATHS)]


def frame_key(schedule, frame_index, b):
    return schedule.frames[frame_index].frame_count, b


def reported_keys(packets):
    return {(decode_report(packet)["frame_count"], decode_report(packet)["b"]) for packet in packets}


def no_report_errors(per_path, schedule, lost):
    """A burst whose header failed on a path gets no report from that path."""
    errors = []
    for path in range(PATHS):
        seen = reported_keys(per_path[path])
        for frame_index, b in lost.get(path, ()):
            if frame_key(schedule, frame_index, b) in seen:
                errors.append(f"path {path} reported burst {b} of frame {frame_index}, whose header failed there")
    return errors


def copy_expectation(schedule, lost):
    """expect_selection: a burst lost on one path only is taken whole from the other path, and one lost on
    both leaves as missing."""
    lost_on = {}
    for path in range(PATHS):
        for frame_index, b in lost.get(path, ()):
            lost_on.setdefault(frame_key(schedule, frame_index, b), set()).add(path)

    def expect(position, selection):
        paths = lost_on.get((selection.frame_count, selection.b))
        if paths is None:
            return [] if selection.copy else [f"burst {selection.b} of frame {selection.frame_count}: no byte taken "
                                              "with both copies sent"]
        wanted = 0 if len(paths) == PATHS else 2 - min(paths)
        if selection.copy != wanted:
            return [f"burst {selection.b} of frame {selection.frame_count}, header failed on path(s) {sorted(paths)}: "
                    f"copy {selection.copy}, expected {wanted}"]
        return []
    return expect


async def path_counters(registers, offset):
    values = []
    for path in range(PATHS):
        value, _ = await registers.read(path_base(path) + offset)
        values.append(value)
    return values


async def run_until_symbol(bench, stimulus, symbol, what):
    """Run until path 0 has taken the samples up to a symbol."""
    sample = int(stimulus.channel.sample_of_symbol(symbol))
    await bench.run_until(lambda: bench.position >= sample, 4 * sample + 20000, what)


async def selector_quiet_errors(registers, what=(SEL_HEADER_MISMATCHES, SEL_OVERFLOWS)):
    names = {SEL_LATE_BYTES: "SEL_LATE_BYTES", SEL_HEADER_MISMATCHES: "SEL_HEADER_MISMATCHES",
             SEL_OVERFLOWS: "SEL_OVERFLOWS", SEL_ABSENT: "SEL_ABSENT"}
    errors = []
    for address in what:
        value, _ = await registers.read(address)
        if value:
            errors.append(f"{names[address]} {value}, expected 0")
    return errors


# MIXED-CODE STREAMS
async def dual_stream(dut, codes, frames, seed, channels, gap_mean=None):
    """Cold start on both paths, then frames of mixed codes and modulations with 30 % backpressure on both
    output streams; the selected stream, each path's reports and every selection report are checked."""
    rng = np.random.default_rng(seed)
    specs = warm_up(rng, choices=tx.MODULATIONS) + traffic_specs(rng, codes, frames)
    stimulus = make_dual_stimulus(specs, seed, channels, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    checks, last = stream_checks(stimulus.schedule, 1)
    bench, registers = await open_dual(dut, stimulus.channel.rolloff, seed=seed, data_pause=0.3, report_pause=0.3)
    gap = bench.sparse_gap(gap_mean) if gap_mean else None
    bench.load_paths([p.words for p in stimulus.paths], gap)
    dut._log.info("path 1 %.1f symbols behind, Es/N0 %.1f and %.1f dB, %d frames", -channels[1]["timing"],
                  channels[0]["esn0_db"], channels[1]["esn0_db"], len(stimulus.schedule.frames))

    def expect(position, selection):
        return [] if selection.copy else [f"burst {selection.b} of frame {selection.frame_count}: no byte taken"]

    # the drain's watchdog assumes one sample per cycle, so the sparse samples are waited for here
    limit = int(len(bench.words) * (1 + (gap_mean or 0)) * 1.2) + 20000
    await bench.run_until(lambda: bench.position >= len(bench.words), limit, "end of samples")
    result = await finish_dual(dut, bench, registers, stimulus, checks, last, quiet_cycles=4000,
                               expect_selection=expect)
    errors = result["errors"] + await selector_quiet_errors(registers)
    for name, offset in (("slips", SLIPS), ("header failures", HEADER_FAILS)):
        values = await path_counters(registers, offset)
        if any(values):
            errors.append(f"path {name} {values}, none sent")
    report(dut, errors)


def skewed_channel(symbols, **changes):
    return skewed(dict(CHANNEL, **changes), symbols)


@cocotb.test()
async def stream_dense_skewed(dut):
    """Mixed codes at one sample per cycle, path 1 37.3 symbols behind at 3 dB less Es/N0 and another phase."""
    channels = [CHANNEL, skewed_channel(37.3, esn0_db=12.0, phase=-1.3, frequency=0.092)]
    await dual_stream(dut, CODE_SMALL, 4, SEED + 60, channels)


@cocotb.test()
async def stream_sparse_skewed(dut):
    """Mixed codes at half a sample per cycle with random gaps, roll-off 0.35, path 1 141.7 symbols behind
    at 3 dB more Es/N0."""
    base = dict(rolloff=0.35, frequency=-0.11, clock_ppm=-50.0)
    channels = [dict(CHANNEL, **base), skewed_channel(141.7, esn0_db=18.0, phase=2.2, **base)]
    await dual_stream(dut, CODE_SMALL[1:], 2, SEED + 61, channels, gap_mean=1.0)


@cocotb.test()
async def stream_dense_long_skewed(dut):
    """Every code of the mix twice at one sample per cycle, the paths 90.6 symbols apart at 15 and 13 dB."""
    base = dict(frequency=0.12, timing=0.05)
    channels = [dict(CHANNEL, **base), skewed(dict(CHANNEL, esn0_db=13.0, phase=0.2, **base), 90.6)]
    await dual_stream(dut, CODE_MIXED, 14, SEED + 62, channels)


@cocotb.test()
async def stream_sparse_long_skewed(dut):
    """Every code of the mix at about 0.4 samples per cycle, roll-off 0.10, the paths 12.2 symbols apart."""
    base = dict(rolloff=0.10, frequency=-0.05, clock_ppm=-50.0, timing=0.95)
    channels = [dict(CHANNEL, **base), skewed(dict(CHANNEL, esn0_db=17.0, phase=-2.5, **base), 12.2)]
    await dual_stream(dut, CODE_MIXED, 7, SEED + 63, channels, gap_mean=1.5)


# MISSING BURSTS
async def header_run(dut, seed, specs, channels, lost, checks_for, setup=None):
    """Frames with headers broken per path (lost[path] of (frame, b, header or None)); returns (bench,
    registers, result, errors) with the per-path report and header failure checks done."""
    stimulus = make_dual_stimulus(specs, seed, channels, tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  path_schedules=broken_headers(lost))
    schedule = stimulus.schedule
    checks, last = stream_checks(schedule, 1)
    checks_for(schedule, checks)
    damaged = {path: [(f, b) for f, b, _ in lost[path]] for path in range(PATHS)}
    first = min(f for path in range(PATHS) for f, _, _ in lost[path])
    bench, registers = await open_dual(dut, stimulus.channel.rolloff, seed=seed, setup=setup)
    bench.load_paths([p.words for p in stimulus.paths])
    # header failures before the first broken header come from acquisition and are not counted here
    await run_until_symbol(bench, stimulus, schedule.burst_start[burst_position(schedule, first)] - 200,
                           "first broken header")
    failures_before = await path_counters(registers, HEADER_FAILS)
    result = await finish_dual(dut, bench, registers, stimulus, checks, last, damaged=damaged,
                               expect_selection=copy_expectation(schedule, damaged))
    errors = result["errors"] + no_report_errors(result["per_path"], schedule, damaged)
    failures = await path_counters(registers, HEADER_FAILS)
    added = [after - before for after, before in zip(failures, failures_before)]
    sent = [len(lost[path]) for path in range(PATHS)]
    if added != sent:
        errors.append(f"header failures per path rose by {added} over the broken headers, {sent} sent")
    errors += await selector_quiet_errors(registers)
    return bench, registers, result, errors


@cocotb.test()
async def missing_burst_one_path(dut):
    """Headers that fail the CRC on one path only, both bursts of a D = 2 frame on different paths: the
    other copy passes whole, so every frame decodes with no erasure, and the failing path gives no
    report and counts the failure."""
    seed = SEED + 64
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_DEEP, [QPSK, PSK8, QPSK, BPSK]), (CODE_HALF, [PSK8, PSK8]), (CODE_SHORT, [QPSK, QPSK]),
              (CODE_HALF, [QPSK, BPSK])]
    lost = {0: [(first, 2, None), (first + 2, 1, None)], 1: [(first + 1, 1, None), (first + 2, 0, None)]}
    channels = [CLEAN, skewed(CLEAN)]
    bench, registers, result, errors = await header_run(dut, seed, specs, channels, lost,
                                                        lambda schedule, checks: exact_checks(schedule, checks))
    report(dut, errors)


@cocotb.test()
async def missing_burst_both_paths(dut):
    """Headers that fail on both paths become erasures, repaired where ceil(n/D) <= p and flagged where
    not; one more failing on path 0 alone costs nothing. The failed codewords raise IRQ_RAW[2], the W1C
    clears it and irq_o, both paths keep their frame lock bits, and COMMAND[1] clears every counter of
    both paths and the selector."""
    seed = SEED + 65
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_DEEP, [QPSK, PSK8, QPSK, BPSK]), (CODE_HALF, [PSK8, PSK8]), (CODE_SHORT, [QPSK, QPSK]),
              (CODE_HALF, [QPSK, BPSK])]
    both = [(first, 2), (first + 1, 1), (first + 2, 1)]  # the third is not repairable
    lost = {0: [(f, b, None) for f, b in both] + [(first + 3, 0, None)], 1: [(f, b, None) for f, b in both]}

    def checks_for(schedule, checks):
        checks.update(missing_checks(schedule, both, exact=True))
        exact_checks(schedule, checks)

    async def setup(registers):
        assert await registers.write(IRQ_ENABLE, 0x4) == 0

    bench, registers, result, errors = await header_run(dut, seed, specs, [CLEAN, skewed(CLEAN)], lost, checks_for,
                                                        setup=setup)
    raw, _ = await registers.read(IRQ_RAW)
    for path in range(PATHS):
        if not raw >> irq_bit(path, 0) & 1:
            errors.append(f"IRQ_RAW {raw:#x}: path {path} gained-lock bit clear after traffic")
    errors += await interrupt_and_clear_errors(bench, registers)
    raw_after, _ = await registers.read(IRQ_RAW)
    if raw_after & (1 << irq_bit(1, 0)) != raw & (1 << irq_bit(1, 0)):
        errors.append(f"IRQ_RAW {raw_after:#x} after the W1C of bit 2 and the clear, {raw:#x} before")
    for path in range(PATHS):
        for offset in range(0x20, 0x40, 4):
            value, _ = await registers.read(path_base(path) + offset)
            if value:
                errors.append(f"path {path} counter {offset:#04x} reads {value} after COMMAND[1]")
    for address, (value, _) in (await read_selector_counters(registers)).items():
        if value:
            errors.append(f"selector counter {address:#05x} reads {value} after COMMAND[1]")
    report(dut, errors)


@cocotb.test()
async def invalid_header_fields_one_path(dut):
    """Headers that pass Golay and CRC but break a field rule, each on one path, alternating: the other copy
    passes and every frame decodes with no erasure. A last one broken on both paths leaves its burst
    missing and repaired."""
    seed = SEED + 66
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    n, p, m, depth = CODE_HALF.n, CODE_HALF.p, CODE_HALF.m, CODE_HALF.depth
    variants = [
        dict(modulation=3),                    # reserved modulation
        dict(p=1),                             # p below 2
        dict(p=n),                             # p not below n
        dict(n=10, p=4, depth=12),             # D above n
        dict(b=depth),                         # b not below D
        dict(p=p + 2),                         # code differs from the open frame
        dict(modulation=3),                    # on both paths
    ]
    specs += [(CODE_HALF, [QPSK, BPSK]) for _ in variants]
    # header fields only; the payloads of this dry schedule are not sent
    plan = tx.build_schedule(specs, np.random.default_rng(seed))
    lost = {0: [], 1: []}
    for offset, change in enumerate(variants):
        index = first + offset
        frame = plan.frames[index]
        fields = dict(modulation=frame.modulations[1], n=n, p=p, m=m, depth=depth, b=1, frame_count=frame.frame_count)
        fields.update(change)
        paths = range(PATHS) if offset == len(variants) - 1 else [offset % 2]
        for path in paths:
            lost[path].append((index, 1, tx.Header(**fields)))
    last_frame = first + len(variants) - 1

    def checks_for(schedule, checks):
        checks.update(missing_checks(schedule, [(last_frame, 1)], exact=False))
        for offset in range(len(variants) - 1):
            checks[first + offset] = sb.FrameCheck(True, False)

    channels = [dict(CHANNEL, esn0_db=20.0), skewed_channel(37.3, esn0_db=20.0, phase=1.9)]
    bench, registers, result, errors = await header_run(dut, seed, specs, channels, lost, checks_for)
    for offset in range(len(variants) - 1):
        errors += erasure_errors(result["scoreboard"], first + offset)
    report(dut, errors)


def erasure_errors(scoreboard, frame_index):
    """A frame one of whose copies was complete must reach the decoder with no erasure."""
    for index, group in scoreboard.matched:
        if index == frame_index:
            erased = sum(cw.erasures for cw in group)
            return [f"frame {frame_index}: {erased} erasures with a whole copy of every burst"] if erased else []
    return [f"frame {frame_index} not delivered"]


@cocotb.test()
async def header_fail_on_modulation_change_one_path(dut):
    """The header of a burst that changes modulation fails on path 1 in one frame and on path 0 in the next;
    the failing path finds the next UW, and the other copy fills the burst. In a third frame it fails on
    both, and the burst is missing and repaired."""
    seed = SEED + 67
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_DEEP, [PSK8, BPSK, PSK8, QPSK]), (CODE_DEEP, [BPSK, PSK8, BPSK, QPSK]),
              (CODE_DEEP, [QPSK, PSK8, BPSK, PSK8])]
    lost = {0: [(first + 1, 1, None), (first + 2, 2, None)], 1: [(first, 1, None), (first + 2, 2, None)]}

    def checks_for(schedule, checks):
        checks.update(missing_checks(schedule, [(first + 2, 2)], exact=False))

    channels = [CHANNEL, skewed_channel(37.3, esn0_db=16.0, phase=-0.8)]
    bench, registers, result, errors = await header_run(dut, seed, specs, channels, lost, checks_for)
    for index in (first, first + 1):
        errors += erasure_errors(result["scoreboard"], index)
    report(dut, errors)


# REGISTERS
@cocotb.test()
async def register_reset_values(dut):
    """Every register of the diversity map (both path blocks, the selector counters, DIVERSITY) and every word
    of both offset store windows at reset, and SLVERR with zero data on unmapped and misaligned addresses,
    a third path's block and window included."""
    bench = await DualBench.create(dut, seed=SEED, data_pause=0.0, report_pause=0.0)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    errors = await reset_value_errors(registers)
    for address in unmapped_addresses(PATHS):
        value, response = await registers.read_single(address)
        if (value, response) != (0, SLVERR):
            errors.append(f"unmapped {address:#05x}: read {value:#x} resp {response}, expected 0 and SLVERR")
    errors += bench.reset_errors
    report(dut, errors)


@cocotb.test()
async def register_access(dut):
    """Random read-write access over the diversity map: RW registers with byte strobes, the offset store
    windows of both paths (stamp, stale and the read-only bits), read-only path 1 and selector
    registers, refused writes, then reset alone restores everything."""
    bench = await DualBench.create(dut, seed=SEED, data_pause=0.0, report_pause=0.0)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    rng = random.Random(SEED + 68)
    errors = []
    table = register_map(PATHS)
    writable = [r for r in table if r.access == "RW"]

    async def expect(address, value, what):
        read, response = await registers.read(address)
        if (read, response) != (value, 0):
            errors.append(f"{what}: read {read:#010x} resp {response}, expected {value:#010x}")

    # read-write registers, visited in random order
    for register in rng.sample(writable, len(writable)):
        value = random_field_value(rng, register)
        if await registers.write(register.address, value) != 0:
            errors.append(f"{register.name}: write refused")
        await expect(register.address, value, register.name)
        other = random_field_value(rng, register)
        strobe = rng.choice((0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x6))
        if await registers.write_strobed(register.address, other, strobe) != 0:
            errors.append(f"{register.name}: strobed write refused")
        lanes = sum(0xFF << (8 * i) for i in range(4) if strobe >> i & 1)
        merged = (other & lanes) | (value & ~lanes)
        await expect(register.address, merged & register.mask, f"{register.name} strobe {strobe:#x}")
    snapshot = {}
    for register in writable:
        snapshot[register.address], _ = await registers.read(register.address)

    # offset store words of both paths: FCW and DRIFT with strobes and a stamp, INFO with its read-only bit
    written = {}
    entries = [(path, entry) for path in range(PATHS) for entry in rng.sample(range(STORE_ENTRIES), 5)]
    for path, entry in entries:
        for word in (STORE_FCW, STORE_DRIFT):
            address = store_address(path, entry, word)
            value = rng.getrandbits(32)
            before, _ = await registers.read(TICK_COUNT)
            if await registers.write(address, value) != 0:
                errors.append(f"path {path} store {entry} word {word:#x}: write refused")
            after, _ = await registers.read(TICK_COUNT)
            await expect(address, value, f"path {path} store {entry} word {word:#x}")
            stamp, _ = await registers.read(store_address(path, entry, STORE_STAMP))
            if not before <= stamp <= after:
                errors.append(f"path {path} store {entry}: stamp {stamp} after a write between ticks {before} and "
                              f"{after}")
            other = rng.getrandbits(32)
            await registers.write_strobed(address, other, 0x9)
            value = (other & 0xFF0000FF) | (value & 0x00FFFF00)
            await expect(address, value, f"path {path} store {entry} word {word:#x} strobe 0x9")
            written[address] = value
        info = rng.randrange(1, 16) | STORE_INFO_STALE
        address = store_address(path, entry, STORE_INFO)
        if await registers.write(address, info) != 0:
            errors.append(f"path {path} store {entry} INFO: write refused")
        await expect(address, info & 0xF, f"path {path} store {entry} INFO, stale written as 1")
        written[address] = info & 0xF
        response = await registers.write_strobed(store_address(path, entry, STORE_STAMP), 0xFFFFFFFF, 0xF)
        if response != SLVERR:
            errors.append(f"path {path} store {entry} STAMP: write answered {response}, expected SLVERR")
    for address, value in written.items():
        await expect(address, value, f"store word {address:#05x} after the other entries were written")

    # stale: a window of 8 FCW and a drift error of 1 FCW per tick give a stale age of 5 ticks, then a
    # rewrite clears stale and no error keeps it clear
    path, entry = entries[-1]
    assert await registers.write(SEARCH_WINDOW, 8) == 0
    assert await registers.write(STORE_ERROR, 0xFFFF_0000) == 0
    await bench.wait_cycles(8 * bench.tick_cycles)
    info, _ = await registers.read(store_address(path, entry, STORE_INFO))
    if not info & STORE_INFO_STALE:
        errors.append(f"path {path} store {entry} INFO {info:#x}: not stale 8 ticks after a stale age of 5 ticks")
    assert await registers.write(STORE_ERROR, 0) == 0
    await registers.write(store_address(path, entry, STORE_FCW), 0x1234)
    await bench.wait_cycles(8 * bench.tick_cycles)
    info, _ = await registers.read(store_address(path, entry, STORE_INFO))
    if info & STORE_INFO_STALE:
        errors.append(f"path {path} store {entry} INFO {info:#x}: stale after a rewrite with no error")
    for register in (SEARCH_WINDOW, STORE_ERROR):
        assert await registers.write(register, snapshot[register]) == 0

    # read-only registers of the diversity map refuse writes and keep their values
    for register in table:
        if register.access != "RO" or register.reset is None or register.name == "TICK_COUNT":
            continue
        before, _ = await registers.read(register.address)
        response = await registers.write_strobed(register.address, rng.getrandbits(32), 0xF)
        after, _ = await registers.read(register.address)
        if response != SLVERR or after != before:
            errors.append(f"{register.name}: write answered {response}, {before:#x} -> {after:#x}")

    # refused writes change nothing
    for address in unmapped_addresses(PATHS):
        response = await registers.write_strobed(address, 0xFFFFFFFF, 0xF)
        if response != SLVERR:
            errors.append(f"write to unmapped {address:#05x} answered {response}, expected SLVERR")
    for register in writable:
        await expect(register.address, snapshot[register.address], f"{register.name} after the refused writes")

    # reset alone
    await bench.reset(23)
    errors += await reset_value_errors(registers)
    errors += bench.reset_errors
    report(dut, errors)


@cocotb.test()
async def write_data_before_address(dut):
    """W beats ahead of their AW beats, by a few cycles or in the same cycle, to DIVERSITY and to path 1's
    offset store window: each write lands on the AW address only. After its data, a misaligned address,
    a selector counter and a third path's window answer SLVERR and change nothing."""
    bench = await DualBench.create(dut, seed=SEED, data_pause=0.0, report_pause=0.0)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    errors = []
    fcw_1 = store_address(1, 5, STORE_FCW)
    drift_1 = store_address(1, 15, STORE_DRIFT)
    fcw_0 = store_address(0, 5, STORE_FCW)
    watched = (DIVERSITY, fcw_1, drift_1, fcw_0)
    trials = ((DIVERSITY, 0x0AB, 6), (fcw_1, 0x89ABCDEF, 1), (drift_1, 0x00F0F0F0, 0), (DIVERSITY, 0x155, 0),
              (fcw_0, 0x13579BDF, 17), (drift_1, 0xFEDCBA98, 3))
    for address, value, lead in trials:
        before = {other: (await registers.read(other))[0] for other in watched if other != address}
        send_data(bench, value)
        if lead and await bvalid_within(dut, lead):
            errors.append(f"{address:#05x} lead {lead}: bvalid rose before the address was sent")
        send_address(bench, address)
        b = await bench.axil.write_if.b_channel.recv()
        if int(b.bresp) != 0:
            errors.append(f"{address:#05x} lead {lead}: write answered {int(b.bresp)}")
        read, _ = await registers.read(address)
        if read != value:
            errors.append(f"{address:#05x} lead {lead}: read {read:#x}, expected {value:#x}")
        for other, value_before in before.items():
            after, _ = await registers.read(other)
            if after != value_before:
                errors.append(f"{other:#05x} changed by a write to {address:#05x}: {value_before:#x} -> {after:#x}")

    for address in (DIVERSITY + 2, fcw_1 + 1, SEL_LATE_BYTES, SEL_ABSENT, 0x600, 0x6F4):
        before = {other: (await registers.read(other))[0] for other in watched + SEL_COUNTERS}
        send_data(bench, 0x5555)
        await bvalid_within(dut, 4)
        send_address(bench, address)
        b = await bench.axil.write_if.b_channel.recv()
        if int(b.bresp) != SLVERR:
            errors.append(f"write to {address:#05x} after its data answered {int(b.bresp)}, expected SLVERR")
        for other, value_before in before.items():
            after, _ = await registers.read(other)
            if after != value_before:
                errors.append(f"{other:#05x} changed by a refused write to {address:#05x}")
    errors += bench.reset_errors
    report(dut, errors)


# STATUS AFTER TRAFFIC
@cocotb.test()
async def status_after_traffic(dut):
    """Both paths gain frame lock and raise their own gained-lock bits; a W1C of both clears them for good
    while the locks hold. After the traffic each path shows its bursts, a cold acquisition and a valid
    offset store entry near its carrier, and a reset brings every register and store word back."""
    seed = SEED + 69
    rng = np.random.default_rng(seed)
    specs = warm_up(rng) + traffic_specs(rng, [CODE_SHORT], 3)
    channels = [CHANNEL, skewed_channel(37.3, esn0_db=13.0, phase=2.5, frequency=0.094)]
    stimulus = make_dual_stimulus(specs, seed, channels, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])

    async def setup(registers):
        # STORE with an update every 16 ticks: an entry is written one update interval after the first
        # accepted UW, and the reset interval of 1,024 ticks is longer than this test's traffic
        assert await registers.write(0x058, 0x314) == 0

    bench, registers = await open_dual(dut, CHANNEL["rolloff"], seed=seed, setup=setup)
    errors = []
    bench.load_paths([p.words for p in stimulus.paths])

    limit = int(len(bench.words) * 1.2) + 20000
    start = bench.cycle
    while True:
        states = await path_counters(registers, STATE)
        if all(state >> FRAME_LOCK & 1 for state in states):
            break
        if bench.cycle - start > limit:
            raise AssertionError(f"watchdog: PATH_STATE {[hex(s) for s in states]} without both frame locks")
        await bench.wait_cycles(256)
    dut._log.info("both frame locks at cycle %d, sample %d", bench.cycle, bench.position)

    gained = [irq_bit(path, 0) for path in range(PATHS)]
    lost = [irq_bit(path, 1) for path in range(PATHS)]
    raw, _ = await registers.read(IRQ_RAW)
    for bit in gained:
        if not raw >> bit & 1:
            errors.append(f"IRQ_RAW {raw:#x} after both frame locks, bit {bit} clear")
    await registers.write(IRQ_STATUS, sum(1 << bit for bit in gained))
    await bench.wait_cycles(64)
    raw, _ = await registers.read(IRQ_RAW)
    states = await path_counters(registers, STATE)
    if any(raw >> bit & 1 for bit in lost) or not all(s >> FRAME_LOCK & 1 for s in states):
        errors.append(f"frame locks not held after the W1C: IRQ_RAW {raw:#x}, PATH_STATE {[hex(s) for s in states]}")
    elif any(raw >> bit & 1 for bit in gained):
        errors.append(f"gained-lock bit set again by a lock that held: IRQ_RAW {raw:#x}")

    await bench.run_until(lambda: bench.position >= len(bench.words), limit, "end of samples")
    await bench.wait_cycles(2000)
    bursts = await path_counters(registers, BURSTS)
    cold = await path_counters(registers, COLD_ACQS)
    traffic = sum(code.depth for code, _ in specs[-3:])
    for path in range(PATHS):
        if bursts[path] < traffic or cold[path] < 1:
            errors.append(f"path {path}: {bursts[path]} bursts (at least {traffic} sent after lock), {cold[path]} "
                          "cold acquisitions")
        entry = 0  # CTRL carrier select after configure
        info, _ = await registers.read(store_address(path, entry, STORE_INFO))
        fcw, _ = await registers.read(store_address(path, entry, STORE_FCW))
        fcw = fcw - (1 << 32) if fcw & 0x80000000 else fcw
        carrier = stimulus.path(path).channel.frequency / 4
        dut._log.info("path %d: store entry %d INFO %#x FCW %.6f cycles per sample, channel %.6f", path, entry, info,
                      fcw / 2**32, carrier)
        if not info & 1 or abs(fcw / 2**32 - carrier) > 2e-4:
            errors.append(f"path {path} store entry {entry}: INFO {info:#x}, FCW {fcw / 2**32:.6f} cycles per sample "
                          f"after tracking a carrier at {carrier:.6f}")
    await log_status(dut, registers)

    await bench.reset(20)
    errors += await reset_value_errors(registers)
    errors += bench.reset_errors
    report(dut, errors)


# REPORT FIFO FULL
@cocotb.test()
async def report_fifo_full(dut):
    """m_axis_report_tready held low over 16 bursts, so each burst queues a report from each path and a
    selection report: eight wait in the FIFO and every other one is dropped and counted in
    REPORTS_DROPPED, selection reports included, and the codeword counts of dropped path reports come
    with the next accepted one."""
    seed = SEED + 70
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    frames = 6
    specs += [(CODE_DEEP, [QPSK] * CODE_DEEP.depth) for _ in range(frames)]
    last_tail = len(specs)
    specs += [(CODE_SHORT, [QPSK, QPSK])]
    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    for path in range(PATHS):
        cut_after_first_header(stimulus.path(path), last_tail + 1)
    schedule = stimulus.schedule
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=first + frames - 1)
    stall_from = int(stimulus.channel.sample_of_symbol(schedule.burst_start[burst_position(schedule, first)]))
    stall_to = int(stimulus.channel.sample_of_symbol(schedule.burst_start[burst_position(schedule, first + 4)]))

    bench, registers = await open_dual(dut, CLEAN["rolloff"], seed=seed)
    bench.load_paths([p.words for p in stimulus.paths])
    await wait_for_sample(bench, stall_from, 2 * len(bench.words), "start of the stall")
    bench.report.pause = True
    held = bench.report.count()
    await wait_for_sample(bench, stall_to, 2 * len(bench.words), "end of the stall")
    bench.report.pause = False
    dut._log.info("report tready low from sample %d to %d (frames %d to %d)", stall_from, stall_to, first, first + 3)
    await bench.drain(3000, int(len(bench.words) * 1.2) + 20000)

    errors = []
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(schedule, checks)
    scoreboard.compare(codewords, first + frames - 1)
    errors += scoreboard.errors
    per_path, selections, split_errors = split_reports(bench.reports())
    errors += split_errors
    if held < 1:
        errors.append("no report before the stall")

    checked = range(first, first + frames)
    keys = [(frame_key(schedule, f, burst.header.b), (f, burst.header.b)) for f, burst in schedule.bursts
            if f in checked]
    missing_path = {}
    for path in range(PATHS):
        seen = reported_keys(per_path[path])
        missing_path[path] = [where for key, where in keys if key not in seen]
    selected = {(s.frame_count, s.b) for s in selections}
    missing_selection = [where for key, where in keys if key not in selected]
    missing = sum(len(v) for v in missing_path.values()) + len(missing_selection)
    dut._log.info("no report for: path 0 %s, path 1 %s, selection %s", missing_path[0], missing_path[1],
                  missing_selection)
    dropped, _ = await registers.read(0x218)
    stalled = 4 * CODE_DEEP.depth * (PATHS + 1)
    if not stalled - REPORT_FIFO_PACKETS - 6 <= missing <= stalled - REPORT_FIFO_PACKETS + 3:
        errors.append(f"{missing} reports of the stalled frames are missing; about {stalled} fell in the stall and "
                      f"the FIFO holds {REPORT_FIFO_PACKETS}")
    if dropped != missing:
        errors.append(f"REPORTS_DROPPED {dropped}, but {missing} reports are missing")
    errors += check_path_reports(per_path, stimulus, set(checked), damaged=missing_path)
    whole = {f for f in checked if not any(where[0] == f for where in missing_selection)}
    errors += check_selection_reports(selections, stimulus, whole)[0]
    await expect_register(registers, IRQ_RAW, 1 << 1, "IRQ_RAW report dropped", errors, mask=1 << 1)

    # the last path report is the verdict of the last burst of frame T1, which is decoded after it
    before = [cw for index, group in scoreboard.matched if index < last_tail for cw in group]
    later = [cw for index, group in scoreboard.matched if index >= last_tail for cw in group]
    if len(before) + len(later) != len(codewords):
        errors.append("output codewords outside the matched frames")
    expected = dict(ok=sum(1 for cw in before if not cw.failed and cw.corrected == 0),
                    corrected=sum(1 for cw in before if not cw.failed and cw.corrected > 0),
                    failed=sum(1 for cw in before if cw.failed))
    reports = [decode_report(packet) for path in range(PATHS) for packet in per_path[path]]
    totals = {key: sum(r[key] for r in reports) for key in expected}
    dut._log.info("codeword counts over the path reports %s, output before the last report %s", totals, expected)
    if totals != expected:
        errors.append(f"codeword counts over all path reports {totals}, expected {expected} from the output")
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    report(dut, errors)


# CYCLE SLIPS
@cocotb.test()
async def cycle_slips_both_paths(dut):
    """8PSK slips of pi/4 with the read side idle. Frame A: both paths slip in burst 1, which is erased and
    repaired. Frame B: path 0 alone slips early in the last burst, found at the next frame's UW; it
    supplied bytes, so the burst is erased and repaired. Frame C (D = 1): both paths slip in its only
    burst, which fails erased whole. Frame D decodes clean. Each path counts its own slips and raises
    its own slip interrupt bit."""
    seed = SEED + 71
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    frames = [(CODE_DEEP, [PSK8] * 4), (CODE_DEEP, [PSK8] * 4), (CODE_SINGLE, [PSK8]),
              (CODE_DEEP, [PSK8, QPSK, BPSK, PSK8])]
    specs += frames
    tail_index = len(specs)
    slips = {0: [(0, 1, 0.5), (1, 3, 0.1), (2, 0, 0.3)], 1: [(0, 1, 0.45), (2, 0, 0.35)]}

    def inject(schedule, channels):
        for path, items in slips.items():
            for offset, b, fraction in items:
                slip_in_payload(schedule, channels[path], first + offset, b, fraction)

    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=inject)
    for path in range(PATHS):
        cut_after_first_header(stimulus.path(path), tail_index)
    schedule = stimulus.schedule
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=tail_index - 1)
    for offset in range(len(frames)):
        checks[first + offset] = sb.FrameCheck(True, True)
    slipped = {}
    for path, items in slips.items():
        for offset, b, _ in items:
            checks[first + offset] = expect_lost(schedule, first + offset, [b])
            slipped.setdefault(frame_key(schedule, first + offset, b), set()).add(path)

    def expect(position, selection):
        paths = slipped.get((selection.frame_count, selection.b))
        if paths is None:
            return []
        taken = [(selection.path0_bytes, selection.path1_bytes)[path] for path in paths]
        return [] if any(taken) else [f"slipped burst {selection.b} of frame {selection.frame_count}: the slipped "
                                      f"path(s) {sorted(paths)} supplied no byte, so the erasure expected here does "
                                      "not follow from the rule"]

    async def setup(registers):
        assert await registers.write(IRQ_ENABLE, sum(1 << irq_bit(path, 3) for path in range(PATHS))) == 0

    bench, registers = await open_dual(dut, CLEAN["rolloff"], seed=seed, setup=setup)
    bench.load_paths([p.words for p in stimulus.paths])
    result = await finish_dual(dut, bench, registers, stimulus, checks, tail_index - 1, quiet_cycles=2000,
                               expect_selection=expect)
    errors = result["errors"]
    for path in range(PATHS):
        base = path_base(path)
        await expect_register(registers, base + SLIPS, len(slips[path]), f"path {path} PATH_SLIPS", errors)
        await expect_register(registers, base + STATE, 0, f"path {path} PATH_STATE rotation at the last UW", errors,
                              mask=0x700)
    mask = sum(1 << irq_bit(path, 3) for path in range(PATHS))
    await expect_register(registers, IRQ_RAW, mask, "IRQ_RAW slip bits", errors, mask=mask)
    await expect_register(registers, IRQ_STATUS, mask, "IRQ_STATUS with both slip bits enabled", errors)

    # irq_o stays high while either path's slip bit is left
    for cleared, left in ((irq_bit(1, 3), 1 << irq_bit(0, 3)), (irq_bit(0, 3), 0)):
        assert await registers.write(IRQ_STATUS, 1 << cleared) == 0
        await bench.wait_cycles(3)
        await expect_register(registers, IRQ_STATUS, left, f"IRQ_STATUS after the W1C of bit {cleared}", errors)
        if int(dut.irq_o.value) != int(left != 0):
            errors.append(f"irq_o {dut.irq_o.value} after the W1C of bit {cleared}, status {left:#x} left")
    report(dut, errors)


# RESTART
@cocotb.test()
async def first_burst_after_restart(dut):
    """COMMAND[0] in mid-payload with path 1 37 symbols behind: both copies of the open burst are aborted, so
    it is erased whole (D = 1, so it fails), and every burst that starts after a path's new cold search
    has re-seeded its carrier is decoded with no erasure."""
    seed = SEED + 72
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(code, [QPSK]) for code in solo_codes(1 + 8)]
    tail_index = len(specs)
    aborted = first
    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN, 37.3)],
                                  tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    for path in range(PATHS):
        cut_after_first_header(stimulus.path(path), tail_index)
    schedule = stimulus.schedule
    start, end = payload_span(schedule, burst_position(schedule, aborted))
    restart_symbol = (start + end) // 2
    restart_sample = int(stimulus.channel.sample_of_symbol(restart_symbol))

    bench, registers = await open_dual(dut, CLEAN["rolloff"], seed=seed)
    bench.load_paths([p.words for p in stimulus.paths])
    await wait_for_sample(bench, restart_sample, 2 * restart_sample, "restart point")
    slips_before = await path_counters(registers, SLIPS)
    assert await registers.write(COMMAND, COMMAND_RESTART) == 0, "COMMAND write refused"
    dut._log.info("restart at sample %d, symbol %d (frame %d)", bench.position, restart_symbol, aborted)

    reseed = {}

    async def watch_search():
        seen_cold = [False] * PATHS
        while len(reseed) < PATHS:
            states = await path_counters(registers, STATE)
            for path, value in enumerate(states):
                if value & 7 == 1:
                    seen_cold[path] = True
                elif seen_cold[path] and path not in reseed:
                    reseed[path] = bench.position
            await bench.wait_cycles(16)

    watcher = cocotb.start_soon(watch_search())
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=tail_index - 1)
    checks[aborted] = expect_lost(schedule, aborted, [0])
    for index in range(aborted + 1, tail_index):
        checks[index] = sb.FrameCheck(strict=False)
    aborted_key = frame_key(schedule, aborted, 0)

    def expect(position, selection):
        if (selection.frame_count, selection.b) != aborted_key:
            return []
        payload = schedule.frames[aborted].code.payload_bytes
        taken = selection.path0_bytes + selection.path1_bytes
        return [] if taken < payload else [f"aborted burst: {taken} bytes taken of {payload}"]

    result = await finish_dual(dut, bench, registers, stimulus, checks, tail_index - 1,
                               damaged={0: [(aborted, 0)], 1: [(aborted, 0)]}, quiet_cycles=2000,
                               expect_selection=expect)
    watcher.cancel()
    # the aborted burst leaves with fewer bytes than its payload, which the general selection check refuses
    errors = [text for text in result["errors"]
              if not (f"(burst {aborted_key})" in text and "bytes taken, payload" in text)]
    if len(reseed) < PATHS:
        report(dut, errors + [f"the cold search after the restart never left ACQ_COLD on paths "
                              f"{[p for p in range(PATHS) if p not in reseed]}"])
    symbols = [float(stimulus.path(path).channel.symbol_time(reseed[path])) for path in range(PATHS)]
    dut._log.info("cold search left at symbols %s, %s after the restart", [f"{s:.0f}" for s in symbols],
                  [f"{s - restart_symbol:.0f}" for s in symbols])
    delivered = dict(result["scoreboard"].matched)
    errors += check_after(schedule, delivered, aborted + 1, tail_index - 1, min(symbols), max(symbols) + 128)
    slips_after = await path_counters(registers, SLIPS)
    if slips_after != slips_before:
        errors.append(f"PATH_SLIPS went from {slips_before} to {slips_after} across the restart, no slip was sent")
    report(dut, errors)


@cocotb.test()
async def first_burst_after_cold_return_one_path(dut):
    """Path 1 alone loses the input for 400 symbols in mid-payload, and its offset store entry is invalidated
    meanwhile, so its return starts a cold search on that path only while path 0 carries the traffic. Once
    path 1 is back, path 0 is blocked over the payload of a later burst (D = 1), which must then decode with
    no erasure from path 1's copy alone. Every frame decodes with none, and each path counts its own
    blockages and acquisitions."""
    seed = SEED + 75
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(code, [QPSK]) for code in solo_codes(14)]
    tail_index = len(specs)
    dead_symbols = 400
    state = {}

    def block(schedule, channels):
        start, end = payload_span(schedule, burst_position(schedule, first + 1))
        state["dead"] = (start + end) // 2
        state["return"] = state["dead"] + dead_symbols
        block_symbols(channels[1], state["dead"], state["return"], zero_noise=True)
        # the cold search of path 1 takes at most 2,048 symbols, then one burst to find a UW
        state["covered"] = next(f for f in range(first, tail_index)
                                if schedule.burst_start[burst_position(schedule, f)] > state["return"] + 2048 + 480)
        start, end = payload_span(schedule, burst_position(schedule, state["covered"]))
        state["path0_block"] = (start + 16, end - 16)
        block_symbols(channels[0], start + 16, end - 16, zero_noise=True)

    stimulus = make_dual_stimulus(specs, seed, [CLEAN, skewed(CLEAN, 37.3)], tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                                  edit_channels=block)
    for path in range(PATHS):
        cut_after_first_header(stimulus.path(path), tail_index)
    schedule = stimulus.schedule
    covered = state["covered"]
    assert covered + 3 < tail_index, "stimulus: too few frames after the burst covered by path 1 alone"
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=tail_index - 1)
    exact_checks(schedule, checks)
    starts = {f: schedule.burst_start[burst_position(schedule, f)] for f in range(tail_index)}
    damaged = {0: [(f, 0) for f in range(covered, covered + 3)],
               1: [(f, 0) for f in range(first + 1, tail_index)]}

    async def setup(registers):
        assert await registers.write(0x044, 2) == 0  # GAP of 2 ticks, so a return is a new search
        # STORE with an update every 16 ticks: an entry is written one update interval after the first
        # accepted UW, and the reset interval of 1,024 ticks is longer than this test's traffic
        assert await registers.write(0x058, 0x314) == 0

    bench, registers = await open_dual(dut, CLEAN["rolloff"], seed=seed, setup=setup)
    bench.load_paths([p.words for p in stimulus.paths])
    dut._log.info("path 1 dead from symbol %d to %d; path 0 blocked over symbols %s (frame %d)", state["dead"],
                  state["return"], state["path0_block"], covered)
    errors = []
    invalidate = int(stimulus.path(1).channel.sample_of_symbol(state["dead"] + 150))
    await wait_for_sample(bench, invalidate, 2 * invalidate, "path 1 blocked")
    path_state, _ = await registers.read(path_base(1) + STATE)
    if path_state & 7 != 5:
        errors.append(f"stimulus: PATH_STATE of path 1 is {path_state:#x} 150 symbols into its dead input, not blocked")
    assert await registers.write(store_address(1, 0, STORE_INFO), 0) == 0

    reseed = {}

    async def watch_path_1():
        seen_cold = False
        while "sample" not in reseed:
            value, _ = await registers.read(path_base(1) + STATE)
            if value & 7 == 1:
                seen_cold = True
            elif seen_cold:
                reseed["sample"] = bench.position
            await bench.wait_cycles(16)

    watcher = cocotb.start_soon(watch_path_1())
    result = await finish_dual(dut, bench, registers, stimulus, checks, tail_index - 1, damaged=damaged,
                               quiet_cycles=2000)
    watcher.cancel()
    errors += result["errors"]
    if "sample" not in reseed:
        report(dut, errors + ["path 1 never left a cold search after its return"])
    reseed_symbol = float(stimulus.path(1).channel.symbol_time(reseed["sample"]))
    dut._log.info("path 1 left its cold search at symbol %.0f, %.0f symbols after its return", reseed_symbol,
                  reseed_symbol - state["return"])
    if reseed_symbol + 128 > starts[covered]:
        errors.append(f"stimulus: path 1 re-seeded at symbol {reseed_symbol:.0f}, too late for frame {covered} at "
                      f"{starts[covered]}")
    errors += erasure_errors(result["scoreboard"], covered)

    # path 1 reports again every burst that starts after its re-seed and lock
    seen = reported_keys(result["per_path"][1])
    for f in range(first + 1, tail_index):
        if starts[f] > reseed_symbol + 128 and frame_key(schedule, f, 0) not in seen:
            errors.append(f"path 1 gave no report for frame {f} (symbol {starts[f]}), after its re-seed")
    counts = {}
    for name, offset in (("blockages", 0x30), ("cold", COLD_ACQS), ("warm", 0x38)):
        counts[name] = await path_counters(registers, offset)
    dut._log.info("per path: %s", counts)
    if counts["blockages"] != [1, 1] or counts["cold"][1] != 2 or counts["warm"][1] != 0 or counts["cold"][0] != 1:
        errors.append(f"per-path counters {counts}: expected one blockage each, and on path 1 a second cold "
                      "acquisition and no warm one")
    info, _ = await registers.read(store_address(1, 0, STORE_INFO))
    if not info & 1:
        errors.append(f"path 1 store entry 0 INFO {info:#x}: not valid again after the path relocked")
    report(dut, errors)


# BLOCKAGE AND LOST BURSTS ON BOTH PATHS
# eight bursts, so the blocked burst and the one before it cost 2 x 6 = 12 erasures of 16
CODE_EIGHT = tx.Code(48, 16, 1, 8)


@cocotb.test()
async def blocked_burst_both_paths(dut):
    """The same burst, UW included, blocked on both paths with the input dead (path 1's blockage 37 symbols
    later, as the train passes). Each path gives the previous burst its verdict at the blocked UW
    position, unverified when its short-window Es/N0 held, so the burst is kept. The frame reaches the
    decoder with exactly the blocked burst erased, as in the single-path build, and is repaired, and the
    frames around it decode.

    With the noise kept in the blockage, path 1 at 14 dB stays above the blockage entry threshold, its
    carrier loop runs on noise and finds a rotation at the next UW."""
    seed = SEED + 73
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_EIGHT, [QPSK, QPSK, PSK8, QPSK, BPSK, QPSK, QPSK, PSK8]), (CODE_DEEP, [QPSK] * 4)]
    blocked = 3
    damaged = {0: [], 1: []}

    def block(schedule, channels):
        position = burst_position(schedule, first, blocked)
        start, end = schedule.burst_start[position] + 2, schedule.burst_start[position + 1] - 6
        for path in range(PATHS):
            block_symbols(channels[path], start, end, zero_noise=True)
            damaged[path] += touched(schedule, start, end, margin=0)

    stimulus = make_dual_stimulus(specs, seed, [CHANNEL, skewed_channel(37.3, esn0_db=14.0, phase=0.3)],
                                  tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channels=block)
    checks, last = stream_checks(stimulus.schedule, 1)
    checks[first] = expect_lost(stimulus.schedule, first, [blocked], exact=False)
    bench, registers = await open_dual(dut, CHANNEL["rolloff"], seed=seed)
    bench.load_paths([p.words for p in stimulus.paths])
    result = await finish_dual(dut, bench, registers, stimulus, checks, last, damaged=damaged)
    errors = result["errors"]
    # The frame check bounds the erasures from below only. A byte or two past the dead input may be
    # erased on both paths, but the burst before the blockage must not be erased as well.
    both = expect_lost(stimulus.schedule, first, [blocked - 1, blocked], exact=False)
    ceiling = [cw.erasures for cw in both.results]
    for index, group in result["scoreboard"].matched:
        erasures = [cw.erasures for cw in group]
        if index == first and any(e >= c for e, c in zip(erasures, ceiling)):
            errors.append(f"frame {first}: erasures {erasures}, at or above {ceiling} of bursts {blocked - 1} "
                          f"and {blocked} erased")
    blockages = await path_counters(registers, 0x30)
    if blockages != [1, 1]:
        errors.append(f"PATH_BLOCKAGES {blockages}, one blockage sent on each path")
    report(dut, errors)


@cocotb.test()
async def lost_burst_zero_at_code_change_both_paths(dut):
    """The last burst of one frame and burst 0 of the next, with another code, fail on both paths; both are
    repaired. Burst 1 of the new frame fails on path 0 alone and costs nothing."""
    seed = SEED + 74
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_DEEP, [QPSK, QPSK, BPSK, QPSK]), (CODE_HALF, [QPSK, QPSK]), (CODE_HALF, [BPSK, QPSK])]
    both = [(first, 3), (first + 1, 0)]
    lost = {0: [(f, b, None) for f, b in both] + [(first + 2, 1, None)], 1: [(f, b, None) for f, b in both]}

    def checks_for(schedule, checks):
        checks.update(missing_checks(schedule, both, exact=False))

    channels = [dict(CHANNEL, esn0_db=20.0), skewed_channel(37.3, esn0_db=20.0, phase=-2.0)]
    bench, registers, result, errors = await header_run(dut, seed, specs, channels, lost, checks_for)
    errors += erasure_errors(result["scoreboard"], first + 2)
    report(dut, errors)

