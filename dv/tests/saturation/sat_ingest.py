import cocotb
import numpy as np

from model.bglmodel import channel as chm
from model.bglmodel import transaction as tx
from sat_bench import SatBench, largest

# mask bits 0 to 3 belong to ingest
DC, ENERGY, AGC_OUTPUT, AGC_LOOP = 0, 1, 2, 3


def ingest_cfg():
    """BLOCK_THRESHOLD and AGC at their reset values, packed as ingest_cfg_t."""
    block, agc = 0x80002000, 0x0AE22000
    value = 0
    for field, width in ((block & 0xFFFF, 16), (block >> 16, 16), (agc & 0xFFFF, 16), ((agc >> 16) & 0xF, 4),
                         ((agc >> 20) & 0xF, 4), ((agc >> 24) & 0xF, 4)):
        value = (value << width) | field
    return value


def adc_words(count, seed):
    rng = np.random.default_rng(seed)
    channel = chm.Channel(rolloff=0.20, esn0_db=20.0, frequency=0.02, level=400.0, seed=seed)
    x = channel.run(tx.k_to_complex(2 * rng.integers(0, 4, count // 4 + 64)), count=count)
    re, im, _ = chm.quantize(x)
    # adc_sample_t: im in [23:12], re in [11:0]
    return [((int(i) & 0xFFF) << 12) | (int(r) & 0xFFF) for r, i in zip(re, im)]


@cocotb.test()
async def ingest_dc_sites(dut):
    """The DC-free sample and the DC estimate cannot saturate from the ports, so each is forced on
    the real rail. The DC-free sample is formed once a sample, so N forced cycles with a sample every
    cycle move bit 0 (mask bit 0) by exactly N; a forced sample may also saturate the AGC output
    and loop (bits 2 and 3). The DC estimate keeps a forced value, so it is checked for its bit."""
    bench = SatBench(dut)
    dut.cfg_i.value = ingest_cfg()
    dut.sample_valid_i.value = 0
    dut.sample_i.value = 0
    dut.acq_ingest_reload_i.value = 0
    dut.acq_ingest_trial_i.value = 0
    await bench.start()
    errors = []
    words = adc_words(40000, 7)

    async def drive():
        for word in words:
            await bench.cycles(1)
            dut.sample_valid_i.value = 1
            dut.sample_i.value = word

    cocotb.start_soon(drive())
    await bench.cycles(8000)
    before = bench.snapshot()
    await bench.cycles(2000)
    if bench.delta(before)[1]:
        errors.append(f"saturation flags without forcing: {bench.delta(before)}")
    site = dut.u_dut.g_dc[0].u_removed_round
    fixed = []
    if await bench.saturable(site, 1, cycles=1):
        await bench.cycles(8000)
        await bench.expect(1, 3, DC, 3, 100, errors, "DC-free sample", downstream=(AGC_OUTPUT, AGC_LOOP),
                           probe=site.saturated_o, value=largest(site.value_i))
    else:
        fixed.append("DC-free sample")
    await bench.cycles(8000)
    site = dut.u_dut.g_dc[0].u_dc_sat
    if await bench.saturable(site, 2, cycles=1):
        await bench.cycles(8000)
        await bench.expect(2, 3, DC, None, 100, errors, "DC estimate", downstream=(ENERGY, AGC_OUTPUT, AGC_LOOP),
                           probe=site.saturated_o, value=largest(site.value_i))
    else:
        fixed.append("DC estimate")
    dut._log.info("requantizers that cannot saturate for any input: %s", fixed or "none")
    assert not errors, "\n".join(errors)
