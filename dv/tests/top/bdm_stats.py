import cocotb
import numpy as np

from bdm_bench import (Bench, RegisterAccess, build_paths, check_reports, decode_report, decoder_counter_errors,
                       log_status, make_stimulus)
from bdm_cases import CHANNEL, CODE_DEEP, CODE_SHORT, LOCK_SYMBOLS, QPSK, configure, warm_up
from bdm_directed import (burst_position, cut_after_first_header, expect_register, lenient_frames, report,
                          wait_for_sample)
from model.bglmodel import channel as chm
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

# REGISTERS (interface specification)
COMMAND = 0x00C
COMMAND_CLEAR = 0x2
IRQ_RAW = 0x088
PATH_SATURATIONS = 0x10C
PATH_SAT_MASK = 0x110
PATH_SAT_MASK_HIGH = 0x114
REPORTS_DROPPED = 0x218

IRQ_REPORT_DROPPED = 1
REPORT_FIFO_PACKETS = 8


def path_register(path, address):
    return address + 0x40 * path


# REPORT FIFO FULL (design review R17)
@cocotb.test()
async def report_fifo_full(dut):
    """m_axis_report_tready held low over 16 bursts: eight reports wait in the FIFO, the others are
    dropped and counted in REPORTS_DROPPED, and the codeword counts they carried come with the next
    accepted report, so the counts of all reports add up to every codeword decoded before the last one."""
    seed = SEED + 50
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    frames = 6
    specs += [(CODE_DEEP, [QPSK] * CODE_DEEP.depth) for _ in range(frames)]
    # frame T1 is whole, and T2 gives the verdict of T1's last burst
    last_tail = len(specs)
    specs += [(CODE_SHORT, [QPSK, QPSK])]
    stimulus = make_stimulus(specs, seed, dict(CHANNEL, esn0_db=30.0), tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    cut_after_first_header(stimulus, last_tail + 1)
    schedule = stimulus.schedule
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=first + frames - 1)
    stall_from = int(stimulus.channel.sample_of_symbol(schedule.burst_start[burst_position(schedule, first)]))
    stall_to = int(stimulus.channel.sample_of_symbol(schedule.burst_start[burst_position(schedule, first + 4)]))

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, stimulus.channel.rolloff)
    bench.load(stimulus.words)
    await wait_for_sample(bench, stall_from, 2 * len(stimulus.words), "start of the stall")
    bench.report.pause = True
    held = bench.report.count()
    await wait_for_sample(bench, stall_to, 2 * len(stimulus.words), "end of the stall")
    dut._log.info("report tready low from sample %d to %d (frames %d to %d)", stall_from, stall_to, first,
                  first + 3)
    bench.report.pause = False
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)

    errors = []
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(schedule, checks)
    scoreboard.compare(codewords, first + frames - 1)
    errors += scoreboard.errors
    packets = bench.reports()
    reports = [decode_report(packet) for packet in packets]
    if held < 1:
        errors.append("no report before the stall")

    # the bursts of the checked frames that have no report are the dropped ones
    reported = {(r["frame_count"], r["b"]) for r in reports if r["kind"] == 0}
    missing = []
    for frame_index, burst in schedule.bursts:
        key = (schedule.frames[frame_index].frame_count, burst.header.b)
        if first <= frame_index < first + frames and key not in reported:
            missing.append((frame_index, burst.header.b))
    dut._log.info("bursts with no report: %s", missing)
    dropped, _ = await registers.read(REPORTS_DROPPED)
    stalled = 4 * CODE_DEEP.depth
    if not stalled - REPORT_FIFO_PACKETS - 2 <= len(missing) <= stalled - REPORT_FIFO_PACKETS + 1:
        errors.append(f"{len(missing)} bursts of the stalled frames have no report; {stalled} verdicts fell in "
                      f"the stall and the FIFO holds {REPORT_FIFO_PACKETS}")
    if dropped != len(missing):
        errors.append(f"REPORTS_DROPPED {dropped}, but {len(missing)} bursts have no report")
    errors += check_reports(packets, stimulus, set(range(first, first + frames)), damaged=missing)
    await expect_register(registers, IRQ_RAW, 1 << IRQ_REPORT_DROPPED, "IRQ_RAW report dropped", errors,
                          mask=1 << IRQ_REPORT_DROPPED)

    # frame T1 is decoded after the verdict of its last burst, which is the last report
    before = [cw for index, group in scoreboard.matched if index < last_tail for cw in group]
    later = [cw for index, group in scoreboard.matched if index >= last_tail for cw in group]
    if len(before) + len(later) != len(codewords):
        errors.append("output codewords outside the matched frames")
    expected = dict(ok=sum(1 for cw in before if not cw.failed and cw.corrected == 0),
                    corrected=sum(1 for cw in before if not cw.failed and cw.corrected > 0),
                    failed=sum(1 for cw in before if cw.failed))
    totals = {key: sum(r[key] for r in reports if r["kind"] == 0) for key in expected}
    dut._log.info("codeword counts over the reports %s, output before the last report %s", totals, expected)
    if totals != expected:
        errors.append(f"codeword counts over all reports {totals}, expected {expected} from the output: the "
                      "counts of the dropped reports were not carried to the next accepted report")
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    await log_status(dut, registers)
    report(dut, errors)


# SATURATION AT THE SAMPLE INPUT
# PATH_SAT_MASK bits the specification marks as never reached from the sample input (bit 30 is left open)
UNREACHABLE_BITS = (0, 6, 13, 14, 15, 16, 18, 19, 20, 24, 25, 26, 27)
LISTED_BITS = (0, 1, 2, 3, 4, 5, 6, 8, 9, 12, 13, 14, 15, 16, 18, 19, 20, 21, 24, 25, 26, 27, 28, 29, 30, 31)
# reached by this stimulus by the specification's own conditions
REQUIRED_BITS = (1, 2, 3)


def overdrive_words(seed):
    """Signal at the normal level, silence, a clipping return, then DC steps from rail to rail."""
    rng = np.random.default_rng(seed)
    segments = [("normal", 6000, 400.0, 0.0), ("silence", 6000, 0.0, 0.0), ("overload", 6000, 6000.0, 0.0),
                ("normal", 4000, 400.0, 0.0), ("dc high", 4000, 400.0, 1700.0), ("dc low", 4000, 400.0, -1700.0),
                ("normal", 4000, 400.0, 0.0)]
    total = sum(length for _, length, _, _ in segments)
    channel = chm.Channel(rolloff=0.20, esn0_db=20.0, frequency=0.03, level=1.0, seed=seed)
    x = channel.run(tx.k_to_complex(2 * rng.integers(0, 4, total // 4 + 64)), count=total)
    start = 0
    marks = []
    for name, length, level, dc in segments:
        x[start:start + length] = x[start:start + length] * level + dc * (1 + 1j)
        marks.append((name, start))
        start += length
    re, im, clipped = chm.quantize(x)
    return chm.pack_samples(re, im), marks, clipped


@cocotb.test()
async def saturation_overdrive(dut):
    """Silence, a clipping return and DC steps at the input: PATH_SATURATIONS counts, PATH_SAT_MASK
    shows the AGC, AGC-loop and energy-sample bits, never a bit the specification marks as not
    reachable from the input, and COMMAND[1] clears both."""
    paths = build_paths()
    words, marks, clipped = overdrive_words(SEED + 51)
    bench = Bench(dut, seed=SEED, data_pause=0.0, report_pause=0.0)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    errors = []
    for path in range(paths):
        await expect_register(registers, path_register(path, PATH_SATURATIONS), 0, "count after reset", errors)
        await expect_register(registers, path_register(path, PATH_SAT_MASK), 0, "mask after reset", errors)
    bench.load(words)
    dut._log.info("segments (name, first sample): %s, %d samples clipped", marks, clipped)
    await bench.run_until(lambda: bench.position >= len(words), 4 * len(words), "end of samples")
    await bench.wait_cycles(200)

    for path in range(paths):
        count, _ = await registers.read(path_register(path, PATH_SATURATIONS))
        mask, _ = await registers.read(path_register(path, PATH_SAT_MASK))
        high, _ = await registers.read(path_register(path, PATH_SAT_MASK_HIGH))
        bits = [bit for bit in range(32) if mask >> bit & 1]
        dut._log.info("path %d: PATH_SATURATIONS %d, PATH_SAT_MASK %#010x (bits %s), HIGH %#x", path, count, mask,
                      bits, high)
        where = f"path {path}"
        for bit in REQUIRED_BITS:
            if not mask >> bit & 1:
                errors.append(f"{where}: PATH_SAT_MASK bit {bit} clear after the overdrive")
        for bit in bits:
            if bit in UNREACHABLE_BITS:
                errors.append(f"{where}: PATH_SAT_MASK bit {bit} set, a site the specification marks as not "
                              "reachable from the input")
            elif bit not in LISTED_BITS:
                errors.append(f"{where}: PATH_SAT_MASK bit {bit} set, a bit the specification does not list")
        if high:
            errors.append(f"{where}: PATH_SAT_MASK_HIGH {high:#x}, no site is listed there")
        # each set bit saturated at least once, and each event is counted once
        if count < len(bits):
            errors.append(f"{where}: PATH_SATURATIONS {count} below the {len(bits)} mask bits set")

    # the mask is sticky until the statistics are cleared, then both read zero
    assert await registers.write(COMMAND, COMMAND_CLEAR) == 0
    for path in range(paths):
        await expect_register(registers, path_register(path, PATH_SATURATIONS), 0, f"path {path} count after clear",
                              errors)
        await expect_register(registers, path_register(path, PATH_SAT_MASK), 0, f"path {path} mask after clear",
                              errors)
    errors += bench.reset_errors
    report(dut, errors)
