"""Cold acquisition time at the top level: symbols from the first sample to both lock detectors."""

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from bdm_bench import Bench, RegisterAccess, make_stimulus  # noqa: E402
from model.bglmodel import transaction as tx  # noqa: E402

TARGET_SYMBOLS = 2048
ESN0_DB = 6.0
OFFSETS = [-0.125, -0.06, 0.0, 0.07, 0.125]  # of Rs
SEARCH = (0x0200 << 16) | 16   # peak over mean 2.0, 16 frames
LIMIT_SYMBOLS = 3 * TARGET_SYMBOLS


def frames(modulation, symbols):
    """Back-to-back bursts of one payload modulation covering the run."""
    code = tx.Code(40, 8, 1, 2)
    specs, count = [], 0
    while count < symbols:
        specs.append((code, [modulation] * code.depth))
        count += code.depth * (160 + tx.payload_symbol_count(code.payload_bytes, modulation))
    return specs


async def measure(dut, bench, modulation, m_acq_log2, offset_rs, seed):
    await bench.reset()
    registers = RegisterAccess(bench.axil)
    assert await registers.write(0x018, SEARCH) == 0
    assert await registers.write(0x008, 1 | (2 << 8) | (m_acq_log2 << 12)) == 0
    assert await registers.write(0x00C, 1) == 0  # restart
    channel = dict(rolloff=0.20, esn0_db=ESN0_DB, frequency=offset_rs, clock_ppm=50.0,
                   phase=float(seed % 7), timing=0.37, level=400.0)
    stimulus = make_stimulus(frames(modulation, LIMIT_SYMBOLS + 512), seed, channel)
    # by name, as the model makes public only the path signals in dv/tests/top/bgl_bdm_public.vlt
    path = dut._id("g_path[0]", extended=False).u_demod_path
    bench.load(stimulus.words)
    first = bench.position
    state, timing, carrier = None, 0, 0
    true_fcw = offset_rs / 4 * 2.0 ** 32
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        symbol = (bench.position - first) / 4
        if int(path.search_acq_done.value):
            found = int(path.search_acq_found.value)
            error = (path.search_acq_offset.value.to_signed() + path.acq_derot_fcw.value.to_signed()
                     - 0 - true_fcw) / 2.0 ** 22
            dut._log.info(f"  symbol {symbol:.0f}: search found {found}, "
                          f"error {error:+.2f} bins of M = 4")
        now = (int(path.acq_stat_state.value), int(path.timing_acq_lock.value), int(path.crec_acq_lock.value))
        if now != (state, timing, carrier):
            state, timing, carrier = now
            dut._log.info(f"  symbol {symbol:.0f}: state {state}, timing lock {timing}, carrier lock {carrier}")
        if timing and carrier:
            break
        if bench.position - first > LIMIT_SYMBOLS * 4:
            return None
    return (bench.position - first) / 4


async def sweep(dut, modulation, m_acq_log2, name):
    bench = Bench(dut, seed=1, data_pause=0.0, report_pause=0.0)
    await bench.start()
    results = []
    for index, offset in enumerate(OFFSETS):
        symbols = await measure(dut, bench, modulation, m_acq_log2, offset, 100 + index)
        dut._log.info(f"{name} offset {offset:+.3f} Rs: "
                      f"{'no lock' if symbols is None else f'{symbols:.0f} symbols'}")
        results.append((offset, symbols))
    misses = [(o, s) for o, s in results if s is None or s > TARGET_SYMBOLS]
    assert not misses, f"{name}: over {TARGET_SYMBOLS} symbols at (offset, symbols) {misses}"


@cocotb.test()
async def cold_bpsk(dut):
    await sweep(dut, tx.MOD_BPSK, 2, "BPSK, M_acq 4")


@cocotb.test()
async def cold_qpsk(dut):
    await sweep(dut, tx.MOD_QPSK, 2, "QPSK, M_acq 4")


@cocotb.test()
async def cold_8psk(dut):
    await sweep(dut, tx.MOD_8PSK, 3, "8PSK, M_acq 8")
