"""cocotb test of bgl_golay_dec against a brute-force nearest-codeword decoder."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import framing_model as fm

CODEWORDS = np.array([fm.golay_encode(info) for info in range(4096)], dtype=np.uint32)


def popcount(values):
    values = values.astype(np.uint32)
    count = np.zeros_like(values)
    for bit in range(24):
        count += (values >> bit) & 1
    return count


def nearest(word):
    distance = popcount(CODEWORDS ^ np.uint32(word))
    best = int(np.argmin(distance))
    if distance[best] <= 3:
        return best, True, int(distance[best])
    return None, False, 0


@cocotb.test(timeout_time=100, timeout_unit="us")
async def golay_words(dut):
    """Up to three errors corrected, four detected, random words as the nearest codeword."""
    rng = random.Random(21)
    words = []
    for errors in [0, 1, 2, 3, 4] * 80:
        info = rng.randrange(4096)
        word = fm.golay_encode(info)
        for bit in rng.sample(range(24), errors):
            word ^= 1 << bit
        words.append(word)
    words += [rng.randrange(1 << 24) for _ in range(400)]
    expected = [nearest(word) for word in words]

    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    dut.rst_ni.value = 0
    dut.word_valid_i.value = 0
    dut.word_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)

    results = []

    async def collect():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.decoded_valid_o.value:
                results.append((int(dut.decoded_info_o.value), bool(dut.decoded_ok_o.value),
                                int(dut.decoded_errors_o.value)))

    cocotb.start_soon(collect())
    # back to back, then with gaps
    for index, word in enumerate(words):
        await RisingEdge(dut.clk_i)
        dut.word_valid_i.value = 1
        dut.word_i.value = word
        if index % 7 == 6:
            await RisingEdge(dut.clk_i)
            dut.word_valid_i.value = 0
    await RisingEdge(dut.clk_i)
    dut.word_valid_i.value = 0
    await ClockCycles(dut.clk_i, 12)

    assert len(results) == len(words), f"{len(results)} results for {len(words)} words"
    failures = 0
    for word, (info, ok, errors), got in zip(words, expected, results):
        if ok:
            good = got == (info, True, errors)
        else:
            good = not got[1]
        if not good:
            failures += 1
            if failures < 10:
                dut._log.error("word %06x: got %s expected %s", word, got, (info, ok, errors))
    detected = sum(1 for _, ok, _ in expected if not ok)
    dut._log.info("%d words, %d uncorrectable", len(words), detected)
    assert failures == 0
