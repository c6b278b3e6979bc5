"""bgl_freq_search on one recorded warm return at two input levels either side of a normalizer step."""

from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from acq_bench import pack_cplx, start
from cocotb_search import BIN_ERROR, RESET_WINDOW, bin_fcw, search_cfg

INPUTS = ("cfg_i", "sample_valid_i", "sample_i", "acq_search_start_i", "acq_search_warm_i",
          "acq_search_m_log2_i", "acq_search_alternate_i")

# Matched-filter output of path 0 after the 0.1 s gap of the reacquisition run qpsk_r020_1m_s1 on
# the diversity build, from the first sample after the warm search's start, with the derotator at
# the prediction. The first 256 samples are the gain block, which sums |re| + |im| to 2,099,777.
RECORDED = Path(__file__).resolve().parents[1] / "cases" / "warm_return_qpsk_r020.csv"
FIRST_FRAME = 276  # the first marked frame of that search, in samples from the gain block's start
LEVEL_STEP = 1 << 21  # block sum at which the exponent steps from 12 to 13

# One sample every few cycles, so that the M-th power of a sample reaches the FFT before the next
# one is fed and the frame grid can be read in input samples.
SPACING = 32
THRESHOLD = 0x0200  # 2.0, as in the reacquisition runs
LEVELS = (1.0, 0.99)  # just above the step, as recorded, and just below it


def recorded():
    data = np.loadtxt(RECORDED, delimiter=",", skiprows=1, dtype=np.int64)
    return data[:, 0] + 1j * data[:, 1]


class Feeder:
    def __init__(self, dut):
        self.dut = dut
        self.samples = np.zeros(1, complex)
        self.position = 0

    async def feed(self):
        dut = self.dut
        while True:
            value = self.samples[self.position] if self.position < len(self.samples) else 0j
            dut.sample_i.value = pack_cplx(value.real, value.imag)
            dut.sample_valid_i.value = 1
            await RisingEdge(dut.clk_i)
            self.position += 1
            dut.sample_valid_i.value = 0
            for _ in range(SPACING - 1):
                await RisingEdge(dut.clk_i)

    async def wait_sample(self):
        position = self.position
        while self.position == position:
            await RisingEdge(self.dut.clk_i)


async def warm_search(dut, feeder, samples):
    """One warm search with M = 4 whose gain block is samples[0:256] and whose first frame is
    samples[FIRST_FRAME:]; returns (found, offset, block sum, first marked sample)."""
    # Zeros are fed until the FFT's frame grid puts FIRST_FRAME on a frame start. The start comes
    # between two input samples, so that the gain block holds exactly the first 256.
    feeder.samples = np.zeros(0, complex)
    while True:
        await feeder.wait_sample()
        for _ in range(SPACING // 2):
            await RisingEdge(dut.clk_i)
        if (int(dut.u_fft.in_index_q.value) + FIRST_FRAME) % 256 == 0:
            break
    feeder.samples = samples
    feeder.position = 0
    dut.acq_search_m_log2_i.value = 2
    dut.acq_search_warm_i.value = 1
    dut.acq_search_alternate_i.value = 0
    dut.acq_search_start_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.acq_search_start_i.value = 0

    first_marked = None
    block = None
    for _ in range(8 * 256 * SPACING):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if block is None and int(dut.power_gain_ready.value):
            block = int(dut.u_power.level_block_q.value)
        if first_marked is None and int(dut.u_control.marked_in_q.value) == 1:
            first_marked = feeder.position - 1
        if int(dut.search_acq_done_o.value):
            return (int(dut.search_acq_found_o.value), dut.search_acq_offset_o.value.to_signed(),
                    block, first_marked)
    raise AssertionError("no result within eight frames of samples")


@cocotb.test()
async def search_level_step(dut):
    """The recorded return, whose two warm frames carry a weak QPSK line, gives the same line at
    block sums 0.13 % above and 0.9 % below 2^21, where the normalizer's shift steps by one."""
    await start(dut, 400_000, INPUTS)
    dut.cfg_i.value = search_cfg(1, THRESHOLD, RESET_WINDOW)
    feeder = Feeder(dut)
    cocotb.start_soon(feeder.feed())
    # let a gain block complete, since the first one after reset sets no gain
    for _ in range(300):
        await feeder.wait_sample()

    base = recorded()
    failures = []
    for level in LEVELS:
        samples = np.round(base.real * level) + 1j * np.round(base.imag * level)
        found, offset, block, first_marked = await warm_search(dut, feeder, samples)
        error = offset / bin_fcw(2)
        dut._log.info(f"level {level}: block sum {block}, first marked sample {first_marked}, found {found}, "
                      f"offset {error:+.3f} bin")
        expected_block = int(np.sum(np.abs(samples.real[:256]) + np.abs(samples.imag[:256])))
        assert block == expected_block, f"gain block read {block}, expected {expected_block}"
        assert (block >= LEVEL_STEP) == (level == LEVELS[0]), f"block sum {block} on the wrong side of the step"
        assert abs(first_marked - FIRST_FRAME) <= 1, f"first marked sample {first_marked}, expected {FIRST_FRAME}"
        if not found or abs(error) > BIN_ERROR:
            failures.append((level, block, found, round(error, 3)))
    assert not failures, f"missed or inaccurate lines (level, block sum, found, bin error): {failures}"
