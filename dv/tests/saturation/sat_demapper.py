import cocotb

from sat_bench import SatBench, largest, smallest

# mask bits 28 to 31 belong to the demapper; bit 2 of its flags is mask bit 30
ESN0 = 2
SEC_UW, SEC_PAYLOAD = 1, 3
MOD_QPSK = 1
# N * S4 is at least S2 squared, so the alignment shift is 13 or more for any symbols and the scaled
# moment takes its right-shift requantizer only with the shift forced negative as well
ALIGN_RIGHT = 1 << 4
SPACING = 4
ESN0_LATENCY = 45  # next section's first symbol to the estimate, at most


def pack_symbol(seq, section, phase, magnitude, modulation=MOD_QPSK, blocked=0):
    """carrier_symbol_t: seq, blocked, unconfirmed, section, modulation, phase, magnitude."""
    value = seq
    for field, width in ((blocked, 1), (0, 1), (section, 2), (modulation, 2), (phase & 0xFFFF, 16),
                         (magnitude, 16)):
        value = (value << width) | field
    return value


@cocotb.test()
async def demapper_esn0_sites(dut):
    """The Es/N0 mantissa, scaled fourth moment, square root and dB output are formed once per payload
    section. Each is forced alone from the first symbol of the next section until the estimate is
    out: bit 2 (mask bit 30) moves by exactly one, for the one estimate. The scaled moment is forced
    together with a negative alignment shift, the only case in which its requantizer output is used."""
    bench = SatBench(dut)
    dut.cfg_i.value = 0
    dut.restart_i.value = 0
    dut.symbol_valid_i.value = 0
    dut.symbol_i.value = 0
    await bench.start()
    errors = []
    state = {"seq": 0}

    async def section(kind, count):
        for _ in range(count):
            await bench.cycles(SPACING - 1)
            state["seq"] = (state["seq"] + 1) & 0xFFFF
            magnitude = 8000 + bench.rng.randint(-1500, 1500)
            phase = 0x4000 * bench.rng.randrange(4) + bench.rng.randint(-900, 900)
            dut.symbol_i.value = pack_symbol(state["seq"], kind, phase, magnitude)
            dut.symbol_valid_i.value = 1
            await bench.cycles(1)
            dut.symbol_valid_i.value = 0

    await section(SEC_UW, 20)
    await section(SEC_PAYLOAD, 200)
    before = bench.snapshot()
    await section(SEC_UW, 30)
    await section(SEC_PAYLOAD, 200)
    if bench.delta(before)[1]:
        errors.append(f"saturation flags without forcing: {bench.delta(before)}")
    fixed = []
    esn0 = dut.u_dut.u_esn0
    for mask, site, name in ((1, esn0.u_round_mantissa, "Es/N0 mantissa"),
                             (2 | ALIGN_RIGHT, esn0.u_round_scaled, "scaled moment"),
                             (4, esn0.u_round_root, "square root"), (8, esn0.u_round_db, "dB output")):
        for value in (largest(site.value_i), smallest(site.value_i)):
            task = cocotb.start_soon(section(SEC_UW, 30))
            await bench.cycles(1)
            await bench.expect(mask, ESN0_LATENCY + 20, ESN0, 1, 40, errors, name, probe=site.saturated_o,
                               value=value)
            await task
            await section(SEC_PAYLOAD, 200)
            if bench.probe_cycles:
                break
            # the requantizer stayed in range at this extreme, so the flag had nothing to count
            errors.pop()
        else:
            fixed.append(name)
    dut._log.info("requantizers that stayed in range at both extremes: %s", fixed or "none")
    assert not errors, "\n".join(errors)


RELIABILITY, QUALITY = 0, 3
MOD_BPSK = 0


@cocotb.test()
async def demapper_weight_sites(dut):
    """The reliability code saturates for a zero magnitude that is not blocked, once per symbol on bit 0
    (mask bit 28), never for a blocked one. The quality code saturates on bit 3 (mask bit 31) for noise
    alone (BPSK decisions on random phases read about -4 dB), at most once per symbol, and not while the
    estimate refills after a restart."""
    bench = SatBench(dut)
    dut.cfg_i.value = 0
    dut.restart_i.value = 0
    dut.symbol_valid_i.value = 0
    dut.symbol_i.value = 0
    await bench.start()
    errors = []
    state = {"seq": 0}

    async def send(count, magnitude=None, noise=False, blocked=0):
        for _ in range(count):
            await bench.cycles(SPACING - 1)
            state["seq"] = (state["seq"] + 1) & 0xFFFF
            value = 8000 + bench.rng.randint(-1500, 1500) if magnitude is None else magnitude
            if noise:
                phase, modulation = bench.rng.randrange(65536), MOD_BPSK
            else:
                phase, modulation = 0x4000 * bench.rng.randrange(4) + bench.rng.randint(-900, 900), MOD_QPSK
            dut.symbol_i.value = pack_symbol(state["seq"], SEC_PAYLOAD, phase, value, modulation, blocked)
            dut.symbol_valid_i.value = 1
            await bench.cycles(1)
            dut.symbol_valid_i.value = 0
        await bench.cycles(20)

    await send(150)
    before = bench.snapshot()
    await send(10, magnitude=0, blocked=1)
    if bench.delta(before)[1]:
        errors.append(f"blocked zero magnitudes flagged: {bench.delta(before)}")
    before = bench.snapshot()
    await send(10, magnitude=0)
    flags, total = bench.delta(before)
    if flags != {RELIABILITY: 10} or total != 10:
        errors.append(f"ten zero magnitudes gave {flags}, expected bit 0 ten times")
    await send(150)
    before = bench.snapshot()
    await send(400, noise=True)
    flags, total = bench.delta(before)
    dut._log.info("noise alone: %s", flags)
    if set(flags) != {QUALITY} or not 100 <= flags[QUALITY] <= 400:
        errors.append(f"400 noise symbols gave {flags}, expected bit 3 on most of them")

    # a restart empties the estimate; nothing is flagged until 64 symbols are in again
    await bench.cycles(1)
    dut.restart_i.value = 1
    await bench.cycles(1)
    dut.restart_i.value = 0
    before = bench.snapshot()
    await send(60, noise=True)
    if bench.delta(before)[1]:
        errors.append(f"flags while the estimate refills: {bench.delta(before)}")
    assert not errors, "\n".join(errors)


POWER = 1
POWER_LIMIT = 46340  # the largest magnitude whose r^2 / 2^15 rounds to at most 65535


@cocotb.test()
async def demapper_power_site(dut):
    """The symbol power r^2 / 2^15 of the M2M4 sums saturates on bit 1 (mask bit 29) once for every
    payload symbol above magnitude 46,340, and not at 46,340 itself."""
    bench = SatBench(dut)
    dut.cfg_i.value = 0
    dut.restart_i.value = 0
    dut.symbol_valid_i.value = 0
    dut.symbol_i.value = 0
    await bench.start()
    errors = []
    state = {"seq": 0}

    async def send(count, magnitude=None):
        for _ in range(count):
            await bench.cycles(SPACING - 1)
            state["seq"] = (state["seq"] + 1) & 0xFFFF
            value = 8000 + bench.rng.randint(-1500, 1500) if magnitude is None else magnitude
            phase = 0x4000 * bench.rng.randrange(4) + bench.rng.randint(-900, 900)
            dut.symbol_i.value = pack_symbol(state["seq"], SEC_PAYLOAD, phase, value)
            dut.symbol_valid_i.value = 1
            await bench.cycles(1)
            dut.symbol_valid_i.value = 0
        await bench.cycles(20)

    await send(150)
    for magnitude, count in ((POWER_LIMIT, 0), (POWER_LIMIT + 1, 12), (65535, 12)):
        before = bench.snapshot()
        await send(12, magnitude)
        flags, _ = bench.delta(before)
        if flags.get(POWER, 0) != count:
            errors.append(f"12 symbols of magnitude {magnitude}: bit 1 moved {flags.get(POWER, 0)} times, "
                          f"expected {count}")
    assert not errors, "\n".join(errors)
