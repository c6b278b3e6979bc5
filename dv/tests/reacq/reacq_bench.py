import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
ROOT_RESULTS = HERE.parents[2] / "build" / "reacq_results"
sys.path.insert(0, str(HERE.parent / "top"))
sys.path.insert(0, str(HERE.parent / "path"))

import pkg_layout  # noqa: E402
from bdm_bench import CLOCK_NS, PATH_COUNTERS, Bench, RegisterAccess, decoder_counter_errors, log_status  # noqa: E402
from model.bglmodel import channel as chm  # noqa: E402
from model.bglmodel import scoreboard as sb  # noqa: E402
from model.bglmodel import transaction as tx  # noqa: E402

BPSK, QPSK, PSK8 = tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_8PSK
MOD_NAMES = {BPSK: "BPSK", QPSK: "QPSK", PSK8: "8PSK"}
ROLLOFF_CODES = {0.05: 0, 0.10: 1, 0.20: 2, 0.35: 3}
BURST_OVERHEAD = tx.UW_LENGTH + tx.HEADER_SYMBOLS
FCW_PER_RS = 2.0**32 / 4
TARGET_SYMBOLS = 256
HOLD_SYMBOLS = 64  # a return's lock must hold this long past its search result
COLD_SEARCH_SYMBOLS = 2048
WINDOW_FCW = 0x0080_0000  # SEARCH_WINDOW reset value

# Es/N0 of each modulation in the reacquisition runs (interface specification), at or above the
# point where its uncoded symbol error rate is 1e-2
ESN0_DB = {BPSK: 6.0, QPSK: 8.5, PSK8: 14.0}

# REGISTERS
CTRL = 0x008
BLOCK_THRESHOLD = 0x010
SEARCH = 0x018
SEARCH_WINDOW = 0x01C
GAP = 0x044
STORE = 0x058
TICK_COUNT = 0x060
PHASE_GAP = 0x068
PATH_STATE = 0x100
PATH_FCW = 0x104
PATH_COUNTERS_BASE = 0x120
PATH_COLD_ACQS = 0x134
PATH_WARM_ACQS = 0x138
PATH_WARM_FAILS = 0x13C
PATH_STRIDE = 0x40
ACQ_COLD, ACQ_WARM, ACQ_TRACK = 1, 2, 4  # PATH_STATE[2:0]
SEARCH_COLD = 0x0200_0010  # reset value: threshold 2.0, 16 frames
STORE_RESET = 0x0000_071A  # U 10, alpha shift 1, beta shift 7
SEARCH_WARM = 0x0200_0001  # one 64-symbol frame, as in the reacquisition timeline


# PATH LAYOUT
# A case module runs its cases with the paths of its module-level LAYOUT. A diversity variant sets
# that LAYOUT before it runs the same body, and is registered in the module beside the case.
@dataclass
class Layout:
    paths: int = 1
    skew: int = 0  # symbols by which path 1's blockage follows path 0's
    blocked: tuple = (0, 1)


def add_variant(namespace, name, layout, suffix, text):
    """Register the case name of a case module's namespace again as name_suffix, run with layout."""
    body = namespace[name].func

    async def test(dut):
        namespace["LAYOUT"] = layout
        await body(dut)
    test.__name__ = test.__qualname__ = f"{name}_{suffix}"
    test.__module__ = namespace["__name__"]
    test.__doc__ = f"{name} on the diversity build, {text}."
    namespace[test.__name__] = cocotb.test()(test)


def store_address(path, entry, word):
    return 0x400 + 0x100 * path + 0x10 * entry + 4 * word


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


# TIME BASE
# One tick is one microsecond everywhere. In traffic a tick goes with every 4 x rate_msym-th
# sample, so the drift per symbol is the channel's own at the run's symbol rate even when the
# samples are driven back to back. Inside a gap the samples stop and the gap's ticks are driven
# one per cycle, so a 2 s blockage costs 2,000,000 cycles. GAP, STORE_ERROR, RETRY and TRIAL_DELAY keep
# their reset values.
SAMPLES_PER_SYMBOL = 4
TICK_CYCLES_IDLE = 400  # one tick per microsecond at 400 MHz, once the samples have run out


def samples_per_tick(rate_msym):
    return SAMPLES_PER_SYMBOL * rate_msym


def gap_ticks(seconds):
    return round(seconds * 1e6)


# CHANNEL DRIFT
# The nominal drift is a Doppler rate of 300 Hz/s at the carrier, converted per symbol rate. The
# stress drift of 12 FCW per tick moves the carrier by 2.9 warm window half-widths over a 2 s gap,
# so only a learned drift brings the warm search onto the line. A learned drift is good enough
# when its error times the 2 s gap stays within a quarter of the window half-width (1.05 FCW
# per tick).
NOMINAL_DRIFT_HZ_PER_S = 300.0
STRESS_DRIFT_FCW = 12.0
LONGEST_GAP_TICKS = 2_000_000
DRIFT_BOUND_FCW = WINDOW_FCW / 4 / LONGEST_GAP_TICKS


def nominal_drift_fcw(rate_msym):
    """FCW per tick of the nominal Doppler rate at four samples per symbol."""
    sample_rate = SAMPLES_PER_SYMBOL * rate_msym * 1e6
    return NOMINAL_DRIFT_HZ_PER_S * 1e-6 / sample_rate * 2.0**32


# GAP MODEL
# A blockage takes BLOCK_ATTENUATION_DB off the signal and leaves the noise at its level, as a
# roof antenna under a mast still delivers the receiver's own noise. The detector thresholds are
# then set from the Es/N0 (noise_block_threshold), because the reset values (enter 1/8, exit 1/2)
# never see a gap that leaves the noise at QPSK 8.5 dB or BPSK 6 dB.
BLOCK_ATTENUATION_DB = 30.0
DETECTOR_WINDOW = 64  # samples

# The bench cannot run the samples of a real gap, so after a gap of PHASE_GAP_TICKS or more it
# moves the channel's timing phase by a random fraction of a symbol at the pause, and the same
# limit is written to PHASE_GAP. At 9 ms every gap of the target set (10 ms and above) is past it,
# with a margin for the block's own count of the gap.
PHASE_GAP_TICKS = 9_000


def noise_block_threshold(esn0_db):
    """BLOCK_THRESHOLD for a gap that leaves only the noise: the entry ratio as many window standard
    deviations above the blocked level as below the unblocked one, the exit halfway to 1."""
    noise = chm.SAMPLES_PER_SYMBOL / 10 ** (esn0_db / 10)
    total = 1.0 + noise
    blocked = noise / total
    sigma_blocked = noise / np.sqrt(DETECTOR_WINDOW) / total
    sigma_open = np.sqrt(noise * (noise + 2.0)) / np.sqrt(DETECTOR_WINDOW) / total
    spread = (1.0 - blocked) / (sigma_blocked + sigma_open)
    enter = blocked + spread * sigma_blocked
    leave = (enter + 1.0) / 2
    return round(enter * 65536) | round(leave * 65536) << 16


@dataclass
class Gap:
    """One blockage: its length, where the signal returns and what the test does around it."""

    seconds: float
    ticks: int = 0  # target length in ticks
    burst: int = 0  # ticks driven one per cycle at the pause
    frequency_step: float = 0.0  # channel carrier move at the pause beyond the drift, Rs
    frame: int = 0  # frame index of the burst in which the signal returns
    block_symbol: int = 0  # first blocked symbol
    pause_symbol: int = 0  # samples stop here for the tick burst
    return_symbol: int = 0  # first symbol back
    stored_drift: int | None = None  # STORE_DRIFT read while blocked, FCW per tick * 2^16
    stored_fcw: int | None = None
    stored: dict = field(default_factory=dict)  # path -> the four entry words read while blocked
    channel_drift: float = 0.0  # FCW per tick
    prediction_error: dict = field(default_factory=dict)  # path -> warm FCW minus the channel's, Rs
    measured_ticks: int | None = None
    lock_symbols: dict = field(default_factory=dict)  # path -> symbols from return to both locks
    warm: int | None = None  # warm acquisitions counted over the return
    cold: int | None = None
    warm_fails: int | None = None
    counters: list = field(default_factory=list)
    skew: int = 0  # symbols by which path 1's blockage follows path 0's
    blocked_paths: tuple = (0, 1)  # paths of the build that lose the signal
    timing_steps: dict = field(default_factory=dict)  # path -> timing phase step drawn at the pause, symbols
    path_counters: dict = field(default_factory=dict)  # path -> (warm, cold, warm fails) over the return
    first_clean: bool | None = None  # first whole burst after the return decoded with no erasure
    stray_erasures: int = 0  # erased bytes in the later bursts before the next blockage
    expect_warm: bool = False  # the case needs one warm and no cold acquisition on every blocked path

    def block_symbols(self, path):
        """(first blocked, first back) symbols of one path."""
        shift = self.skew if path == 1 else 0
        return self.block_symbol + shift, self.return_symbol + shift

    def blocks(self, path, paths):
        return path < paths and path in self.blocked_paths

    def lead(self):
        return min(self.blocked_paths)


class ReacqBench(Bench):
    """Bench whose ticks follow the samples in traffic and come one per cycle in a gap, with a pause
    of the samples, sample spacing per stretch (one sample every SPARSE cycles at 1 Msym/s), both
    paths driven with the same samples in the diversity build, and a per-cycle lock watch on each
    path's status."""

    def __init__(self, dut, seed, paths=1, sparse_cycles=1, tick_samples=400):
        # The simulator drives the clock, at about a third less CPU per cycle than the Python clock.
        # Runs compared with both clocks gave the same locks and outputs.
        super().__init__(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES_IDLE,
                         clock_impl="gpi")
        self.paths = paths
        self.sparse_cycles = sparse_cycles
        self.tick_samples = tick_samples
        self.sparse = False
        self.ticks = 0
        self.hold_at = None
        self.resume = Event()
        self.watch = {}  # sample position -> tick count when it was presented
        self.status_layout = pkg_layout.package().layout("path_status_t")
        offsets = {name: shift for name, shift, _, _ in self.status_layout.offsets()}
        self.state_shift = offsets["state"]
        self.timing_shift = offsets["timing_lock"]
        self.carrier_shift = offsets["carrier_lock"]
        self.status_handles = [self.path(path).path_stat_status_o for path in range(paths)]
        self.done_handles = [self.path(path).search_acq_done for path in range(paths)]
        self.found_handles = [self.path(path).search_acq_found for path in range(paths)]
        self.rejected_locks = []  # (path, symbols from the return, reason) of locks that did not hold

    def path(self, index):
        # by name, as the model makes public only the path signals in dv/tests/top/bgl_bdm_public.vlt
        # and g_path is then not an array to cocotb
        return self.dut._id(f"g_path[{index}]", extended=False).u_demod_path

    async def _tick(self):
        """Ticks at TICK_CYCLES_IDLE once every sample has been driven; before that _drive ticks."""
        dut = self.dut
        while self.position < len(self.words) or not len(self.words):
            await Timer(self.tick_cycles * CLOCK_NS, unit="ns")
        await FallingEdge(dut.clk_i)
        while True:
            dut.time_tick_i.value = 1
            await Timer(CLOCK_NS, unit="ns")
            dut.time_tick_i.value = 0
            self.ticks += 1
            await Timer((self.tick_cycles - 1) * CLOCK_NS, unit="ns")

    async def tick_burst(self, count):
        """Hold time_tick_i high for count cycles, one tick each, while the samples are held."""
        if count <= 0:
            return
        await FallingEdge(self.dut.clk_i)
        self.dut.time_tick_i.value = 1
        await Timer(count * CLOCK_NS, unit="ns")
        self.dut.time_tick_i.value = 0
        self.ticks += count

    async def _drive(self):
        dut = self.dut
        clock_edge = RisingEdge(dut.clk_i)
        presented = False
        valid = (1 << self.paths) - 1
        while True:
            await clock_edge
            self.cycle += 1
            dut.time_tick_i.value = 0
            if presented:
                ready = int(dut.s_axis_sample_tready.value) & 1
                if ready or not int(dut.rst_ni.value):
                    self.position += 1
                    self.dropped += 0 if ready else 1
            presented = False
            if self.position >= len(self.words) or (self.hold_at is not None and self.position >= self.hold_at):
                dut.s_axis_sample_tvalid.value = 0
                if self.hold_at is not None and self.position >= self.hold_at:
                    self.resume.clear()
                    await self.resume.wait()
                    await clock_edge
                    self.cycle += 1
                continue
            idle = self.sparse_cycles - 1 if self.sparse else 0
            if idle > 0:
                dut.s_axis_sample_tvalid.value = 0
                await Timer((idle - 0.5) * CLOCK_NS, unit="ns")
                await clock_edge
                self.cycle += idle
            if self.position in self.watch:
                self.watch[self.position] = self.ticks
            # the tick of each stretch of tick_samples goes with its last sample
            if self.position % self.tick_samples == self.tick_samples - 1:
                dut.time_tick_i.value = 1
                self.ticks += 1
            dut.s_axis_sample_tvalid.value = valid
            dut.s_axis_sample_tdata.value = self.sample_word(self.position)
            presented = True

    def release(self):
        self.hold_at = None
        self.resume.set()

    async def wait_position(self, sample, limit_cycles, what):
        start = self.cycle
        while self.position < sample:
            if self.cycle - start > limit_cycles:
                raise AssertionError(f"watchdog: {what} (sample {sample}) not reached in {limit_cycles} cycles")
            await self.wait_cycles(8)

    def locks(self, path):
        status = self.status_layout.unpack(int(self.path(path).path_stat_status_o.value))
        return status["timing_lock"], status["carrier_lock"], status["blocked"]

    def status_fields(self, path):
        """(state, timing lock, carrier lock) of one path, by shifts, cheap enough for every cycle."""
        word = int(self.status_handles[path].value)
        return ((word >> self.state_shift) & 7, (word >> self.timing_shift) & 1,
                (word >> self.carrier_shift) & 1)

    async def lock_watch(self, return_position, limit_symbols):
        """Samples from the return to the first lock that holds on each path, counted once a lock has
        been seen low after the return; None when no lock starts within the limit. A lock holds when
        both locks stay high from its first cycle to the result of the search running then, that
        result finds a line, and both stay high HOLD_SYMBOLS after the later of the two with no new
        search started. A path whose locks never drop is counted at 0 and reported.
        return_position is one sample for every path or a dict of path -> sample for the paths to
        watch."""
        if not isinstance(return_position, dict):
            return_position = {path: return_position for path in range(self.paths)}
        watched = sorted(return_position)
        result = {}
        dropped = {path: False for path in watched}
        pending = {}  # path -> [lock sample, waiting for a search result, end of the hold or None]
        last_state = {path: None for path in watched}
        notes = []
        give_up = 4 * (limit_symbols + COLD_SEARCH_SYMBOLS + HOLD_SYMBOLS)
        while len(result) < len(watched):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            for path in watched:
                if path in result or self.position < return_position[path]:
                    continue
                elapsed = self.position - return_position[path]
                state, timing, carrier = self.status_fields(path)
                searching = state in (ACQ_COLD, ACQ_WARM)
                started = searching and state != last_state[path]
                last_state[path] = state
                done = int(self.done_handles[path].value)
                lock = pending.get(path)
                if lock is not None:
                    reason = None
                    if not (timing and carrier):
                        reason = "dropped"
                    elif done and not int(self.found_handles[path].value):
                        reason = "its search found no line"
                    elif started and not (done and lock[1]):
                        reason = "a search started"
                    elif lock[1] and done:
                        lock[1], lock[2] = False, self.position + 4 * HOLD_SYMBOLS
                    elif lock[2] is not None and self.position >= lock[2]:
                        result[path] = (lock[0] - return_position[path]) / 4
                        continue
                    if reason is not None:
                        self.rejected_locks.append((path, (lock[0] - return_position[path]) / 4, reason))
                        del pending[path]
                        dropped[path] = True
                    if elapsed > give_up:
                        result[path] = None
                    continue
                if not (timing and carrier):
                    dropped[path] = True
                elif dropped[path] and elapsed <= limit_symbols * 4:
                    pending[path] = [self.position, searching, None if searching else self.position + 4 * HOLD_SYMBOLS]
                    continue
                if elapsed > limit_symbols * 4:
                    if not dropped[path]:
                        notes.append(f"path {path}: the locks never dropped after the return")
                        result[path] = 0.0
                    else:
                        result[path] = None
        return result, notes


# STIMULUS
@dataclass
class Stream:
    schedule: tx.Schedule
    channel_args: dict
    gaps: list
    tick_samples: int  # samples per tick in traffic
    drift_fcw: float  # the channel's drift, FCW per tick, through traffic and gaps
    base_frequency: float  # Rs
    first_checked: int  # frames before it are lenient
    tail_index: int
    noise_blockage: bool = True  # False: the input is dead over a blockage
    paths: int = 1
    phase_gap_ticks: int | None = PHASE_GAP_TICKS  # None: the held phase always holds
    symbols: np.ndarray | None = None
    count: int = 0
    frequency_steps: list = field(default_factory=list)  # (symbol, Rs) carrier moves in traffic
    stretches: list = field(default_factory=list)  # (first symbol, symbols, Channel.add_blockage arguments)

    def __post_init__(self):
        self.symbols = tx.k_to_complex(self.schedule.symbols_k())
        self.count = self.timebase(0).sample_count(len(self.symbols))

    def burst(self, gap):
        """Ticks of the gap left for the pause once the traffic ticks of its blocked samples are
        counted."""
        first, back = (self.sample(symbol, gap.lead()) for symbol in gap.block_symbols(gap.lead()))
        return gap.ticks - (back // self.tick_samples - first // self.tick_samples)

    def timebase(self, path):
        """Channel of one path with its timing steps, no blockage."""
        args = dict(self.channel_args)
        args["seed"] = args["seed"] + 7919 * path  # each antenna has its own noise
        channel = chm.Channel(**args)
        for gap in self.gaps:
            if path in gap.timing_steps:
                channel.add_timing_step(self.pause_sample(gap), gap.timing_steps[path])
        return channel

    def pause_sample(self, gap):
        """Sample at which both paths pause for the ticks of the gap, on path 0's time base before the
        step of that gap."""
        channel = chm.Channel(**self.channel_args)
        for earlier in self.gaps:
            if earlier is gap:
                break
            if 0 in earlier.timing_steps:
                channel.add_timing_step(self.pause_sample(earlier), earlier.timing_steps[0])
        return int(channel.sample_of_symbol(gap.pause_symbol))

    def channel(self, path=0):
        """Channel of one path: drift, the tick bursts of the gaps, carrier steps and blockages."""
        channel = self.timebase(path)
        channel.drift = self.drift_fcw / FCW_PER_RS
        channel.ticks_per_sample = 1.0 / self.tick_samples
        for symbol, step in self.frequency_steps:
            channel.add_frequency_step(int(channel.sample_of_symbol(symbol)), step)
        for symbol, length, arguments in self.stretches:
            first, end = (int(channel.sample_of_symbol(k)) for k in (symbol, symbol + length))
            channel.add_blockage(first, end - first, **arguments)
        for gap in self.gaps:
            pause = self.pause_sample(gap)
            channel.add_tick_burst(pause, self.burst(gap))
            if gap.frequency_step:
                channel.add_frequency_step(pause, gap.frequency_step)
            if not gap.blocks(path, self.paths):
                continue
            first, back = (int(channel.sample_of_symbol(symbol)) for symbol in gap.block_symbols(path))
            if self.noise_blockage:
                channel.add_blockage(first, back - first, attenuation_db=BLOCK_ATTENUATION_DB)
            else:
                channel.add_blockage(first, back - first, zero_noise=True)
        return channel

    def channel_fcw(self, sample, path=0):
        """The channel's carrier at a sample, FCW."""
        return float(self.channel(path).frequency_at(sample)) * FCW_PER_RS

    def words(self, path=0):
        channel = self.channel(path)
        x = channel.run(self.symbols, self.count)
        re, im, _ = chm.quantize(x)
        return chm.pack_samples(re, im)

    def sample(self, symbol, path=0):
        return int(self.timebase(path).sample_of_symbol(symbol))


def burst_code(modulation, index, codewords=1):
    """D = 1 codes with p = 32 whose payload is at least 587 symbols, k told apart by index."""
    base = {BPSK: 100, QPSK: 200, PSK8: 255}[modulation]
    return tx.Code(base - 2 * (index % 8), 32, codewords, 1)


def update_ticks(store):
    """Ticks of one offset store update interval, 2^U, from a STORE value."""
    return 1 << (store & 0xF)


def following_symbols(rate_msym, modulation, store=STORE_RESET):
    """Traffic after the burst of each return, so that the store writes its entry again before the
    next gap: the UW and header that open trust, one update interval, and a margin of two of the
    longest bursts in case the first UWs after the return are missed. With less, the entry ages
    over two gaps, and the prediction's error bound grows with it."""
    longest = max(BURST_OVERHEAD + tx.payload_symbol_count(burst_code(modulation, index).payload_bytes, modulation)
                  for index in range(8))
    return BURST_OVERHEAD + update_ticks(store) * rate_msym + 2 * longest


def burst_position(schedule, frame_index):
    return next(i for i, (f, _) in enumerate(schedule.bursts) if f == frame_index)


def payload_start(schedule, frame_index):
    return schedule.burst_start[burst_position(schedule, frame_index)] + BURST_OVERHEAD


def build_stream(seed, modulation, rolloff, gaps, warm_up_symbols=3072, learn_symbols=1600,
                 after_symbols=1600, esn0_db=None, rate_msym=100, drift_fcw=None, frequency=0.05,
                 return_offset=(200, 264), pre_symbols=128, post_symbols=8, order_choices=None,
                 noise_blockage=True, paths=1, phase_gap_ticks=PHASE_GAP_TICKS, codewords=1,
                 after_modulation=None):
    """Warm-up bursts (BPSK and QPSK, for the cold search with M_acq = 4), bursts of the case's
    modulation to confirm and learn, then per gap a burst in which the signal returns mid-payload
    followed by after_symbols of bursts (a list gives one length per gap), and two tail frames.
    The drift is the nominal one of the symbol rate unless drift_fcw gives it, and codewords gives
    the codewords per burst of the case's bursts. With after_modulation the bursts that follow
    each gap's burst take that modulation instead."""
    rng = np.random.default_rng(seed)
    specs = []
    count = 0
    while count < warm_up_symbols:
        specs.append((tx.Code(40, 8, 1, 2), [int(m) for m in rng.choice((BPSK, QPSK), 2)]))
        count += sum(160 + tx.payload_symbol_count(40, m) for m in specs[-1][1])
    first_checked = len(specs)
    choices = order_choices or (modulation,)
    after_choices = choices if after_modulation is None else (after_modulation,)

    def add_bursts(symbols, choices):
        total = 0
        while total < symbols:
            chosen = int(rng.choice(choices))
            code = burst_code(chosen, len(specs), codewords)
            specs.append((code, [chosen]))
            total += 160 + tx.payload_symbol_count(code.payload_bytes, chosen)

    add_bursts(learn_symbols, choices)
    following = after_symbols if isinstance(after_symbols, (list, tuple)) else [after_symbols] * len(gaps)
    for gap, symbols in zip(gaps, following):
        gap.frame = len(specs)
        code = burst_code(modulation, len(specs), codewords)
        specs.append((code, [modulation]))
        add_bursts(symbols, after_choices)
    tail_index = len(specs)
    specs += [(tx.Code(40, 8, 1, 2), [QPSK, QPSK])] * 2
    schedule = tx.build_schedule(specs, rng)
    for gap in gaps:
        gap.ticks = gap_ticks(gap.seconds)
        gap.return_symbol = payload_start(schedule, gap.frame) + int(rng.integers(*return_offset))
        gap.block_symbol = gap.return_symbol - pre_symbols - post_symbols
        gap.pause_symbol = gap.return_symbol - post_symbols
    draw_timing_steps(gaps, np.random.default_rng([seed, 6]), paths, phase_gap_ticks)
    channel_args = dict(seed=seed, rolloff=rolloff, esn0_db=esn0_db if esn0_db is not None else ESN0_DB[modulation],
                        frequency=frequency, clock_ppm=50.0, phase=float(rng.uniform(0, 6.28)), timing=0.37,
                        level=400.0)
    drift = nominal_drift_fcw(rate_msym) if drift_fcw is None else drift_fcw
    return Stream(schedule, channel_args, gaps, samples_per_tick(rate_msym), drift, frequency, first_checked,
                  tail_index, noise_blockage, paths, phase_gap_ticks)


def draw_timing_steps(gaps, rng, paths, phase_gap_ticks=PHASE_GAP_TICKS):
    """A random timing phase at the return of each blocked path past the gap limit (None: the held
    phase always holds). A path that keeps the signal keeps its timing."""
    for gap in gaps:
        gap.timing_steps = {}
        if phase_gap_ticks is None or gap_ticks(gap.seconds) < phase_gap_ticks:
            continue
        for path in range(paths):
            if gap.blocks(path, paths):
                gap.timing_steps[path] = float(rng.uniform(0.0, 1.0))


def load_stream(bench, stream):
    """Sample words of every path into the bench."""
    words = stream.words(0)
    bench.load(words, words_other=stream.words(1) if stream.paths > 1 else None)
    bench.tick_samples = stream.tick_samples


# RUN
async def open_run(dut, seed, rolloff, paths=1, sparse_cycles=1, store=None, setup=None, stream=None):
    """Start the bench and program it for the stream: detector thresholds for a gap that leaves the
    noise, and the held-phase gap limit of the stream where the block has the register. STORE keeps
    its reset value unless store gives (U, alpha, beta)."""
    bench = ReacqBench(dut, seed, paths, sparse_cycles)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    assert await registers.write(CTRL, 1 | ROLLOFF_CODES[rolloff] << 8 | 2 << 12) == 0, "CTRL write refused"
    if store is not None:
        update_log2, alpha, beta = store
        assert await registers.write(STORE, update_log2 | alpha << 4 | beta << 8) == 0, "STORE write refused"
    if stream is not None and stream.noise_blockage:
        threshold = noise_block_threshold(stream.channel_args["esn0_db"])
        assert await registers.write(BLOCK_THRESHOLD, threshold) == 0, "BLOCK_THRESHOLD write refused"
        dut._log.info("BLOCK_THRESHOLD %#010x for a gap that leaves the noise at Es/N0 %.1f dB", threshold,
                      stream.channel_args["esn0_db"])
    bench.phase_gap_register = None
    if stream is not None and stream.phase_gap_ticks is not None:
        bench.phase_gap_register = await registers.write(PHASE_GAP, stream.phase_gap_ticks) == 0
        if not bench.phase_gap_register:
            dut._log.warning("PHASE_GAP (%#05x) answers SLVERR: the block holds no gap limit for the held phase",
                             PHASE_GAP)
    if setup is not None:
        await setup(registers)
    return bench, registers


async def read_entry(registers, path, entry=0):
    """The four words of an offset store entry, unsigned."""
    return [(await registers.read(store_address(path, entry, word)))[0] for word in range(4)]


def entry_text(words):
    fcw, drift, stamp, info = words
    return (f"FCW {signed32(fcw)} drift {signed32(drift) / 2**16:.4f} FCW per tick stamp {stamp} "
            f"info {info & 0xFFF:#05x} rate {info >> 12:#07x}")


async def warm_prediction(bench, registers, stream, gap, path, return_sample):
    """PATH_FCW once the path is in its warm search after the return: the prediction it loaded, less
    the channel's carrier at the return, in Rs. None when the return is not warm."""
    while True:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        if bench.position < return_sample:
            continue
        state = bench.status_layout.unpack(int(bench.path(path).path_stat_status_o.value))["state"]
        if state == ACQ_WARM:
            break
        if state in (ACQ_COLD, ACQ_TRACK) and bench.position > return_sample + 4 * COUNT_AFTER_SYMBOLS:
            return
    await RisingEdge(bench.dut.clk_i)
    fcw = signed32((await registers.read(PATH_FCW + PATH_STRIDE * path))[0])
    error = signed32(round(fcw - stream.channel_fcw(return_sample, path)))
    gap.prediction_error[path] = error / FCW_PER_RS


# An alternating warm search gives its result up to about 1,080 symbols after the return.
COUNT_AFTER_SYMBOLS = 1300


async def pass_gap(dut, bench, registers, stream, gap, carrier=0, limit_symbols=4 * TARGET_SYMBOLS,
                   sparse_window=True, before_return=None, count_after=COUNT_AFTER_SYMBOLS):
    """Drive up to the pause, check the blockage is seen on every blocked path, read the entry for
    the report, run the gap's ticks, then watch the locks of the blocked paths from their own
    returns. The channel's carrier has moved by its own drift over the gap, whatever the store
    holds."""
    errors = []
    paths = [path for path in range(bench.paths) if gap.blocks(path, bench.paths)]
    lead = paths[0]
    block_sample = stream.sample(gap.block_symbols(lead)[0], lead)
    pause_sample = stream.pause_sample(gap)
    return_samples = {path: stream.sample(gap.block_symbols(path)[1], path) for path in paths}
    return_sample = min(return_samples.values())
    bench.watch.setdefault(block_sample, None)
    bench.watch.setdefault(return_sample, None)
    bench.hold_at = pause_sample
    await bench.wait_position(pause_sample, 40 * (pause_sample - bench.position) * bench.sparse_cycles + 100_000,
                              "blockage pause")
    await bench.wait_cycles(64)
    for path in paths:
        state, _ = await registers.read(PATH_STATE + PATH_STRIDE * path)
        if not state >> 7 & 1:
            errors.append(f"{gap.seconds} s gap: path {path} PATH_STATE {state:#x} shows no blockage "
                          f"{pause_sample - stream.sample(gap.block_symbols(path)[0], path)} samples into it")
    for path in range(bench.paths):
        gap.stored[path] = await read_entry(registers, path, carrier)
    gap.stored_fcw = signed32(gap.stored[lead][0])
    gap.stored_drift = signed32(gap.stored[lead][1])
    gap.counters = {path: await acquisition_counters(registers, path) for path in range(bench.paths)}
    gap.burst = stream.burst(gap)
    gap.channel_drift = stream.drift_fcw

    tick_before, _ = await registers.read(TICK_COUNT)
    await bench.tick_burst(gap.burst)
    tick_after, _ = await registers.read(TICK_COUNT)
    if (tick_after - tick_before) & 0xFFFFFFFF != gap.burst:
        errors.append(f"TICK_COUNT moved by {(tick_after - tick_before) & 0xFFFFFFFF} over a burst of {gap.burst} "
                      "ticks")
    if before_return is not None:
        await before_return(registers)
    bench.sparse = sparse_window and bench.sparse_cycles > 1
    watcher = cocotb.start_soon(bench.lock_watch(return_samples, limit_symbols))
    predictions = [cocotb.start_soon(warm_prediction(bench, registers, stream, gap, path, return_samples[path]))
                   for path in paths]
    bench.release()
    # the position passes the return sample once it has been taken
    await bench.wait_position(return_sample + 1, 200 * (return_sample - pause_sample) + 10_000, "return")
    gap.measured_ticks = bench.watch[return_sample] - bench.watch[block_sample]
    result, notes = await watcher
    gap.lock_symbols = result
    errors += notes
    # stay sparse 16 symbols past the lock
    if bench.sparse:
        await bench.wait_position(bench.position + 64, 64 * (bench.sparse_cycles + 4), "sparse window end")
        bench.sparse = False
    last_return = max(return_samples.values())
    await bench.wait_position(last_return + 4 * count_after, 8 * count_after + 100_000, "acquisition count")
    for task in predictions:
        if not task.done():
            task.cancel()
    await count_acquisitions(registers, gap)
    errors += cold_return_errors(gap, paths)
    for path, symbols, reason in bench.rejected_locks:
        dut._log.info("%g s gap, path %d: lock %.2f symbols after the return did not hold (%s)", gap.seconds, path,
                      symbols, reason)
    bench.rejected_locks.clear()
    steps = ", ".join(f"path {path} {step:.3f}" for path, step in sorted(gap.timing_steps.items())) or "none"
    predicted = ", ".join(f"path {path} {error:+.2e}" for path, error in sorted(gap.prediction_error.items()))
    dut._log.info("%g s gap: %d ticks (target %d), stored FCW %d drift %.4f FCW per tick against the channel's "
                  "%.4f, prediction error (Rs) %s, timing steps (symbols) %s; both locks after %s symbols, warm "
                  "acquisitions %d, cold %d", gap.seconds, gap.measured_ticks, gap.ticks, gap.stored_fcw,
                  gap.stored_drift / 2**16, gap.channel_drift, predicted or "none", steps, gap.lock_symbols,
                  gap.warm, gap.cold)
    return errors


def cold_return_errors(gap, paths):
    """A return that the case needs warm must be one warm and no cold acquisition on every blocked
    path."""
    if not gap.expect_warm:
        return []
    errors = []
    for path in paths:
        warm, cold, fails = gap.path_counters[path]
        if warm != 1 or cold:
            errors.append(f"{gap.seconds} s gap, path {path}: {warm} warm and {cold} cold acquisitions and {fails} "
                          "failed warm searches over a return that must be warm")
    return errors


def drift_errors(gap, paths):
    """Every blocked path's stored drift within the bound of the channel's."""
    errors = []
    for path in paths:
        stored = signed32(gap.stored[path][1]) / 2**16
        if abs(stored - gap.channel_drift) > DRIFT_BOUND_FCW:
            errors.append(f"{gap.seconds} s gap, path {path}: stored drift {stored:.3f} FCW per tick against the "
                          f"channel's {gap.channel_drift:.3f}, bound {DRIFT_BOUND_FCW:.3f}")
    return errors


async def acquisition_counters(registers, path=0):
    base = PATH_STRIDE * path
    return [(await registers.read(address + base))[0] for address in (PATH_WARM_ACQS, PATH_COLD_ACQS,
                                                                      PATH_WARM_FAILS)]


async def count_acquisitions(registers, gap):
    """Warm and cold acquisitions and failed warm searches since the blockage, per path; warm, cold
    and warm_fails hold those of the first blocked path."""
    for path, before in gap.counters.items():
        now = await acquisition_counters(registers, path)
        gap.path_counters[path] = tuple((a - b) & 0xFFFFFFFF for a, b in zip(now, before))
    lead = min(p for p in gap.path_counters if p in gap.blocked_paths)
    gap.warm, gap.cold, gap.warm_fails = gap.path_counters[lead]


async def finish(dut, bench, registers, stream, checks):
    """Drain the output and compare the frames; returns (delivered {frame: codewords}, errors)."""
    await bench.drain(3000, 4 * len(bench.words) + 40_000)
    codewords = bench.codewords()
    scoreboard = sb.Scoreboard(stream.schedule, checks)
    scoreboard.compare(codewords, stream.tail_index - 1)
    errors = list(scoreboard.errors)
    errors += await decoder_counter_errors(registers, codewords)
    errors += bench.reset_errors
    await log_status(dut, registers)
    return dict(scoreboard.matched), errors


def first_burst_errors(stream, delivered, gap, next_frame, first=None, stray_allowed=False):
    """Every frame whose burst starts after the return (or from frame first on), up to the next
    blockage, must be delivered and decoded with no erasure (D = 1, so the blocked burst is the only
    one with erased bytes). With stray_allowed, erased bytes in the frames after the first one (a
    blockage detected where the signal was not blocked) are only counted, in gap.stray_erasures."""
    errors = []
    schedule = stream.schedule
    first = gap.frame + 1 if first is None else first
    gap.stray_erasures = 0
    for index in range(first, next_frame):
        frame = schedule.frames[index]
        if index not in delivered:
            errors.append(f"{gap.seconds} s gap: frame {index} after the return was not delivered")
            if index == first:
                gap.first_clean = False
            continue
        clean = True
        for c, (cw, data) in enumerate(zip(delivered[index], frame.data)):
            if cw.failed or cw.data != data or (cw.erasures and (index == first or not stray_allowed)):
                clean = False
                errors.append(f"{gap.seconds} s gap: frame {index} codeword {c} after the return: {cw.describe()}, "
                              f"data {'right' if cw.data == data else 'wrong'}; expected no erasure")
            elif cw.erasures:
                gap.stray_erasures += cw.erasures
        if index == first:
            gap.first_clean = clean
    return errors


def stream_checks(stream):
    """Frames before the first checked one, the blocked bursts and the tail are lenient."""
    checks = {}
    for index in range(len(stream.schedule.frames)):
        if index < stream.first_checked or index >= stream.tail_index or any(g.frame == index for g in stream.gaps):
            checks[index] = sb.FrameCheck(strict=False)
    return checks
