import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from bdm_bench import (Bench, RegisterAccess, build_paths, check_reports, decoder_counter_errors, log_status,
                       log_summary, make_stimulus)
from bdm_cases import BPSK, CHANNEL, CODE_HALF, CODE_SHORT, QPSK, configure, stream_checks, traffic_specs, warm_up
from model.bglmodel import scoreboard as sb

SEED = cocotb.RANDOM_SEED

CLOCK_PS = 2500
# rst_ni falls this long after a rising edge, once per phase
PHASES_PS = (1, 1250, 2499)
IRQ_ENABLE = 0x084
PATH_STATE = 0x100
TRACKING = 4


def segment(seed, tail=False):
    """Warm-up frames, then two traffic frames; the reset falls inside the second."""
    rng = np.random.default_rng(seed)
    warm = warm_up(rng)
    specs = warm + [(CODE_HALF, [QPSK, BPSK])] + traffic_specs(rng, [CODE_HALF], 1)
    tail_frames = [(CODE_SHORT, [QPSK, QPSK])] if tail else ()
    stimulus = make_stimulus(specs, seed, CHANNEL, tail_frames=tail_frames)
    return stimulus, len(warm)


def first_frame_errors(stimulus, first_traffic, codewords):
    """The first traffic frame must be out before the reset; later frames may be cut by it."""
    checks = {index: sb.FrameCheck(strict=index == first_traffic) for index in range(len(stimulus.schedule.frames))}
    scoreboard = sb.Scoreboard(stimulus.schedule, checks)
    scoreboard.compare(codewords, first_traffic)
    return scoreboard.errors


async def tracking_errors(registers, label):
    errors = []
    for path in range(build_paths()):
        value, response = await registers.read(PATH_STATE + 0x40 * path)
        locks = (value >> 4) & 7
        if response or value & 7 != TRACKING or locks != 7:
            errors.append(f"{label}: path {path} not tracking with every lock before the reset "
                          f"(PATH_STATE {value:#06x} resp {response})")
    return errors


async def pulse(bench, registers, cycles, phase_ps, words, label):
    """rst_ni low for cycles clock periods from phase_ps after a rising edge, then an IRQ_ENABLE read at once.

    The next sample words are offered from the release on.
    """
    dut = bench.dut
    await RisingEdge(dut.clk_i)
    await Timer(phase_ps, unit="ps")
    fall_ps = get_sim_time("ps")
    bench.in_reset = True
    dut.rst_ni.value = 0
    await Timer(cycles * CLOCK_PS, unit="ps")
    dut.rst_ni.value = 1
    bench.in_reset = False
    bench.load(words)
    dut._log.info("%s: rst_ni low from %d ps to %d ps, %d ps after an edge", label, fall_ps, get_sim_time("ps"),
                  phase_ps)

    # the read is queued at the release and its address goes out after the next edge
    release_cycle = bench.cycle
    read = cocotb.start_soon(registers.read(IRQ_ENABLE))
    arvalid_cycle = None
    for _ in range(8):
        await RisingEdge(dut.clk_i)
        if arvalid_cycle is None and int(dut.s_axil_arvalid.value):
            arvalid_cycle = bench.cycle
    value, response = await read
    errors = []
    if arvalid_cycle is None or arvalid_cycle - release_cycle > 2:
        errors.append(f"{label}: read not issued in the first cycle after the reset")
    if (value, response) != (0, 0):
        errors.append(f"{label}: IRQ_ENABLE read after the reset {value:#x} resp {response}, expected 0")
    return errors


async def reset_pulses(dut, cycles):
    precision = cocotb.simulator.get_precision()
    dut._log.info("time precision 1e%d s, clock period %d ps", precision, CLOCK_PS)
    assert precision <= -12, f"time precision 1e{precision} s cannot place rst_ni {min(PHASES_PS)} ps after an edge"

    seed = SEED + 11 + 10 * cycles
    bench = Bench(dut, seed=seed)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    errors = []

    # STREAM AND PULSES
    stimulus, first_traffic = segment(seed)
    for index, phase_ps in enumerate(PHASES_PS):
        label = f"reset {index} ({cycles} cycles at {phase_ps} ps)"
        await configure(registers, CHANNEL["rolloff"])
        assert await registers.write(IRQ_ENABLE, 0x5) == 0
        if index == 0:
            bench.load(stimulus.words)

        # 100 symbols into the second burst of the second traffic frame
        schedule = stimulus.schedule
        position = next(i for i, (f, _) in enumerate(schedule.bursts) if f == first_traffic + 1) + 1
        reset_sample = int(stimulus.channel.sample_of_symbol(schedule.burst_start[position] + 100))
        await bench.run_until(lambda: bench.position >= reset_sample, 2 * reset_sample, f"{label} point")
        errors += await tracking_errors(registers, label)
        errors += [f"{label}: {text}" for text in first_frame_errors(stimulus, first_traffic, bench.codewords())]

        # samples stay offered at one per cycle through the reset, from a new stream after it
        stimulus, first_traffic = segment(seed + index + 1, tail=index == len(PHASES_PS) - 1)
        errors += await pulse(bench, registers, cycles, phase_ps, stimulus.words, label)

        # what the old stream left in the sinks is not scored
        bench.codewords()
        bench.reports()

    # RECOVERY
    await configure(registers, CHANNEL["rolloff"])
    checks, last = stream_checks(stimulus.schedule, 1)
    await bench.drain(4000, int(len(stimulus.words) * 1.2) + 20000)
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(stimulus.schedule, checks)
    scoreboard.compare(codewords, last)
    strict = {i for i in range(len(stimulus.schedule.frames)) if scoreboard.check_for(i).strict}
    if not strict:
        errors.append("no frame checked strictly after the last reset")
    errors += scoreboard.errors
    errors += check_reports(bench.reports(), stimulus, strict, codewords=codewords)
    # the last reset cleared the counters, so they hold the codewords decoded after it
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    log_summary(dut, scoreboard, stimulus, bench)
    await log_status(dut, registers)
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def reset_pulse_1(dut):
    """rst_ni low for one cycle in mid-traffic, at three phases of the clock."""
    await reset_pulses(dut, 1)


@cocotb.test()
async def reset_pulse_2(dut):
    """The same for two cycles."""
    await reset_pulses(dut, 2)


@cocotb.test()
async def reset_pulse_3(dut):
    """The same for three cycles."""
    await reset_pulses(dut, 3)
