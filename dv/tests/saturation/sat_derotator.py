import cocotb

from sat_bench import SatBench, largest

# mask bits 4 to 7 belong to the derotator; bit 2 of its flags is mask bit 6
SINE_COSINE = 2


def pack_sample(re, im, blocked=0):
    return (blocked << 32) | ((im & 0xFFFF) << 16) | (re & 0xFFFF)


async def drive(dut, bench, every):
    """A small sample in every every-th cycle, so the mixer never saturates."""
    cycle = 0
    while True:
        await bench.cycles(1)
        cycle += 1
        valid = cycle % every == 0
        dut.sample_valid_i.value = int(valid)
        if valid:
            dut.sample_i.value = pack_sample(bench.rng.randint(-900, 900), bench.rng.randint(-900, 900))


@cocotb.test()
async def derotator_sine_cosine(dut):
    """The sine and cosine rounding cannot saturate from the ports, so it is forced: one flag of bit 2
    (mask bit 6) per output sample formed while a site was forced, whichever of the two was."""
    bench = SatBench(dut)
    dut.fcw_i.value = 0x0123_4567
    dut.sample_valid_i.value = 0
    dut.sample_i.value = 0
    await bench.start()
    errors = []
    driver = cocotb.start_soon(drive(dut, bench, 1))
    await bench.cycles(64)
    before = bench.snapshot()
    await bench.cycles(200)
    if bench.delta(before)[1]:
        errors.append(f"saturation flags without forcing: {bench.delta(before)}")
    # a sample every cycle: one output per forced cycle
    sine, cosine = dut.u_dut.g_wave[0].u_trig_round, dut.u_dut.g_wave[1].u_trig_round
    await bench.expect(0b01, 5, SINE_COSINE, 5, 40, errors, "sine rounding, a sample every cycle",
                       probe=sine.saturated_o, value=largest(sine.value_i))
    await bench.expect(0b10, 1, SINE_COSINE, 1, 40, errors, "cosine rounding, one cycle", probe=cosine.saturated_o,
                       value=largest(cosine.value_i))
    await bench.expect(0b11, 3, SINE_COSINE, 3, 40, errors, "both roundings, one flag per output")
    driver.cancel()

    # a sample every fourth cycle (100 Msym/s): 12 forced cycles hold exactly three samples
    driver = cocotb.start_soon(drive(dut, bench, 4))
    await bench.cycles(64)
    await bench.expect(0b11, 12, SINE_COSINE, 3, 40, errors, "both roundings, a sample every fourth cycle")
    driver.cancel()
    assert not errors, "\n".join(errors)


REAL, IMAGINARY = 0, 1


@cocotb.test()
async def derotator_mixer_sites(dut):
    """The mixer output saturates on bits 0 and 1 (mask bits 4 and 5) when a sample at full scale on
    both rails is turned, and never for a sample of magnitude below full scale, whatever the angle."""
    bench = SatBench(dut)
    dut.fcw_i.value = 1 << 26  # a turn every 64 samples
    dut.sample_valid_i.value = 0
    dut.sample_i.value = 0
    await bench.start()
    errors = []

    async def constant(re, im, count):
        for _ in range(count):
            await bench.cycles(1)
            dut.sample_valid_i.value = 1
            dut.sample_i.value = pack_sample(re, im)
        dut.sample_valid_i.value = 0
        await bench.cycles(40)

    await constant(20000, 20000, 64)
    before = bench.snapshot()
    await constant(20000, -20000, 256)
    if bench.delta(before)[1]:
        errors.append(f"magnitude 28,284 over four turns: {bench.delta(before)}, expected no flag")
    before = bench.snapshot()
    await constant(32767, 32767, 256)
    flags, total = bench.delta(before)
    dut._log.info("full scale on both rails over four turns: %s", flags)
    if not flags.get(REAL) or not flags.get(IMAGINARY) or set(flags) - {REAL, IMAGINARY}:
        errors.append(f"full scale on both rails over four turns: {flags}, expected bits 0 and 1 only")
    elif max(flags.values()) > 256:
        errors.append(f"full scale on both rails: {flags}, more than one flag per output sample")
    assert not errors, "\n".join(errors)
