import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "reacq"))
sys.path.insert(0, str(HERE.parent / "path"))

import reacq_bench  # noqa: E402
from reacq_bench import (CTRL, PATH_STATE, PATH_STRIDE, QPSK, ROLLOFF_CODES, Gap, load_stream, open_run,  # noqa: E402
                         pass_gap, store_address)

COMMAND = 0x00C
ACQ_IDLE, ACQ_COLD, ACQ_WARM, ACQ_SETTLE, ACQ_TRACK, ACQ_BLOCKED = range(6)
ROLLOFF = 0.20
ESN0_DB = 12.0
CTRL_RUN = 1 | ROLLOFF_CODES[ROLLOFF] << 8 | 2 << 12  # as open_run writes it

# Lock clear bounds in cycles. Both lock bits read 0 two cycles after the first cycle that shows a
# search, and [4] to [6] four cycles after the first bvalid cycle of the disable, in every run
# measured, dense and sparse, on both builds. The bounds are those rounded up to 10 cycles.
SEARCH_CLEAR_CYCLES = int(os.environ.get("LOCK_CLEAR_SEARCH_CYCLES", "10"))
DISABLE_CLEAR_CYCLES = int(os.environ.get("LOCK_CLEAR_DISABLE_CYCLES", "10"))

# PATH_STATE bits taken from the path status, [15] (deinterleaver busy) is not a path field
STATE_BITS = 0x7F7
REGISTER_READS = 48  # back-to-back PATH_STATE reads over each restart and disable
TAIL_CYCLES = 600  # six samples of the sparse runs
SETTLE_SYMBOLS = 200  # tracking with both locks held this long before each restart
SHORT_BLOCK_SYMBOLS = 128  # under GAP at 400 samples per tick, so the return resumes
LONG_GAP_SECONDS = 0.01  # past GAP, so the return takes the prediction


@dataclass
class SearchStart:
    path: int
    cycle: int
    cause: str
    state: int
    previous: int
    locks: tuple  # timing and carrier lock in the start cycle
    frame_lock: int
    clear: list = field(default_factory=lambda: [None, None])  # cycles from the start to each lock reading 0


@dataclass
class Blockage:
    path: int
    cycle: int
    locks: tuple  # in the last cycle before the blockage showed
    changed: list = field(default_factory=list)  # (cycle, locks) that differed while blocked
    end: int | None = None
    after: tuple | None = None  # (state, timing, carrier) in the first cycle past the blockage


class LockWatch:
    """Per-cycle view of each path's status as PATH_STATE reads it, with the address handshakes of
    the register port and the first bvalid cycle of each write."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        layout = bench.status_layout
        offsets = {name: shift for name, shift, _, _ in layout.offsets()}
        self.shifts = {name: offsets[name] for name in ("state", "timing_lock", "carrier_lock", "frame_lock",
                                                       "blocked", "rotation")}
        self.cycle = 0
        self.cause = "reset"
        self.starts = []
        self.blockages = []
        self.history = {path: {} for path in range(bench.paths)}  # cycle -> PATH_STATE bits, while recording
        self.recording = False
        self.read_cycles = []
        self.bvalid_cycles = []
        self.open_blockage = {}

    def state_word(self, path):
        word = int(self.bench.status_handles[path].value)
        value = 0
        for name, bit, width in (("state", 0, 3), ("timing_lock", 4, 1), ("carrier_lock", 5, 1),
                                 ("frame_lock", 6, 1), ("blocked", 7, 1), ("rotation", 8, 3)):
            value |= ((word >> self.shifts[name]) & ((1 << width) - 1)) << bit
        return value

    async def run(self):
        dut = self.dut
        previous = {path: None for path in range(self.bench.paths)}
        bvalid_before = 0
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_ni.value):
                continue
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.read_cycles.append(self.cycle)
            bvalid = int(dut.s_axil_bvalid.value)
            if bvalid and not bvalid_before:
                self.bvalid_cycles.append(self.cycle)
            bvalid_before = bvalid and not int(dut.s_axil_bready.value)
            for path in range(self.bench.paths):
                word = self.state_word(path)
                if self.recording:
                    self.history[path][self.cycle] = word
                self.step(path, word, previous[path])
                previous[path] = word

    def step(self, path, word, before):
        state, timing, carrier = word & 7, word >> 4 & 1, word >> 5 & 1
        for start in self.starts:
            if start.path == path:
                for index, lock in enumerate((timing, carrier)):
                    if start.clear[index] is None and not lock:
                        start.clear[index] = self.cycle - start.cycle
        if before is None:
            return
        last_state = before & 7
        if state in (ACQ_COLD, ACQ_WARM) and state != last_state:
            # a search from settling or tracking with no event of the run is the line timer's or RETRY's
            quiet = self.cause == "reset" or self.cause.startswith("after")
            cause = "line left" if last_state in (ACQ_SETTLE, ACQ_TRACK) and quiet else self.cause
            self.starts.append(SearchStart(path, self.cycle, cause, state, last_state, (timing, carrier),
                                           before >> 6 & 1, [0 if not timing else None, 0 if not carrier else None]))
        blockage = self.open_blockage.get(path)
        if state == ACQ_BLOCKED and blockage is None:
            self.open_blockage[path] = blockage = Blockage(path, self.cycle, (before >> 4 & 1, before >> 5 & 1))
            self.blockages.append(blockage)
        if blockage is not None:
            if state == ACQ_BLOCKED:
                if (timing, carrier) != blockage.locks:
                    blockage.changed.append((self.cycle, (timing, carrier)))
            else:
                blockage.end = self.cycle
                blockage.after = (state, timing, carrier)
                del self.open_blockage[path]


async def read_burst(registers, path, count):
    values = []
    for _ in range(count):
        value, response = await registers.read(PATH_STATE + PATH_STRIDE * path)
        assert response == 0, "PATH_STATE read refused"
        values.append(value)
    return values


def register_offsets(watch, path, first_read, values):
    """Offsets k for which every PATH_STATE read equals the path status k cycles before its address
    handshake, among 0 to 3."""
    cycles = watch.read_cycles[first_read:first_read + len(values)]
    history = watch.history[path]
    matching = []
    for offset in range(4):
        if all(cycle - offset in history and history[cycle - offset] == value & STATE_BITS
               for cycle, value in zip(cycles, values)):
            matching.append(offset)
    return matching, cycles


async def wait_tracking(bench, watch, paths, limit_cycles, what):
    """Until every path shows tracking with both locks and frame lock, then SETTLE_SYMBOLS more."""
    start = watch.cycle
    while not all(watch.state_word(path) & 0x77 == 0x70 | ACQ_TRACK for path in paths):
        if watch.cycle - start > limit_cycles:
            raise AssertionError(f"watchdog: tracking with both locks and frame lock not reached for {what} in "
                                 f"{limit_cycles} cycles")
        await bench.wait_cycles(16)
    await bench.wait_cycles(4 * SETTLE_SYMBOLS)


async def restart_with_reads(watch, registers, path, cause, address, value, errors):
    """Write the register with back-to-back PATH_STATE reads alongside, with the samples spaced as
    in the sparse runs from just before the write to TAIL_CYCLES after the reads; returns the first
    bvalid cycle."""
    watch.cause = cause
    watch.recording = True
    bench = watch.bench
    bench.sparse = bench.sparse_cycles > 1
    await watch.bench.wait_cycles(4)
    first_read = len(watch.read_cycles)
    writes_before = len(watch.bvalid_cycles)
    reads = cocotb.start_soon(read_burst(registers, path, REGISTER_READS))
    assert await registers.write(address, value) == 0, f"{cause}: write refused"
    values = await reads
    await bench.wait_cycles(TAIL_CYCLES)
    watch.recording = False
    watch.cause = f"after {cause}"
    bench.sparse = False
    offsets, cycles = register_offsets(watch, path, first_read, values)
    watch.dut._log.info("%s, path %d: %d PATH_STATE reads from cycle %d to %d equal the path status %s cycles "
                        "before their address handshake", cause, path, len(values), cycles[0], cycles[-1],
                        offsets or "no")
    if 0 not in offsets:
        errors.append(f"{cause}: PATH_STATE reads differ from the path status in their handshake cycle (matching "
                      f"offsets {offsets})")
    return watch.bvalid_cycles[writes_before]


def disable_clear(watch, path, bvalid_cycle, limit):
    """Cycles from the first bvalid cycle of the disable to [4], [5] and [6] each reading 0."""
    history = watch.history[path]
    before = history.get(bvalid_cycle - 1)
    watch.dut._log.info("path %d: PATH_STATE %s in the cycle before the disable's first bvalid cycle %d", path,
                        None if before is None else hex(before), bvalid_cycle)
    result = []
    for bit in (4, 5, 6):
        zero = next((cycle for cycle in sorted(history) if cycle >= bvalid_cycle and not history[cycle] >> bit & 1),
                    None)
        result.append(None if zero is None or zero - bvalid_cycle > limit else zero - bvalid_cycle)
    return result


# RUN
async def lock_clear(dut, paths, seed, sparse_cycles=1):
    """Lock bits around every search start and blockage of one run: cold start, a short blockage
    that resumes, a 10 ms blockage with a warm return, COMMAND[0] and CTRL.enable cleared while
    tracking, then set again."""
    long_gap = Gap(LONG_GAP_SECONDS)
    long_gap.expect_warm = True
    seed = int(os.environ.get("LOCK_CLEAR_SEED", str(seed)))
    stream = reacq_bench.build_stream(seed, QPSK, ROLLOFF, [long_gap], esn0_db=ESN0_DB, warm_up_symbols=6000,
                                      learn_symbols=1600, after_symbols=9000, paths=paths)
    short_start = long_gap.block_symbol - 900
    stream.stretches = [(short_start, SHORT_BLOCK_SYMBOLS, dict(attenuation_db=reacq_bench.BLOCK_ATTENUATION_DB))]
    bench, registers = await open_run(dut, seed, ROLLOFF, paths=paths, sparse_cycles=sparse_cycles, stream=stream)
    dut._log.info("seed %d, %d paths, one sample every %d cycles over each return, restart and disable, Es/N0 %g dB",
                  seed, paths, sparse_cycles, ESN0_DB)
    watch = LockWatch(bench)
    cocotb.start_soon(watch.run())
    load_stream(bench, stream)
    every = list(range(paths))
    errors = []

    # short blockage in tracking
    short_sample = stream.sample(short_start)
    await bench.wait_position(short_sample - 4 * SETTLE_SYMBOLS, 8 * short_sample + 100_000, "short blockage")
    for path in every:
        state = watch.state_word(path)
        if state & 0x37 != 0x30 | ACQ_TRACK:
            errors.append(f"path {path} shows PATH_STATE {state:#x} ahead of the short blockage, not tracking with "
                          "both locks")
    watch.cause = "after the short blockage"

    # long blockage, warm return
    async def write_entries(registers):
        watch.cause = "warm return"
        for path in every:
            fcw = round(stream.channel_fcw(stream.sample(long_gap.return_symbol, path), path))
            assert await registers.write(store_address(path, 0, 0), fcw & 0xFFFFFFFF) == 0
            assert await registers.write(store_address(path, 0, 1), round(stream.drift_fcw * 2**16) & 0xFFFFFFFF) == 0
            assert await registers.write(store_address(path, 0, 3), 1 | 1 << (1 + QPSK)) == 0
    errors += await pass_gap(dut, bench, registers, stream, long_gap, before_return=write_entries)
    watch.cause = "after the warm return"

    # restart and disable while tracking
    path = 0
    await wait_tracking(bench, watch, every, 4 * 4 * 4096, "COMMAND[0]")
    await restart_with_reads(watch, registers, path, "COMMAND[0]", COMMAND, 1, errors)
    await wait_tracking(bench, watch, every, 4 * 4 * 4096, "CTRL.enable cleared")
    bvalid = await restart_with_reads(watch, registers, path, "CTRL.enable cleared", CTRL, CTRL_RUN & ~1, errors)
    clears = {each: disable_clear(watch, each, bvalid, DISABLE_CLEAR_CYCLES) for each in every}
    watch.cause = "CTRL.enable set"
    assert await registers.write(CTRL, CTRL_RUN) == 0
    await bench.wait_cycles(4000)

    # SEARCH STARTS
    largest = {}
    for start in watch.starts:
        dut._log.info("path %d cycle %d: %s search after state %d (%s), locks %s and frame lock %d in the start "
                      "cycle, read 0 after %s cycles", start.path, start.cycle,
                      {ACQ_COLD: "cold", ACQ_WARM: "warm"}[start.state], start.previous, start.cause, start.locks,
                      start.frame_lock, start.clear)
        for index, name in enumerate(("timing", "carrier")):
            value = start.clear[index]
            if value is None or value > SEARCH_CLEAR_CYCLES:
                errors.append(f"path {start.path}: {name} lock read 0 after {value} cycles from the {start.cause} "
                              f"search start at cycle {start.cycle}, bound {SEARCH_CLEAR_CYCLES}")
            else:
                key = (start.cause, name)
                largest[key] = max(largest.get(key, 0), value)
    for cause in ("COMMAND[0]", "warm return"):
        for path in every:
            if not any(s.cause == cause and s.path == path for s in watch.starts):
                errors.append(f"path {path}: no search start seen after {cause}")
    if not any(s.cause == "warm return" and s.state == ACQ_WARM for s in watch.starts):
        errors.append("no warm search start seen after the 10 ms blockage")
    for key, value in sorted(largest.items()):
        dut._log.info("largest cycles to the %s lock reading 0 after a %s search start: %d", key[1], key[0], value)

    # BLOCKAGES
    seen = set()
    for blockage in watch.blockages:
        dut._log.info("path %d: blocked from cycle %d to %s, locks %s before, %d changes while blocked, "
                      "(state, timing, carrier) %s after", blockage.path, blockage.cycle, blockage.end,
                      blockage.locks, len(blockage.changed), blockage.after)
        if blockage.changed:
            errors.append(f"path {blockage.path}: locks {blockage.locks} changed while blocked from cycle "
                          f"{blockage.cycle}: {blockage.changed[:4]}")
        if blockage.locks == (1, 1):
            seen.add(blockage.path)
        if blockage.after is not None and blockage.after[0] == ACQ_TRACK and blockage.after[1:] != blockage.locks:
            errors.append(f"path {blockage.path}: the return resumed at cycle {blockage.end} with locks "
                          f"{blockage.after[1:]}, {blockage.locks} before the blockage")
    if len([b for b in watch.blockages if b.locks == (1, 1)]) < 2 * len(every) or seen != set(every):
        errors.append(f"expected two blockages in tracking with both locks on every path, saw "
                      f"{[(b.path, b.cycle, b.locks) for b in watch.blockages]}")

    # DISABLE
    for each, clear in clears.items():
        dut._log.info("path %d: [4], [5], [6] read 0 %s cycles after the first bvalid cycle of the disable", each,
                      clear)
        if None in clear:
            errors.append(f"path {each}: [4], [5], [6] read 0 after {clear} cycles from the disable's bvalid, bound "
                          f"{DISABLE_CLEAR_CYCLES}")
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


SPARSE_CYCLES = 100  # one sample every 100 cycles, 1 Msym/s


@cocotb.test()
async def lock_clear_single(dut):
    """Lock bits at each search start, through blockages and after a disable, single-path build."""
    await lock_clear(dut, 1, 11)


@cocotb.test()
async def lock_clear_single_sparse(dut):
    """The same with one sample every 100 cycles over the return, the restart and the disable."""
    await lock_clear(dut, 1, 12, SPARSE_CYCLES)


@cocotb.test()
async def lock_clear_diversity(dut):
    """The same on the diversity build, both paths blocked together."""
    await lock_clear(dut, 2, 11)


@cocotb.test()
async def lock_clear_diversity_sparse(dut):
    """The diversity build with sparse samples over the events."""
    await lock_clear(dut, 2, 12, SPARSE_CYCLES)
