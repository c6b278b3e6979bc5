"""bgl_freq_search on synthetic matched-filter output against the true offset."""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from acq_bench import SAMPLES_PER_SYMBOL, mf_output, pack_cplx, start

INPUTS = ("cfg_i", "sample_valid_i", "sample_i", "acq_search_start_i", "acq_search_warm_i",
          "acq_search_m_log2_i", "acq_search_alternate_i")

FRAMES = 16
THRESHOLD = 0x0200  # peak over mean 2.0, Q8.8
LEVEL = 3000.0      # RMS of the matched-filter output
EDGE_OFFSETS = [-0.125, -0.081, -0.029, 0.0, 0.047, 0.103, 0.125]  # of Rs
# the three-point estimate must land within three quarters of a bin
BIN_ERROR = 0.75
# a search of 16 frames at one sample per cycle finishes within this many cycles
SEARCH_CYCLES = 96 + 256 + FRAMES * 256 + 255 + 400


def search_cfg(frames=FRAMES, threshold=THRESHOLD, warm_window=0):
    """search_cfg_t: m_acq_log2[55:54], search_frames[53:48], peak_threshold[47:32], warm_window[31:0]."""
    return (2 << 54) | (frames << 48) | (threshold << 32) | (warm_window & 0xFFFFFFFF)


def fcw_of(offset_rs):
    """Offset in FCW units, cycles per sample times 2**32."""
    return offset_rs / SAMPLES_PER_SYMBOL * 2.0 ** 32


def bin_fcw(m_log2):
    return 2.0 ** 24 / (1 << m_log2)


class Search:
    """Feeds samples every cycle (or at a density) and runs searches."""

    def __init__(self, dut, rng, density=1.0):
        self.dut = dut
        self.rng = rng
        self.density = density
        self.samples = np.zeros(1, complex)
        self.position = 0
        self.cycle = 0
        self.done = []
        self.saturations = [0, 0, 0, 0]  # cycles with each saturate_o bit set
        self.m_log2 = None  # M of the last line

    async def feed(self):
        dut = self.dut
        while True:
            if self.density >= 1.0 or self.rng.random() < self.density:
                value = self.samples[self.position % len(self.samples)]
                self.position += 1
                dut.sample_i.value = pack_cplx(value.real, value.imag)
                dut.sample_valid_i.value = 1
            else:
                dut.sample_valid_i.value = 0
            await RisingEdge(dut.clk_i)
            self.cycle += 1

    async def watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            flags = int(dut.saturate_o.value)
            for bit in range(4):
                self.saturations[bit] += (flags >> bit) & 1
            if int(dut.search_acq_done_o.value):
                self.done.append((self.cycle, int(dut.search_acq_found_o.value),
                                  dut.search_acq_offset_o.value.to_signed(),
                                  int(dut.search_acq_m_log2_o.value)))

    async def run(self, samples, m_log2, warm=False, timeout=None, alternate=False):
        """Load new samples, pulse start, wait for done; returns (found, offset, cycles).

        The M of the line is left in self.m_log2.
        """
        dut = self.dut
        self.samples = samples
        self.position = 0
        count = len(self.done)
        dut.acq_search_m_log2_i.value = m_log2
        dut.acq_search_warm_i.value = int(warm)
        dut.acq_search_alternate_i.value = int(alternate)
        dut.acq_search_start_i.value = 1
        await RisingEdge(dut.clk_i)
        started = self.cycle
        dut.acq_search_start_i.value = 0
        limit = timeout or int(SEARCH_CYCLES / self.density) + 1000
        while len(self.done) == count:
            await RisingEdge(dut.clk_i)
            assert self.cycle - started < limit, f"no result within {limit} cycles"
        cycle, found, offset, self.m_log2 = self.done[-1]
        assert len(self.done) == count + 1, "more than one result for one start"
        if not (alternate and warm):
            assert self.m_log2 == (m_log2 or 2), f"M of the line {1 << self.m_log2} for a search with M = {1 << m_log2}"
        return found, offset, cycle - started


async def setup(dut, seed, frames=FRAMES, threshold=THRESHOLD, warm_window=0, density=1.0,
                watchdog=400_000):
    await start(dut, watchdog, INPUTS)
    dut.cfg_i.value = search_cfg(frames, threshold, warm_window)
    rng = np.random.default_rng(seed)
    search = Search(dut, rng, density)
    cocotb.start_soon(search.feed())
    cocotb.start_soon(search.watch())
    return search, rng


def signal(rng, bits, esn0_db, offset_rs, symbols=1600, level=LEVEL):
    re, im = mf_output(rng, symbols, bits, esn0_db, offset_rs, level)
    # drop the start-up of the synthetic filters
    return (re + 1j * im)[256:]


def bin_error(offset, offset_rs, m_log2):
    return (offset - fcw_of(offset_rs)) / bin_fcw(m_log2)


async def sweep(dut, seed, bits, esn0_db, m_log2, offsets, alias_ok=False):
    """Cold searches at each offset; alias_ok accepts the line Rs away (M = 8)."""
    search, rng = await setup(dut, seed)
    failures = []
    for offset_rs in offsets:
        found, offset, cycles = await search.run(signal(rng, bits, esn0_db, offset_rs), m_log2)
        error = bin_error(offset, offset_rs, m_log2)
        if alias_ok:
            # the lines at M df + k Rs are 64 bins apart in the M domain, so with
            # M = 8 an estimate a multiple of Rs/8 off is the ambiguity that the
            # controller resolves, not an error of the search
            error -= 64 * round(error / 64)
        dut._log.info(f"offset {offset_rs:+.3f} Rs: found {found}, error {error:+.3f} bin, {cycles} cycles")
        if not found or abs(error) > BIN_ERROR:
            failures.append((offset_rs, found, round(error, 3)))
    assert not failures, f"missed or inaccurate searches (offset, found, bin error): {failures}"


@cocotb.test()
async def search_bpsk(dut):
    """BPSK at Es/N0 6 dB, M = 4, offsets across +-Rs/8."""
    await sweep(dut, 21, 1, 6.0, 2, EDGE_OFFSETS)


@cocotb.test()
async def search_qpsk(dut):
    """QPSK at Es/N0 6 dB, M = 4, offsets across +-Rs/8."""
    await sweep(dut, 22, 2, 6.0, 2, EDGE_OFFSETS)


@cocotb.test()
async def search_bpsk_m2(dut):
    """BPSK at Es/N0 6 dB, M = 2."""
    await sweep(dut, 23, 1, 6.0, 1, [-0.125, -0.05, 0.02, 0.125])


@cocotb.test()
async def search_8psk_6db(dut):
    """8PSK at Es/N0 6 dB, M = 8: expected to miss, the eighth-power line is too weak there."""
    await sweep(dut, 24, 3, 6.0, 3, [-0.125, -0.04, 0.06, 0.125], alias_ok=True)


@cocotb.test()
async def search_8psk_15db(dut):
    """8PSK at Es/N0 15 dB, M = 8, either line of the M = 8 ambiguity accepted."""
    await sweep(dut, 25, 3, 15.0, 3, [-0.125, -0.04, 0.06, 0.125], alias_ok=True)


@cocotb.test()
async def search_sparse(dut):
    """QPSK at a third of the full sample rate."""
    search, rng = await setup(dut, 26, density=0.35, watchdog=600_000)
    for offset_rs in [-0.06, 0.09]:
        found, offset, cycles = await search.run(signal(rng, 2, 6.0, offset_rs), 2)
        error = bin_error(offset, offset_rs, 2)
        dut._log.info(f"offset {offset_rs:+.3f} Rs: found {found}, error {error:+.3f} bin, {cycles} cycles")
        assert found and abs(error) <= BIN_ERROR


@cocotb.test()
async def search_noise(dut):
    """Noise alone finds nothing."""
    search, rng = await setup(dut, 27)
    for m_log2 in (1, 2, 3):
        noise = np.round(rng.standard_normal(6000) * LEVEL / np.sqrt(2)) + \
            1j * np.round(rng.standard_normal(6000) * LEVEL / np.sqrt(2))
        found, offset, _ = await search.run(noise, m_log2)
        assert not found, f"M = {1 << m_log2}: noise reported as a line at {offset}"


@cocotb.test()
async def search_warm(dut):
    """Warm search: inside the window it finds the line, outside it reports failure."""
    window_rs = 0.01
    search, rng = await setup(dut, 28, warm_window=int(fcw_of(window_rs)))
    found, offset, _ = await search.run(signal(rng, 2, 6.0, 0.006), 2, warm=True)
    error = bin_error(offset, 0.006, 2)
    assert found and abs(error) <= BIN_ERROR, f"inside the window: found {found}, error {error:+.3f} bin"
    for offset_rs in (0.05, -0.1):
        found, offset, _ = await search.run(signal(rng, 2, 6.0, offset_rs), 2, warm=True)
        assert not found, f"offset {offset_rs} Rs outside a {window_rs} Rs window reported at {offset}"
    # the same line is found cold
    found, offset, _ = await search.run(signal(rng, 2, 6.0, 0.05), 2)
    assert found and abs(bin_error(offset, 0.05, 2)) <= BIN_ERROR


@cocotb.test()
async def search_restart(dut):
    """A start in mid-search abandons the first search and gives one result."""
    search, rng = await setup(dut, 29)
    dut.acq_search_m_log2_i.value = 2
    search.samples = signal(rng, 1, 6.0, 0.11)
    dut.acq_search_start_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.acq_search_start_i.value = 0
    for _ in range(1700):
        await RisingEdge(dut.clk_i)
    found, offset, cycles = await search.run(signal(rng, 1, 6.0, -0.07), 2)
    error = bin_error(offset, -0.07, 2)
    assert found and abs(error) <= BIN_ERROR, f"after restart: found {found}, error {error:+.3f} bin"
    assert len(search.done) == 1, "the abandoned search reported a result"
    dut._log.info(f"search of {FRAMES} frames: {cycles} cycles from start to done")


@cocotb.test()
async def search_in_range(dut):
    """Normal signals at the level of the AGC target saturate nothing, for every M and from reset on."""
    search, rng = await setup(dut, 30)
    cases = [(1, 6.0, 1), (2, 6.0, 2), (2, 15.0, 2), (3, 15.0, 3), (3, 25.0, 3)]
    for level in (5800.0, 8192.0, 11600.0):
        for bits, esn0_db, m_log2 in cases:
            offset_rs = float(rng.uniform(-0.12, 0.12))
            found, offset, _ = await search.run(signal(rng, bits, esn0_db, offset_rs, level=level), m_log2)
            error = bin_error(offset, offset_rs, m_log2)
            error -= 64 * round(error / 64)
            dut._log.info(f"level {level:.0f}, {1 << bits}PSK at {esn0_db} dB, M = {1 << m_log2}: found {found}, "
                          f"error {error:+.3f} bin, saturations per bit {search.saturations}")
            assert found and abs(error) <= BIN_ERROR, f"missed: found {found}, error {error:+.3f} bin"
    assert search.saturations == [0, 0, 0, 0], f"saturations per flag bit {search.saturations}"


@cocotb.test()
async def search_after_gap(dut):
    """A search started as the signal comes back from a quiet gap takes its gain from the signal."""
    search, rng = await setup(dut, 31)
    found, offset, _ = await search.run(signal(rng, 2, 6.0, -0.03), 2)
    assert found and abs(bin_error(offset, -0.03, 2)) <= BIN_ERROR
    quiet = np.round(rng.standard_normal(3000) * 20) + 1j * np.round(rng.standard_normal(3000) * 20)
    search.samples = quiet
    search.position = 0
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
    for offset_rs in (0.07, -0.11):
        found, offset, cycles = await search.run(signal(rng, 2, 6.0, offset_rs), 2, warm=False)
        error = bin_error(offset, offset_rs, 2)
        dut._log.info(f"after the gap, offset {offset_rs:+.3f} Rs: found {found}, error {error:+.3f} bin, "
                      f"{cycles} cycles, saturations per bit {search.saturations}")
        assert found and abs(error) <= BIN_ERROR, f"found {found}, error {error:+.3f} bin"
        search.samples = quiet
        search.position = 0
        for _ in range(2000):
            await RisingEdge(dut.clk_i)
    assert search.saturations == [0, 0, 0, 0], f"saturations per flag bit {search.saturations}"


# ALTERNATING WARM SEARCH
RESET_WINDOW = 0x00800000  # SEARCH_WINDOW reset value, Rs/128
# A warm search with M = 4 takes at least two frames. As the first search after reset it waits for
# a second gain block.
WARM_M4_CYCLES = 2 * 256 + 16 + 255 + 2 * 256 + 284 + 181 + 100


def alternate_cycles(frames, density=1.0):
    """Start to done of an alternating search: the first gain block after reset, the gain block, alignment,
    M = 4 and M = 8 frames and the drain."""
    total = max(frames, 4) + max(frames, 8)
    return int((3 * 256 + total * 256 + 255) / density) + 600


async def alternate_case(dut, search, bits, esn0_db, offset_rs, frames, want_m_log2):
    """One alternating warm search around a prediction of zero; want_m_log2 None expects no line."""
    density = search.density
    found, offset, cycles = await search.run(signal(search.rng, bits, esn0_db, offset_rs, symbols=(2 * frames + 16) * 64 + 800),
                                             2, warm=True, alternate=True,
                                             timeout=alternate_cycles(frames, density))
    m_log2 = search.m_log2
    if want_m_log2 is None:
        dut._log.info(f"{1 << bits}PSK at {esn0_db} dB, line {offset_rs:+.4f} Rs outside the window: found {found}, "
                      f"M = {1 << m_log2}, {cycles} cycles")
        return [] if not found else [(bits, offset_rs, "found", offset, 1 << m_log2)]
    error = bin_error(offset, offset_rs, m_log2)
    dut._log.info(f"{1 << bits}PSK at {esn0_db} dB, line {offset_rs:+.4f} Rs: found {found}, M = {1 << m_log2}, "
                  f"error {error:+.3f} bin, {cycles} cycles")
    if not found or m_log2 != want_m_log2 or abs(error) > BIN_ERROR:
        return [(bits, offset_rs, found, 1 << m_log2, round(error, 3))]
    return []


@cocotb.test()
async def search_alternate_8psk(dut):
    """Alternating warm search, one frame configured: 8PSK at 14 dB is found with M = 8."""
    search, _ = await setup(dut, 40, frames=1, warm_window=RESET_WINDOW, watchdog=200_000)
    failures = []
    for offset_rs in (-0.004, 0.001, 0.0065):
        failures += await alternate_case(dut, search, 3, 14.0, offset_rs, 1, 3)
    assert not failures, f"(bits, offset, found, M, bin error): {failures}"


@cocotb.test()
async def search_alternate_qpsk(dut):
    """Alternating warm search, one frame configured: QPSK at 8.5 dB and BPSK at 6 dB are found with M = 4."""
    search, _ = await setup(dut, 41, frames=1, warm_window=RESET_WINDOW, watchdog=200_000)
    failures = []
    for offset_rs in (-0.0055, 0.002):
        failures += await alternate_case(dut, search, 2, 8.5, offset_rs, 1, 2)
    failures += await alternate_case(dut, search, 1, 6.0, 0.0035, 1, 2)
    assert not failures, f"(bits, offset, found, M, bin error): {failures}"


@cocotb.test()
async def search_alternate_outside(dut):
    """Alternating warm search with the line outside the window finds nothing, for 8PSK and QPSK."""
    search, _ = await setup(dut, 42, warm_window=RESET_WINDOW, watchdog=400_000)
    failures = []
    failures += await alternate_case(dut, search, 3, 14.0, -0.06, FRAMES, None)
    failures += await alternate_case(dut, search, 2, 8.5, 0.05, FRAMES, None)
    assert not failures, f"lines reported from outside the window: {failures}"


@cocotb.test()
async def search_alternate_wide(dut):
    """A window of Rs/8 is clamped to 41 bins with M = 8 and 20 with M = 4; lines near those edges are found."""
    search, _ = await setup(dut, 43, frames=1, warm_window=int(fcw_of(0.125)), watchdog=200_000)
    failures = []
    failures += await alternate_case(dut, search, 3, 20.0, 0.075, 1, 3)
    failures += await alternate_case(dut, search, 2, 8.5, -0.07, 1, 2)
    assert not failures, f"(bits, offset, found, M, bin error): {failures}"


@cocotb.test()
async def search_alternate_wide_qpsk(dut):
    """The QPSK line near the M = 4 clamp edge of a window of Rs/8 is found, on a draw of its own."""
    search, _ = await setup(dut, 46, frames=1, warm_window=int(fcw_of(0.125)), watchdog=200_000)
    failures = await alternate_case(dut, search, 2, 8.5, -0.07, 1, 2)
    assert not failures, f"(bits, offset, found, M, bin error): {failures}"


@cocotb.test()
async def search_alternate_sparse(dut):
    """Alternating warm search at 40 % of the full sample rate, so the M of a frame is held through input gaps."""
    search, _ = await setup(dut, 44, frames=1, warm_window=RESET_WINDOW, density=0.4, watchdog=300_000)
    failures = []
    failures += await alternate_case(dut, search, 3, 14.0, 0.003, 1, 3)
    failures += await alternate_case(dut, search, 2, 8.5, -0.003, 1, 2)
    assert not failures, f"(bits, offset, found, M, bin error): {failures}"


@cocotb.test()
async def search_not_alternating(dut):
    """Without alternation the search runs as before: a warm search with M = 4 or M = 8 and a cold search
    that has the alternate input set report the M they were started with."""
    search, rng = await setup(dut, 45, frames=1, warm_window=RESET_WINDOW)
    found, offset, cycles = await search.run(signal(rng, 2, 8.5, 0.004), 2, warm=True)
    error = bin_error(offset, 0.004, 2)
    dut._log.info(f"warm M = 4: found {found}, M = {1 << search.m_log2}, error {error:+.3f} bin, {cycles} cycles")
    assert found and abs(error) <= BIN_ERROR
    assert cycles < WARM_M4_CYCLES, f"a warm search with M = 4 configured for one frame took {cycles} cycles"
    found, offset, cycles = await search.run(signal(rng, 3, 14.0, -0.003), 3, warm=True)
    error = bin_error(offset, -0.003, 3)
    dut._log.info(f"warm M = 8: found {found}, M = {1 << search.m_log2}, error {error:+.3f} bin, {cycles} cycles")
    assert found and abs(error) <= BIN_ERROR
    assert cycles < 96 + 256 + 10 * 256 + 255 + 400, f"an eight-frame warm search took {cycles} cycles"
    # alternate without warm is a cold search
    dut.cfg_i.value = search_cfg(FRAMES, THRESHOLD, RESET_WINDOW)
    found, offset, cycles = await search.run(signal(rng, 2, 6.0, 0.09), 2, alternate=True)
    error = bin_error(offset, 0.09, 2)
    dut._log.info(f"cold with alternate set: found {found}, M = {1 << search.m_log2}, error {error:+.3f} bin, "
                  f"{cycles} cycles")
    assert found and abs(error) <= BIN_ERROR and search.m_log2 == 2
    assert cycles < SEARCH_CYCLES, f"a cold search took {cycles} cycles"


@cocotb.test()
async def search_warm_second_frame(dut):
    """A warm search with M = 4 configured for one frame accumulates a second one: its first marked
    frame carries noise alone, its second the QPSK line 1.02 bins from the prediction, and the line
    is found. A one-frame search tested the noise frame alone and reported no line or a noise bin."""
    search, rng = await setup(dut, 46, frames=1, warm_window=RESET_WINDOW)
    offset_rs = 0.004
    line = signal(rng, 2, 8.5, offset_rs)
    noise = LEVEL / np.sqrt(2) * (rng.standard_normal(4096) + 1j * rng.standard_normal(4096))
    result = cocotb.start_soon(search.run(noise, 2, warm=True))

    # switch to the line once the first marked frame has entered the FFT
    while int(dut.u_control.marked_in_q.value) != 1:
        await RisingEdge(dut.clk_i)
    switch = search.position + 256
    while search.position < switch:
        await RisingEdge(dut.clk_i)
    search.samples = line
    search.position = 0

    found, offset, cycles = await result
    error = bin_error(offset, offset_rs, 2)
    dut._log.info(f"noise frame, then the line: found {found}, error {error:+.3f} bin, {cycles} cycles")
    assert found and abs(error) <= BIN_ERROR, f"found {found}, error {error:+.3f} bin"
    assert cycles < WARM_M4_CYCLES, f"a two-frame warm search took {cycles} cycles"
