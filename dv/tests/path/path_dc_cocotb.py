"""Path tests: cold acquisition with a DC offset at the sample input from the first sample on."""

import cocotb
import numpy as np

from path_bench import PathBench, Stimulus, frames_covering
from path_cocotb import FCW_PER_RS, QPSK, Case, config, report_errors, token_errors
from model.bglmodel import channel as chm
from model.bglmodel import transaction as tx

LEVEL = 450.0  # complex RMS of the signal in ADC LSBs
DC_PHASE = 0.7
SEARCH_TWO_FRAMES = 0x02000002
BIN_RS = 1 / 256  # one search bin with M = 4, in Rs


def dc_stimulus(case, dc_rms):
    """The channel's samples with a constant offset of dc_rms times the signal RMS added before the ADC,
    and the same samples without it for the floating-point model."""
    rng = np.random.default_rng(case.seed)
    specs = frames_covering(case.code, case.modulations, case.symbols, rng)
    schedule = tx.build_schedule(list(specs), np.random.default_rng(case.seed), 0)
    channel = chm.Channel(seed=case.seed, rolloff=case.rolloff, esn0_db=case.esn0_db, frequency=case.offset,
                          clock_ppm=case.ppm, phase=0.3 + case.seed, timing=0.37, level=LEVEL)
    x = channel.run(tx.k_to_complex(schedule.symbols_k()))
    re, im, clipped = chm.quantize(x + dc_rms * LEVEL * np.exp(1j * DC_PHASE))
    assert clipped == 0, f"{clipped} samples reached a rail"
    clean = Stimulus(schedule, channel, *chm.quantize(x))
    return Stimulus(schedule, channel, re, im, clipped), clean


async def check_dc_case(dut, case, dc_rms):
    stimulus, clean = dc_stimulus(case, dc_rms)
    bench = PathBench(dut, stimulus, config(case, SEARCH=SEARCH_TWO_FRAMES), seed=case.seed)
    await bench.start()
    await bench.run(int(len(stimulus.re) * 1.3) + 20000)
    errors = []

    # the first search must take the carrier's own line
    lines = [(sample, total / FCW_PER_RS) for sample, found, total in bench.observed.search if found]
    dut._log.info("DC offset %.1f x RMS, carrier %+.4f Rs: lines found %s", dc_rms, case.offset,
                  ", ".join(f"{line:+.4f} Rs at symbol {sample / 4:.0f}" for sample, line in lines) or "none")
    if not lines:
        errors.append("no line found")
    elif abs(lines[0][1] - case.offset) > BIN_RS / 2:
        errors.append(f"first line {lines[0][1]:+.4f} Rs for a carrier at {case.offset:+.4f} Rs")
    errors += token_errors(dut, bench, stimulus, case)
    errors += report_errors(dut, bench, clean, case)
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def dc_offset_1x(dut):
    """QPSK at 20 dB, carrier +0.036 Rs, DC offset of the signal RMS, reset AGC register."""
    await check_dc_case(dut, Case("dc_offset_1x", QPSK, 0.036, 0.0, esn0_db=20.0, seed=41), 1.0)


@cocotb.test()
async def dc_offset_1p5x(dut):
    """QPSK at 20 dB, carrier -0.0555 Rs, DC offset of 1.5 times the signal RMS, reset AGC register."""
    await check_dc_case(dut, Case("dc_offset_1p5x", QPSK, -0.0555, 0.0, esn0_db=20.0, seed=68), 1.5)
