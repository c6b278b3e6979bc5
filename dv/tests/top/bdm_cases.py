import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from bdm_bench import (Bench, RegisterAccess, check_reports, decoder_counter_errors, log_status, log_summary,
                       make_stimulus, register_map, unmapped_addresses)
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

BPSK, QPSK, PSK8 = tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_8PSK

# cold acquisition is allowed 2,048 symbols, and hunting for the first UW
# and a frame boundary come on top, so only frames that start later are checked
LOCK_SYMBOLS = 3072

CHANNEL = dict(rolloff=0.20, esn0_db=15.0, frequency=0.09, clock_ppm=50.0, phase=0.7, timing=0.37, level=400.0)

# codes, with whether a lost burst can be repaired (ceil(n/D) <= p)
CODE_SHORT = tx.Code(40, 8, 1, 2)       # not repairable, 20 of 8
CODE_TWO_CW = tx.Code(60, 12, 2, 3)     # not repairable, 20 of 12
CODE_DEEP = tx.Code(48, 16, 1, 4)       # repairable, 12 of 16
CODE_SINGLE = tx.Code(100, 20, 1, 1)    # D = 1, never repairable
CODE_SHORTEST = tx.Code(33, 32, 2, 1)   # shortest code with p = 32
CODE_LONG = tx.Code(255, 32, 1, 2)      # not repairable, 128 of 32
CODE_HALF = tx.Code(32, 16, 1, 2)       # repairable, 16 of 16
CODE_MIXED = [CODE_DEEP, CODE_TWO_CW, CODE_SINGLE, CODE_SHORTEST, CODE_LONG, CODE_SHORT, CODE_HALF]
CODE_SMALL = [CODE_DEEP, CODE_SHORTEST, CODE_SINGLE, CODE_TWO_CW]

ROLLOFF_CODES = {0.05: 0, 0.10: 1, 0.20: 2, 0.35: 3}


def random_modulations(rng, code, choices=tx.MODULATIONS):
    return [int(m) for m in rng.choice(choices, code.depth)]


def warm_up(rng, symbols=LOCK_SYMBOLS, choices=(BPSK, QPSK)):
    """Frames that cover the acquisition time; they are checked leniently."""
    specs = []
    count = 0
    while count < symbols:
        specs.append((CODE_SHORT, random_modulations(rng, CODE_SHORT, choices)))
        count += sum(160 + tx.payload_symbol_count(CODE_SHORT.payload_bytes, m) for m in specs[-1][1])
    return specs


def traffic_specs(rng, codes, frames):
    return [(code, random_modulations(rng, code)) for code in (codes * frames)[:frames]]


def lenient_before(schedule, symbol):
    """Frames that start before the symbol are not required."""
    checks = {}
    for index in range(len(schedule.frames)):
        first_burst = next(i for i, (f, _) in enumerate(schedule.bursts) if f == index)
        if schedule.burst_start[first_burst] < symbol:
            checks[index] = sb.FrameCheck(strict=False)
    return checks


def score_around_reset(schedule, before, after, first_traffic, reset_symbol):
    """Scoreboard errors of the codewords out before and after a reset in mid-traffic, the frames
    checked strictly after it, and the scoreboard after it."""
    # the first traffic frame got its verdict well before the reset, so it must be out
    checks_before = {f: sb.FrameCheck(strict=f == first_traffic) for f in range(len(schedule.frames))}
    scoreboard_before = sb.Scoreboard(schedule, checks_before)
    # codewords of a frame cut by the reset may close the list
    groups = scoreboard_before.group(before)
    scoreboard_before.errors = []
    if groups and not any(scoreboard_before.compatible(f, groups[-1]) is not None
                          for f in range(len(schedule.frames))):
        before = before[:len(before) - len(groups[-1])]
    scoreboard_before.compare(before, first_traffic)

    checks_after = lenient_before(schedule, reset_symbol + LOCK_SYMBOLS)
    last = len(schedule.frames) - 2
    checks_after[last + 1] = sb.FrameCheck(strict=False)
    scoreboard_after = sb.Scoreboard(schedule, checks_after)
    scoreboard_after.compare(after, last)
    strict_after = {f for f in range(len(schedule.frames)) if scoreboard_after.check_for(f).strict}
    return scoreboard_before.errors + scoreboard_after.errors, strict_after, scoreboard_after


def stream_checks(schedule, tail):
    """Lenient before lock and for the tail frames, which only give the last frame its verdict."""
    checks = lenient_before(schedule, LOCK_SYMBOLS)
    last = len(schedule.frames) - 1 - tail
    for index in range(last + 1, len(schedule.frames)):
        checks[index] = sb.FrameCheck(strict=False)
    return checks, last


async def configure(registers, rolloff, m_acq_log2=2):
    """Enable, roll-off and M_acq through CTRL, written before the first sample."""
    value = 1 | (ROLLOFF_CODES[rolloff] << 8) | (m_acq_log2 << 12)
    assert await registers.write(0x008, value) == 0, "CTRL write refused"


async def run_stream(dut, stimulus, checks, gap_mean=None, data_pause=0.3, quiet_cycles=4000,
                     last_index=None, damaged=(), setup=None):
    bench = Bench(dut, seed=SEED, data_pause=data_pause)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, stimulus.channel.rolloff)
    if setup is not None:
        await setup(registers)
    watcher = cocotb.start_soon(bench.watch_path(registers))
    bench.load(stimulus.words, bench.sparse_gap(gap_mean) if gap_mean else None)
    limit = int(len(stimulus.words) * (1 + (gap_mean or 0)) * 1.2) + 20000
    await bench.drain(quiet_cycles, limit)
    watcher.cancel()
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(stimulus.schedule, checks)
    scoreboard.compare(codewords, last_index)
    strict = {i for i in range(len(stimulus.schedule.frames)) if scoreboard.check_for(i).strict}
    errors = list(scoreboard.errors)
    errors += check_reports(bench.reports(), stimulus, strict, damaged, codewords)
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    log_summary(dut, scoreboard, stimulus, bench)
    await log_status(dut, registers)
    for text in errors[len(scoreboard.errors):][:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    return bench, registers, codewords


def corrupt_burst(schedule, frame_index, b, header=None):
    """Replace the header of burst b of a frame: CRC failure by default, else the given Header."""
    position = next(i for i, (f, burst) in enumerate(schedule.bursts) if f == frame_index and burst.header.b == b)
    burst = schedule.bursts[position][1]
    if header is None:
        tx.corrupt_header_crc(burst)
    else:
        burst.header_value = header.pack()


def missing_checks(schedule, lost, exact):
    checks = {}
    for index, b in lost:
        frame = schedule.frames[index]
        checks[index] = sb.FrameCheck(True, exact, tx.expected_frame(frame, missing_bursts=[b]))
    return checks


# DATAPATH
async def mixed_stream(dut, codes, frames, seed, channel, gap_mean=None):
    rng = np.random.default_rng(seed)
    specs = warm_up(rng, choices=tx.MODULATIONS) + traffic_specs(rng, codes, frames)
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    checks, last = stream_checks(stimulus.schedule, 1)
    await run_stream(dut, stimulus, checks, gap_mean=gap_mean, last_index=last)


@cocotb.test()
async def stream_dense(dut):
    """Cold start, then frames of mixed codes and modulations at one sample per cycle."""
    await mixed_stream(dut, CODE_SMALL, 4, SEED, CHANNEL)


@cocotb.test()
async def stream_sparse(dut):
    """The same at half a sample per cycle on average with random gaps, roll-off 0.35 set in CTRL."""
    channel = dict(CHANNEL, rolloff=0.35, frequency=-0.11, clock_ppm=-50.0)
    await mixed_stream(dut, CODE_SMALL[1:], 2, SEED + 1, channel, gap_mean=1.0)


@cocotb.test()
async def stream_dense_long(dut):
    """Every code of the mix twice at one sample per cycle; the symbol instant crosses half a symbol mid-stream."""
    await mixed_stream(dut, CODE_MIXED, 14, SEED + 8, dict(CHANNEL, frequency=0.12, timing=0.05))


@cocotb.test()
async def stream_sparse_long(dut):
    """Every code of the mix at about 0.4 samples per cycle, with the instant sliding the other way."""
    channel = dict(CHANNEL, rolloff=0.10, frequency=-0.05, clock_ppm=-50.0, timing=0.95)
    await mixed_stream(dut, CODE_MIXED, 7, SEED + 9, channel, gap_mean=1.5)


@cocotb.test()
async def missing_burst(dut):
    """A burst whose header fails becomes erasures, repaired where ceil(n/D) <= p, flagged where not."""
    rng = np.random.default_rng(SEED + 2)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_DEEP, [QPSK, PSK8, QPSK, BPSK]), (CODE_HALF, [PSK8, PSK8]), (CODE_SHORT, [QPSK, QPSK]),
              (CODE_HALF, [QPSK, BPSK])]
    lost = [(first, 2), (first + 1, 1), (first + 2, 1)]  # the third is not repairable

    def edit(schedule):
        for index, b in lost:
            corrupt_burst(schedule, index, b)

    channel = dict(CHANNEL, esn0_db=30.0)
    stimulus = make_stimulus(specs, SEED + 2, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit=edit)
    checks, last = stream_checks(stimulus.schedule, 1)
    checks.update(missing_checks(stimulus.schedule, lost, exact=True))
    checks[first + 3] = sb.FrameCheck(True, True)

    async def enable_interrupts(registers):
        assert await registers.write(0x084, 0x4) == 0

    bench, registers, codewords = await run_stream(dut, stimulus, checks, last_index=last, damaged=lost,
                                                   setup=enable_interrupts)
    errors = await interrupt_and_clear_errors(bench, registers)
    assert not errors, errors


async def interrupt_and_clear_errors(bench, registers):
    """A failed codeword raises IRQ_RAW[2]; W1C clears it and irq_o; COMMAND[1] clears counters."""
    errors = []
    raw, _ = await registers.read(0x088)
    status, _ = await registers.read(0x080)
    if not raw & 0x4 or not raw & 0x10:
        errors.append(f"IRQ_RAW {raw:#x}: codeword failed (bit 2) and frame lock (bit 4) expected")
    if status != raw & 0x4:
        errors.append(f"IRQ_STATUS {status:#x} with IRQ_RAW {raw:#x} and IRQ_ENABLE 0x4")
    if not int(bench.dut.irq_o.value):
        errors.append("irq_o low with IRQ_STATUS set")
    assert await registers.write(0x080, 0x4) == 0
    await bench.wait_cycles(3)
    raw_after, _ = await registers.read(0x088)
    if raw_after & 0x4 or raw_after & 0x10 != raw & 0x10:
        errors.append(f"IRQ_RAW {raw_after:#x} after W1C of bit 2 (was {raw:#x})")
    if int(bench.dut.irq_o.value):
        errors.append("irq_o still high after W1C")
    assert await registers.write(0x00C, 0x2) == 0
    await bench.wait_cycles(3)
    for address in (0x200, 0x204, 0x208, 0x20C, 0x120, 0x128):
        value, _ = await registers.read(address)
        if value:
            errors.append(f"counter {address:#05x} reads {value} after COMMAND[1]")
    return errors


@cocotb.test()
async def blocked_burst(dut):
    """A burst lost to a blockage of the channel becomes erasures and is repaired."""
    rng = np.random.default_rng(SEED + 3)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_DEEP, [QPSK, QPSK, PSK8, QPSK]), (CODE_DEEP, [QPSK] * 4)]

    def block(schedule, channel):
        # from the UW to a few symbols before the next UW
        position = next(i for i, (f, burst) in enumerate(schedule.bursts) if f == first and burst.header.b == 1)
        start = int(channel.sample_of_symbol(schedule.burst_start[position] + 2))
        end = int(channel.sample_of_symbol(schedule.burst_start[position + 1] - 6))
        channel.add_blockage(start, end - start)

    stimulus = make_stimulus(specs, SEED + 3, CHANNEL, tail_frames=[(CODE_SHORT, [QPSK, QPSK])],
                             edit_channel=block)
    checks, last = stream_checks(stimulus.schedule, 1)
    checks.update(missing_checks(stimulus.schedule, [(first, 1)], exact=False))
    await run_stream(dut, stimulus, checks, last_index=last, damaged=[(first, 1)])


@cocotb.test()
async def code_change_drain(dut):
    """The code changes at every frame while heavy backpressure keeps the deinterleaver draining."""
    rng = np.random.default_rng(SEED + 4)
    codes = [CODE_SHORTEST, CODE_DEEP, CODE_SINGLE, CODE_HALF]
    specs = warm_up(rng) + traffic_specs(rng, codes, 4)
    stimulus = make_stimulus(specs, SEED + 4, CHANNEL, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    checks, last = stream_checks(stimulus.schedule, 1)
    await run_stream(dut, stimulus, checks, data_pause=0.9, last_index=last, quiet_cycles=8000)


@cocotb.test()
async def invalid_header_fields(dut):
    """Headers that pass Golay and CRC but break a field rule leave their burst missing."""
    rng = np.random.default_rng(SEED + 5)
    specs = warm_up(rng)
    first = len(specs)
    # one broken header per frame, in burst 1; a lost burst costs 16 erasures of 16
    n, p, m, depth = CODE_HALF.n, CODE_HALF.p, CODE_HALF.m, CODE_HALF.depth
    variants = [
        dict(modulation=3),                    # reserved modulation
        dict(p=1),                             # p below 2
        dict(p=n),                             # p not below n
        dict(n=10, p=4, depth=12),             # D above n
        dict(b=depth),                         # b not below D
        dict(p=p + 2),                         # code differs from the open frame
    ]
    specs += [(CODE_HALF, [QPSK, BPSK]) for _ in variants]
    lost = []

    def edit(schedule):
        for offset, change in enumerate(variants):
            index = first + offset
            frame = schedule.frames[index]
            b = 1
            fields = dict(modulation=frame.modulations[b], n=n, p=p, m=m, depth=depth, b=b,
                          frame_count=frame.frame_count)
            fields.update(change)
            corrupt_burst(schedule, index, b, tx.Header(**fields))
            lost.append((index, b))

    channel = dict(CHANNEL, esn0_db=20.0)
    stimulus = make_stimulus(specs, SEED + 5, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit=edit)
    checks, last = stream_checks(stimulus.schedule, 1)
    checks.update(missing_checks(stimulus.schedule, lost, exact=False))
    await run_stream(dut, stimulus, checks, last_index=last, damaged=lost)


@cocotb.test()
async def header_fail_on_modulation_change(dut):
    """The header of a burst that changes modulation fails; the next UW is still found."""
    rng = np.random.default_rng(SEED + 6)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_DEEP, [PSK8, BPSK, PSK8, QPSK]), (CODE_DEEP, [BPSK, PSK8, BPSK, QPSK])]
    lost = [(first, 1), (first + 1, 1)]

    def edit(schedule):
        for index, b in lost:
            corrupt_burst(schedule, index, b)

    stimulus = make_stimulus(specs, SEED + 6, CHANNEL, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit=edit)
    checks, last = stream_checks(stimulus.schedule, 1)
    checks.update(missing_checks(stimulus.schedule, lost, exact=False))
    await run_stream(dut, stimulus, checks, last_index=last, damaged=lost)


@cocotb.test()
async def lost_burst_zero_at_code_change(dut):
    """The last burst of one frame and burst 0 of the next, with another code, are lost; both are repaired."""
    rng = np.random.default_rng(SEED + 10)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_DEEP, [QPSK, QPSK, BPSK, QPSK]), (CODE_HALF, [QPSK, QPSK]), (CODE_HALF, [BPSK, QPSK])]
    lost = [(first, 3), (first + 1, 0)]

    def edit(schedule):
        for index, b in lost:
            corrupt_burst(schedule, index, b)

    stimulus = make_stimulus(specs, SEED + 10, dict(CHANNEL, esn0_db=20.0),
                             tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit=edit)
    checks, last = stream_checks(stimulus.schedule, 1)
    checks.update(missing_checks(stimulus.schedule, lost, exact=False))
    await run_stream(dut, stimulus, checks, last_index=last, damaged=lost)


# RESET
@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset alone in mid-frame: ports idle in reset, a read in the first cycle after, then relock."""
    await reset_in_traffic(dut, during_output=False)


@cocotb.test()
async def reset_mid_output(dut):
    """The same reset, asserted while m_axis_data offers a byte, which it did in the cycle before too."""
    await reset_in_traffic(dut, during_output=True)


async def reset_in_traffic(dut, during_output):
    rng = np.random.default_rng(SEED + 7)
    warm = warm_up(rng)
    first_traffic = len(warm)
    after_warm = warm_up(rng)  # relock time after the reset
    specs = warm + [(CODE_HALF, [QPSK, BPSK])] * 2 + after_warm + traffic_specs(rng, [CODE_HALF], 2)
    stimulus = make_stimulus(specs, SEED + 7, CHANNEL, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    schedule = stimulus.schedule
    # reset 100 symbols into the second burst of the second traffic frame
    position = next(i for i, (f, _) in enumerate(schedule.bursts) if f == first_traffic + 1) + 1
    reset_symbol = schedule.burst_start[position] + 100

    bench = Bench(dut, seed=SEED + 7)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, CHANNEL["rolloff"])
    assert await registers.write(0x084, 0x5) == 0
    bench.load(stimulus.words)
    reset_sample = int(stimulus.channel.sample_of_symbol(reset_symbol))
    await bench.run_until(lambda: bench.position >= reset_sample, 2 * reset_sample, "reset point")
    if during_output:
        offered = []
        while offered[-2:] != [1, 1]:
            if len(offered) > len(stimulus.words):
                raise AssertionError("no data byte offered after the reset point")
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            offered.append(int(dut.m_axis_data_tvalid.value))
        symbols = stimulus.channel.sample_of_symbol(np.arange(len(stimulus.words) // 3))
        reset_symbol = int(np.searchsorted(symbols, bench.position))
        dut._log.info("reset with a data byte offered, %d symbols after the reset point",
                      reset_symbol - (schedule.burst_start[position] + 100))
    before = bench.codewords()

    # samples stay offered through the reset; the read is queued at the release
    await FallingEdge(dut.clk_i)
    bench.in_reset = True
    dut.rst_ni.value = 0
    for _ in range(37):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.in_reset = False
    release_cycle = bench.cycle
    read = cocotb.start_soon(registers.read(0x084))
    arvalid_cycle = None
    for _ in range(8):
        await RisingEdge(dut.clk_i)
        if arvalid_cycle is None and int(dut.s_axil_arvalid.value):
            arvalid_cycle = bench.cycle
    value, response = await read
    errors = []
    # ARVALID is driven after the first rising edge with rst_ni high, so the
    # second edge is the first one that can take the address
    if arvalid_cycle is None or arvalid_cycle - release_cycle > 2:
        errors.append("read not issued in the first cycle after reset")
    if (value, response) != (0, 0):
        errors.append(f"IRQ_ENABLE read after reset: {value:#x} resp {response}, expected reset value 0")
    await configure(registers, CHANNEL["rolloff"])

    limit = int(len(stimulus.words) * 1.2) + 20000
    await bench.drain(4000, limit)
    after = bench.codewords()

    score_errors, strict_after, scoreboard_after = score_around_reset(schedule, before, after, first_traffic,
                                                                      reset_symbol)
    errors += score_errors + bench.reset_errors
    errors += check_reports(bench.reports(), stimulus, strict_after)
    # the reset cleared the counters, so they hold the codewords decoded after it
    errors += await decoder_counter_errors(registers, after)
    log_summary(dut, scoreboard_after, stimulus, bench)
    await log_status(dut, registers)
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# REGISTERS
@cocotb.test()
async def register_reset_values(dut):
    """Every register's reset value, and SLVERR with zero data on unmapped and misaligned addresses."""
    bench = Bench(dut, seed=SEED)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    errors = []
    for register in register_map():
        value, response = await registers.read(register.address)
        if response != 0:
            errors.append(f"{register.name}: read answered {response}")
        elif register.reset is not None and value != register.reset:
            errors.append(f"{register.name}: reset value {value:#010x}, expected {register.reset:#010x}")
        elif value & ~register.mask:
            errors.append(f"{register.name}: unlisted bits set in {value:#010x}")
    for address in unmapped_addresses():
        value, response = await registers.read_single(address)
        if (value, response) != (0, 2):
            errors.append(f"unmapped {address:#05x}: read {value:#x} resp {response}, expected 0 and SLVERR")
    errors += bench.reset_errors
    assert not errors, "\n".join(errors)


def random_field_value(rng, register):
    value = rng.getrandbits(32) & register.mask
    if register.name == "CTRL":
        value = (value & ~0x3000) | (rng.randint(1, 3) << 12)
    if register.name == "CARRIER_LOCK":
        value = (value & ~0x1F) | rng.randint(0, 5)
    return value


@cocotb.test()
async def register_access(dut):
    """RW read-back with byte strobes, RO and WO behaviour, W1C with nothing raised, refused writes, reset."""
    bench = Bench(dut, seed=SEED)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    rng = random.Random(SEED)
    errors = []
    table = register_map()
    writable = [r for r in table if r.access == "RW"]

    async def expect(register, value, what):
        read, response = await registers.read(register.address)
        if (read, response) != (value, 0):
            errors.append(f"{register.name} {what}: read {read:#010x} resp {response}, expected {value:#010x}")

    # read-write: two values, then two bytes of a third through the strobes
    for register in writable:
        for _ in range(2):
            value = random_field_value(rng, register)
            if await registers.write(register.address, value) != 0:
                errors.append(f"{register.name}: write refused")
            await expect(register, value, "after write")
        base = random_field_value(rng, register)
        await registers.write(register.address, base)
        other = random_field_value(rng, register)
        if await registers.write_strobed(register.address, other, 0b0101) != 0:
            errors.append(f"{register.name}: strobed write refused")
        merged = (other & 0x00FF00FF) | (base & 0xFF00FF00)
        if register.name == "CTRL":
            merged = (merged & ~0x3000) | (base & 0x3000)  # M_acq sits in the unstrobed byte
        await expect(register, merged & register.mask, "after strobe 0101")
    snapshot = {}
    for register in writable:
        snapshot[register.address], _ = await registers.read(register.address)

    # read-only and write-only
    for register in table:
        if register.access == "RO" and register.reset is not None and not register.name.startswith("PATH0_STATE"):
            before, _ = await registers.read(register.address)
            response = await registers.write(register.address, 0xFFFFFFFF)
            after, _ = await registers.read(register.address)
            if after != before:
                errors.append(f"{register.name}: write changed a read-only register ({before:#x} -> {after:#x}, "
                              f"resp {response})")
    await registers.write(0x00C, 0x2)
    value, response = await registers.read(0x00C)
    if (value, response) != (0, 0):
        errors.append(f"COMMAND reads {value:#x} resp {response}, expected 0")

    # W1C with no source raised, and IRQ_STATUS follows the enables
    await registers.write(0x084, 0xFF)
    await registers.write(0x080, 0xFF)
    raw, _ = await registers.read(0x088)
    status, _ = await registers.read(0x080)
    if status != raw & 0xFF:
        errors.append(f"IRQ_STATUS {status:#x} is not IRQ_RAW {raw:#x} and IRQ_ENABLE 0xFF")
    if int(dut.irq_o.value) != int(status != 0):
        errors.append(f"irq_o {dut.irq_o.value} with IRQ_STATUS {status:#x}")
    await registers.write(0x084, snapshot[0x084])

    # refused writes change nothing
    for address in unmapped_addresses():
        response = await registers.write_strobed(address, 0xFFFFFFFF, 0xF)
        if response != 2:
            errors.append(f"write to unmapped {address:#05x} answered {response}, expected SLVERR")
    for register in writable:
        value, _ = await registers.read(register.address)
        if value != snapshot[register.address]:
            errors.append(f"{register.name} changed by a refused write: {value:#010x}")

    # reset alone restores every reset value; the first read follows the release
    await bench.reset(23)
    read = cocotb.start_soon(registers.read(0x000))
    value, response = await read
    if (value, response) != (0x42474C01, 0):
        errors.append(f"ID after reset: {value:#x} resp {response}")
    for register in writable:
        await expect(register, register.reset, "after reset")
    errors += bench.reset_errors
    assert not errors, "\n".join(errors[:30])
