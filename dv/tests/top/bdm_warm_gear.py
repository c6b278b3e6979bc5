import cocotb
import numpy as np

from bdm_acquisition import CODE, PathPoll, bursts_with_start, log_changes, report
from bdm_bench import (Bench, RegisterAccess, build_paths, decode_report, decoder_counter_errors, log_status,
                       log_summary, make_stimulus)
from bdm_cases import CODE_SHORT, QPSK, configure
from bdm_frames import TimedScoreboard, frames_from_reports, log_output_times
from model.bglmodel import scoreboard as sb
from warm_gear_cases import DEAD_GAP, SEEDS

# REGISTERS (interface specification, Registers)
SEARCH = 0x018
STORE = 0x058
PATH_STRIDE = 0x40
PATH_SLIPS = 0x12C
PATH_WARM_ACQS = 0x138

TICK_CYCLES = 40
LOCK_SYMBOLS = 256
BOTH_LOCKS = 0x30
SLIPPED = 2
# The interface specification gives no bound on the reported total frequency. The top-level benches
# hold reports to 2e-4 cycles per sample (8e-4 Rs) of the carrier, and so does this one.
REPORT_RS = 8e-4

def stimulus_for(seed, fields):
    rng = np.random.default_rng([seed, 43])
    channel = dict(rolloff=0.20, esn0_db=fields["esn0_db"], frequency=fields["frequency"],
                   clock_ppm=fields["clock_ppm"], phase=float(rng.uniform(-np.pi, np.pi)), timing=fields["timing"],
                   level=400.0)
    state = {}

    def dead_gap(schedule, model):
        first = int(np.ceil(model.sample_of_symbol(fields["block_symbol"])))
        model.add_blockage(first, fields["gap_samples"], zero_noise=True)
        state["gap"] = (first, first + fields["gap_samples"])

    specs = [(CODE, [QPSK] * CODE.depth)] * fields["frames"]
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channel=dead_gap)
    return stimulus, state["gap"]


async def warm_dead_gap(dut, seed, fields=DEAD_GAP):
    paths = build_paths()
    stimulus, (first_sample, return_sample) = stimulus_for(seed, fields)
    schedule = stimulus.schedule
    model = stimulus.channel
    return_symbol = float(model.symbol_time(return_sample))
    carrier = fields["frequency"]
    bursts = bursts_with_start(schedule)
    tail_index = fields["frames"]
    # every burst whose UW starts a lock time after the return must be reported
    after = [(f, b, start) for _, f, b, start, _ in bursts if start >= return_symbol and f < tail_index]
    required = [(f, b, start) for f, b, start in after if start >= return_symbol + LOCK_SYMBOLS]
    touched = sorted({f for f, _, _ in after})
    dut._log.info("seed %d, %d paths: dead from symbol %.1f (sample %d) to %.1f (sample %d); frames %s after it, "
                  "%d bursts with their UW after the return", seed, paths, model.symbol_time(first_sample),
                  first_sample, return_symbol, return_sample, touched, len(after))
    assert required, "stimulus: no burst after the return"

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    assert await registers.write(SEARCH, fields["search"]) == 0, "SEARCH write refused"
    assert await registers.write(STORE, fields["store"]) == 0, "STORE write refused"
    poll = PathPoll(bench, registers, paths)
    poller = cocotb.start_soon(poll.run())
    bench.load(stimulus.words)

    await bench.run_until(lambda: bench.position >= first_sample, 4 * first_sample, "dead gap")
    warm_before = [(await registers.read(PATH_WARM_ACQS + PATH_STRIDE * p))[0] for p in range(paths)]
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)
    poller.cancel()
    codewords = bench.codewords()
    packets = bench.reports()
    checks = {index: sb.FrameCheck(strict=False) for index in range(tail_index + 1) if index not in touched}
    checks.update(frames_from_reports(schedule, packets, touched))
    scoreboard = TimedScoreboard(schedule, checks)
    scoreboard.compare(codewords, tail_index - 1)
    errors = list(scoreboard.errors) + bench.reset_errors
    errors += await decoder_counter_errors(registers, codewords)
    log_summary(dut, scoreboard, stimulus, bench)
    log_output_times(dut, scoreboard)
    await log_status(dut, registers)

    # both locks within 256 symbols of the return, on every path
    rows = poll.rows
    for path in range(paths):
        label = f"path {path}: " if paths > 1 else ""
        log_changes(dut, rows, path, carrier, origin=0)
        own = [row for row in rows if row[1] == path]
        cleared = next((i for i, row in enumerate(own) if row[0] >= first_sample and row[2] & BOTH_LOCKS != BOTH_LOCKS),
                       None)
        locked = None if cleared is None else next(
            (row for row in own[cleared:] if row[0] >= return_sample and row[2] & BOTH_LOCKS == BOTH_LOCKS), None)
        lock_symbols = None if locked is None else (locked[0] - return_sample) / 4
        if lock_symbols is None or lock_symbols > LOCK_SYMBOLS:
            errors.append(f"{label}both locks {lock_symbols} symbols after the return at symbol {return_symbol:.0f}, "
                          f"limit {LOCK_SYMBOLS}")
        else:
            dut._log.info("%sboth locks %.2f symbols after the return", label, lock_symbols)
        warm_after, _ = await registers.read(PATH_WARM_ACQS + PATH_STRIDE * path)
        if warm_after == warm_before[path]:
            errors.append(f"{label}the return was not a warm acquisition (PATH warm acquisitions {warm_after})")

    # a report for every burst whose UW follows the return, none slipped, each on the carrier
    seen = {}
    for packet in packets:
        fields_read = decode_report(packet)
        if fields_read["kind"] != 0 or fields_read["beats"] != 4:
            continue
        seen.setdefault((fields_read["path"], fields_read["frame_count"], fields_read["b"]), []).append(fields_read)
    for frame_index, b, start in after:
        frame_count = schedule.frames[frame_index].frame_count
        for path in range(paths):
            label = f"path {path} " if paths > 1 else ""
            found = seen.get((path, frame_count, b), [])
            where = f"burst {b} of frame {frame_index} (UW at symbol {start})"
            if not found and (frame_index, b, start) in required:
                errors.append(f"{label}no report for {where}")
            for fields_read in found:
                offset = fields_read["frequency"] * 4 - carrier
                if fields_read["verdict"] == SLIPPED:
                    errors.append(f"{label}{where} reported slipped, total frequency {offset:+.2e} Rs off the carrier")
                if abs(offset) > REPORT_RS:
                    errors.append(f"{label}{where} reported {offset:+.2e} Rs off the carrier, limit {REPORT_RS}")
    slips = [(await registers.read(PATH_SLIPS + PATH_STRIDE * p))[0] for p in range(paths)]
    dut._log.info("PATH slips at the end %s", slips)
    report(dut, errors)


def _register(seed):
    async def test(dut):
        await warm_dead_gap(dut, seed)
    name = f"warm_dead_gap_gear_s{seed}"
    test.__name__ = test.__qualname__ = name
    test.__doc__ = (f"QPSK 8.5 dB at +0.05147 Rs and +15.8 ppm, a dead gap of 11,773 samples from symbol 4,045, "
                    f"seed {seed}: both locks within 256 symbols of the return and no slipped burst after it.")
    globals()[name] = cocotb.test()(test)


for _seed in SEEDS:
    _register(_seed)
