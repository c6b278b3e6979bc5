import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from bdm_acquisition import (CODE, FCW_PER_RS, FRAME_SYMBOLS, PathPoll, bursts_with_start, log_changes, qpsk_specs,
                             report, signed32)
from bdm_bench import Bench, RegisterAccess, decode_report, log_status, log_summary, make_stimulus
from bdm_cases import CODE_SHORT, QPSK, configure, lenient_before
from model.bglmodel import scoreboard as sb
from warm_cases import WARM_CASES

# REGISTERS (interface specification, Registers)
SEARCH = 0x018
STORE = 0x058
PATH_SLIPS = 0x12C
PATH_WARM_ACQS = 0x138
TICK_COUNT = 0x060
STORE_ENTRY = 0x400  # entry 0 of path 0

LOCK_SYMBOLS = 256
UW_SYMBOLS = 64
ON_CARRIER_RS = 2e-4
VERIFIED = 0
# traffic before the blockage, enough for the store to learn the drift at U = 4
LEARN_SYMBOLS = 8800
AFTER_SYMBOLS = 4 * FRAME_SYMBOLS
# Ticks are compressed only this far inside the gap. The store keeps learning until the blocked tag
# reaches the path, about 170 samples into the gap, and compressed ticks there would give it
# updates over many ticks of a fading signal that a real gap does not give.
COMPRESS_MARGIN = 512


class TickBench(Bench):
    """Samples back to back with time_tick_i pulsed together with given samples, so that the ticks
    follow the samples as the channel's drift does. Ticks come every tick_samples samples, and every
    gap_samples samples inside a compressed gap (first, end)."""

    def __init__(self, dut, seed, tick_samples, gap=None, gap_samples=None):
        super().__init__(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=tick_samples,
                         clock_impl="gpi")
        self.tick_samples = tick_samples
        self.compressed = gap
        self.gap_samples = gap_samples

    def tick_with(self, position):
        if self.compressed is not None and self.compressed[0] <= position < self.compressed[1]:
            return position % self.gap_samples == self.gap_samples - 1
        return position % self.tick_samples == self.tick_samples - 1

    async def _tick(self):
        return

    async def _drive(self):
        dut = self.dut
        edge = RisingEdge(dut.clk_i)
        presented = False
        ticked = -1
        while True:
            await edge
            self.cycle += 1
            dut.time_tick_i.value = 0
            if presented and (int(dut.s_axis_sample_tready.value) & 1 or not int(dut.rst_ni.value)):
                self.position += 1
            presented = False
            if self.position >= len(self.words):
                dut.s_axis_sample_tvalid.value = 0
                if len(self.words) and self.cycle % self.tick_samples == 0:
                    dut.time_tick_i.value = 1
                continue
            if self.position != ticked and self.tick_with(self.position):
                dut.time_tick_i.value = 1
                ticked = self.position
            dut.s_axis_sample_tvalid.value = 1
            dut.s_axis_sample_tdata.value = int(self.words[self.position])
            presented = True


def compress_ticks(channel, first, end, tick_samples, gap_samples, step=64):
    """Extra ticks of a compressed gap in the channel's time, spread in steps of step samples."""
    extra = step * (1 / gap_samples - 1 / tick_samples)
    for sample in range(first + step, end + 1, step):
        channel.add_tick_burst(sample, extra)


async def warm_return(dut, case, seed):
    fields = WARM_CASES[case]
    rng = np.random.default_rng([seed, 31])
    tick_samples = fields["tick_samples"]
    gap_samples = fields["gap_samples"]
    # the first UW after the return comes 264 to 316 symbols after it, as in a return in mid-burst
    burst_symbols = FRAME_SYMBOLS // CODE.depth
    nominal = LEARN_SYMBOLS + fields["gap_length"] // 4 + LOCK_SYMBOLS
    uw_symbol = -(-nominal // burst_symbols) * burst_symbols
    return_symbol = uw_symbol - int(rng.integers(264, 317))
    block_symbol = return_symbol - fields["gap_length"] // 4
    specs = qpsk_specs(return_symbol + AFTER_SYMBOLS)
    tail_index = len(specs)
    state = {}

    def blockage(schedule, channel):
        first = int(channel.sample_of_symbol(block_symbol))
        end = first + fields["gap_length"]
        state["gap"] = (first, end)
        if fields["dead"]:
            channel.add_blockage(first, end - first, zero_noise=True)
        else:
            channel.add_blockage(first, end - first, attenuation_db=fields["gap_attenuation_db"])
        if gap_samples is not None:
            compress_ticks(channel, first + COMPRESS_MARGIN, end - COMPRESS_MARGIN, tick_samples, gap_samples)

    rx_rng = np.random.default_rng([seed, 37])
    channel = dict(rolloff=0.20, esn0_db=fields["esn0_db"], frequency=fields["frequency"],
                   drift=fields["drift_fcw"] / FCW_PER_RS, ticks_per_sample=1 / tick_samples,
                   clock_ppm=fields["clock_ppm"], phase=float(rx_rng.uniform(-np.pi, np.pi)),
                   timing=float(rx_rng.uniform(0, 1)), level=400.0)
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channel=blockage)
    schedule = stimulus.schedule
    model = stimulus.channel
    first_sample, return_sample = state["gap"]
    return_symbol = float(model.symbol_time(return_sample))
    bursts = bursts_with_start(schedule)
    after = next(burst for burst in bursts if burst[3] >= return_symbol)
    _, after_frame, after_b, uw_symbol, _ = after
    uw_sample = int(model.sample_of_symbol(uw_symbol))
    checks = lenient_before(schedule, return_symbol)
    checks[tail_index] = sb.FrameCheck(strict=False)
    for index in range(tail_index):
        start = min(burst[3] for burst in bursts if burst[1] == index)
        if start < 3072:
            checks[index] = sb.FrameCheck(strict=False)
    dut._log.info("%s seed %d: blocked from symbol %.0f, return at symbol %.0f (sample %d), first whole burst "
                  "b=%d of frame %d with its UW at symbol %d; carrier %+.5f Rs at the return", case, seed,
                  model.symbol_time(first_sample), return_symbol, return_sample, after_b, after_frame, uw_symbol,
                  model.frequency_at(return_sample))

    gap = (first_sample + COMPRESS_MARGIN, return_sample - COMPRESS_MARGIN) if gap_samples is not None else None
    bench = TickBench(dut, seed, tick_samples, gap, gap_samples)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    assert await registers.write(STORE, fields["store"]) == 0
    if fields["search"] is not None:
        assert await registers.write(SEARCH, fields["search"]) == 0
    poll = PathPoll(bench, registers, 1)
    poller = cocotb.start_soon(poll.run())
    bench.load(stimulus.words)

    await bench.run_until(lambda: bench.position >= first_sample, 4 * first_sample, "blockage")
    warm_before, _ = await registers.read(PATH_WARM_ACQS)
    slips_before, _ = await registers.read(PATH_SLIPS)
    await bench.run_until(lambda: bench.position >= return_sample - 256, 4 * return_sample, "return")
    entry = [(await registers.read(STORE_ENTRY + 4 * word))[0] for word in range(4)]
    ticks, _ = await registers.read(TICK_COUNT)
    dut._log.info("entry before the return: FCW %+.5f Rs, drift %.1f FCW per tick (channel %.1f), stamp %d, "
                  "info %#x; TICK_COUNT %d, channel ticks %.0f", signed32(entry[0]) / FCW_PER_RS,
                  signed32(entry[1]) / 2**16, fields["drift_fcw"], entry[2], entry[3], ticks,
                  model.ticks_at(bench.position))
    limit = int(len(stimulus.words) * 1.2) + 20000
    await bench.drain(3000, limit)
    poller.cancel()
    codewords = bench.codewords()
    packets = bench.reports()
    scoreboard = sb.Scoreboard(schedule, checks)
    scoreboard.compare(codewords, tail_index - 1)
    errors = list(scoreboard.errors) + bench.reset_errors
    log_summary(dut, scoreboard, stimulus, bench)
    await log_status(dut, registers)
    warm_after, _ = await registers.read(PATH_WARM_ACQS)
    slips_after, _ = await registers.read(PATH_SLIPS)

    # both locks after the return
    rows = poll.rows
    carrier_rs = float(model.frequency_at(return_sample))
    log_changes(dut, rows, 0, carrier_rs, origin=return_sample)
    cleared = next((i for i, row in enumerate(rows) if row[0] >= first_sample and row[2] & 0x30 != 0x30), None)
    locked = None if cleared is None else next(
        (row for row in rows[cleared:] if row[0] >= return_sample and row[2] & 0x30 == 0x30), None)
    lock_symbols = None if locked is None else (locked[0] - return_sample) / 4
    if lock_symbols is None or lock_symbols > LOCK_SYMBOLS:
        errors.append(f"both locks {lock_symbols} symbols after the return at symbol {return_symbol:.0f}, "
                      f"limit {LOCK_SYMBOLS}")
    if warm_after == warm_before:
        errors.append("the return was not a warm acquisition")

    # frequency over the first UW after the return
    uw_rows = [row for row in rows if uw_sample <= row[0] < uw_sample + 4 * UW_SYMBOLS]
    if not uw_rows:
        errors.append("no status read over the first UW after the return")
    else:
        offsets = [signed32((row[3] + row[4]) & 0xFFFFFFFF) / FCW_PER_RS - float(model.frequency_at(row[0]))
                   for row in uw_rows]
        mean = float(np.mean(offsets))
        dut._log.info("first UW after the return, symbol %d: PATH_STATE %s, total less the carrier %s Rs, mean "
                      "%+.2e", uw_symbol, [hex(row[2]) for row in uw_rows], [f"{x:+.2e}" for x in offsets], mean)
        if abs(mean) > ON_CARRIER_RS:
            errors.append(f"first UW after the return (symbol {uw_symbol}): total frequency {mean:+.2e} Rs off the "
                          f"carrier on average over {len(uw_rows)} reads, limit {ON_CARRIER_RS}")

    # first whole burst after the return
    key = (schedule.frames[after_frame].frame_count, after_b)
    found = [decode_report(packet) for packet in packets]
    found = [burst for burst in found if (burst["frame_count"], burst["b"]) == key]
    if not found:
        errors.append(f"no report for the first whole burst after the return (b={after_b} of frame {after_frame})")
    for burst in found:
        offset = burst["frequency"] * 4 - float(model.frequency_at(uw_sample))
        dut._log.info("report of the first whole burst: verdict %d, total frequency %+.2e Rs off the carrier",
                      burst["verdict"], offset)
        if abs(offset) > ON_CARRIER_RS:
            errors.append(f"the first whole burst after the return (b={after_b} of frame {after_frame}) is reported "
                          f"{offset:+.2e} Rs off the carrier, limit {ON_CARRIER_RS}")
        if burst["verdict"] != VERIFIED:
            errors.append(f"the first whole burst after the return (b={after_b} of frame {after_frame}, UW at "
                          f"symbol {uw_symbol}) has verdict {burst['verdict']}, expected verified")
    dut._log.info("warm acquisitions %d to %d, slips %d to %d", warm_before, warm_after, slips_before, slips_after)
    report(dut, errors)


def _register(case, seed):
    async def test(dut):
        await warm_return(dut, case, seed)
    name = f"{case}_s{seed}"
    test.__name__ = test.__qualname__ = name
    globals()[name] = cocotb.test()(test)


for _case, _fields in WARM_CASES.items():
    for _seed in _fields["seeds"]:
        _register(_case, _seed)
