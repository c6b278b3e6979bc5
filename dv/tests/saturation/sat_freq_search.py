import cocotb

from sat_bench import SatBench, largest
from sat_timing import samples

# mask bits 12 to 15 belong to the frequency search
SQUARES, FFT, BIN_POWER = 1, 2, 3
FRAMES = 8


def search_cfg():
    """M_acq 4, FRAMES frames, the SEARCH reset threshold and SEARCH_WINDOW, packed as search_cfg_t."""
    value = 0
    for field, width in ((2, 2), (FRAMES, 6), (0x0200, 16), (0x0080_0000, 32)):
        value = (value << width) | field
    return value


@cocotb.test()
async def freq_search_sites(dut):
    """The squaring stages, rail limit, FFT rescaling, twiddle products and bin power cannot saturate
    from the ports, so each is forced alone during a search: its flag bit moves (mask bits 13, 14
    and 15) and no other bit except later stages the forced value reaches. These stages work on
    frames and bins rather than on output samples, so only the bits are checked."""
    bench = SatBench(dut)
    dut.cfg_i.value = search_cfg()
    dut.sample_valid_i.value = 0
    dut.sample_i.value = 0
    dut.acq_search_start_i.value = 0
    dut.acq_search_warm_i.value = 0
    dut.acq_search_m_log2_i.value = 2
    await bench.start()
    errors = []
    words = samples(80000, 6)

    async def drive():
        for word in words:
            await bench.cycles(1)
            dut.sample_valid_i.value = 1
            dut.sample_i.value = word
        dut.sample_valid_i.value = 0

    cocotb.start_soon(drive())
    fixed = []
    sites = ((1 << 0, SQUARES, dut.u_dut.u_power.u_square2.u_round_re, "first squaring stage", (FFT, BIN_POWER)),
             (1 << 1, SQUARES, dut.u_dut.u_power.u_limit_re, "rail limit", (FFT, BIN_POWER)),
             (1 << 2, FFT, dut.u_dut.u_fft.g_stage[2].u_round_re, "FFT stage 2 rescaling", (BIN_POWER,)),
             (1 << 3, FFT, dut.u_dut.u_fft.g_stage[1].g_twiddle.u_twiddle.u_round_re, "stage 1 twiddle",
              (BIN_POWER,)),
             (1 << 4, BIN_POWER, dut.u_dut.u_accumulator.u_bin_power, "bin power", ()))
    for sites_mask, bit, site, name, downstream in sites:
        await bench.cycles(1)
        dut.acq_search_start_i.value = 1
        await bench.cycles(1)
        dut.acq_search_start_i.value = 0
        await bench.cycles(600)
        before = bench.snapshot()
        await bench.cycles(300)
        if bench.delta(before)[1]:
            errors.append(f"saturation flags without forcing before {name}: {bench.delta(before)}")
        if await bench.saturable(site, sites_mask, cycles=16):
            await bench.expect(sites_mask, 400, bit, None, 0, errors, name, downstream=downstream,
                               probe=site.saturated_o, value=largest(site.value_i))
        else:
            fixed.append(name)
        for _ in range(40):
            if int(dut.search_acq_done_o.value):
                break
            await bench.cycles(256)
        await bench.cycles(400)
    dut._log.info("requantizers that cannot saturate for any input: %s", fixed or "none")
    assert not errors, "\n".join(errors)


NORMALIZER = 0


@cocotb.test()
async def freq_search_normalizer_site(dut):
    """The power-of-two normalizer saturates on bit 0 (mask bit 12) when the input level rises about
    forty times after the search has taken its gain, and not while the level stays put."""
    bench = SatBench(dut)
    dut.cfg_i.value = search_cfg()
    dut.sample_valid_i.value = 0
    dut.sample_i.value = 0
    dut.acq_search_start_i.value = 0
    dut.acq_search_warm_i.value = 0
    dut.acq_search_m_log2_i.value = 2
    await bench.start()
    errors = []
    level = {"sigma": 300.0}

    async def drive():
        while True:
            await bench.cycles(1)
            re = max(-32768, min(32767, round(bench.rng.gauss(0, level["sigma"]))))
            im = max(-32768, min(32767, round(bench.rng.gauss(0, level["sigma"]))))
            dut.sample_valid_i.value = 1
            dut.sample_i.value = ((im & 0xFFFF) << 16) | (re & 0xFFFF)

    driver = cocotb.start_soon(drive())
    await bench.cycles(1000)
    dut.acq_search_start_i.value = 1
    await bench.cycles(1)
    dut.acq_search_start_i.value = 0
    await bench.cycles(700)
    before = bench.snapshot()
    await bench.cycles(300)
    if bench.delta(before)[1]:
        errors.append(f"flags at a steady level: {bench.delta(before)}")
    before = bench.snapshot()
    level["sigma"] = 12000.0
    await bench.cycles(200)
    flags, _ = bench.delta(before)
    dut._log.info("level step during the search: %s", flags)
    if not flags.get(NORMALIZER):
        errors.append(f"level step of forty times during the search: {flags}, expected bit 0")
    driver.cancel()
    assert not errors, "\n".join(errors)
