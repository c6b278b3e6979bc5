import math

import cocotb

from sat_bench import SatBench, largest

# mask bits 24 to 27 belong to carrier recovery
MAGNITUDE, PRODUCTS, NCO, SEED = 0, 1, 2, 3
SPACING = 4  # cycles between symbols (100 Msym/s)
MOD_QPSK = 1


def gain(value):
    """loop_gain_t from the register layout [8:5] mantissa, [4:0] shift."""
    return value & 0x1FF


def carrier_cfg():
    """The reset values of CARRIER_ACQ_GAIN, CARRIER_TRACK_GAIN and CARRIER_LOCK, packed as carrier_cfg_t."""
    acq, track, lock = 0x018D01C8, 0x019101CA, 0x20004104
    fields = [(gain(acq), 9), (gain(acq >> 16), 9), (gain(track), 9), (gain(track >> 16), 9), (lock & 0x1F, 5),
              (lock >> 16, 16), ((lock >> 8) & 0xF, 4), ((lock >> 12) & 0xF, 4)]
    value = 0
    for field, width in fields:
        value = (value << width) | field
    return value


def pack_symbol(seq, re, im):
    return (seq << 33) | ((im & 0xFFFF) << 16) | (re & 0xFFFF)


async def drive(dut, bench, state):
    """QPSK symbols of magnitude 8,000 turning slowly, one every SPACING cycles."""
    cycle = 0
    while True:
        await bench.cycles(1)
        cycle += 1
        if cycle % SPACING:
            dut.symbol_valid_i.value = 0
            continue
        state["seq"] = (state["seq"] + 1) & 0xFFFF
        angle = 0.002 * state["seq"] + math.pi / 2 * bench.rng.randrange(4)
        dut.symbol_i.value = pack_symbol(state["seq"], round(8000 * math.cos(angle)), round(8000 * math.sin(angle)))
        dut.symbol_valid_i.value = 1


async def reseed(dut, bench):
    await bench.cycles(1)
    dut.acq_crec_reseed_i.value = 1
    await bench.cycles(1)
    dut.acq_crec_reseed_i.value = 0


@cocotb.test()
async def carrier_sites(dut):
    """None of the carrier recovery sites saturates from the ports, so each is forced alone for
    SPACING N cycles, which hold exactly N symbols at its stage: its flag bit moves by exactly N
    (mask bits 24 CORDIC magnitude, 25 loop products, 26 NCO phase and integrator). The integrator
    keeps a forced value, so it is checked for one flag per symbol in which it stayed saturated, and
    the seed terms and averages (bit 27), whose output is a block result, for their bit only."""
    bench = SatBench(dut)
    dut.cfg_i.value = carrier_cfg()
    dut.symbol_valid_i.value = 0
    dut.symbol_i.value = 0
    dut.fs_crec_desc_valid_i.value = 0
    dut.fs_crec_desc_i.value = 0
    dut.acq_crec_reseed_i.value = 0
    dut.acq_crec_gear_i.value = 0
    dut.acq_crec_hold_i.value = 0
    dut.acq_crec_m_hunt_i.value = MOD_QPSK
    dut.acq_crec_step_valid_i.value = 0
    dut.acq_crec_step_i.value = 0
    await bench.start()
    errors = []
    state = {"seq": 0}
    cocotb.start_soon(drive(dut, bench, state))

    # seed terms, forced inside the first seed block (16 symbols)
    await reseed(dut, bench)
    await bench.cycles(2 * SPACING)
    # the seed's output is its block result, so terms saturating in several symbols of one block
    # may raise one flag or one per symbol; only the bit is checked
    site = dut.u_dut.u_seed.u_round_term_re
    await bench.expect(1 << 5, 3 * SPACING, SEED, None, 0, errors, "seed terms", probe=site.saturated_o,
                       value=largest(site.value_i))
    await bench.cycles(60 * SPACING)
    await reseed(dut, bench)
    site = dut.u_dut.u_seed.u_round_average_re
    await bench.expect(1 << 6, 50 * SPACING, SEED, None, 10 * SPACING, errors, "seed averages", probe=site.saturated_o,
                       value=largest(site.value_i))

    # the loop runs after the seed
    await reseed(dut, bench)
    await bench.cycles(200 * SPACING)
    before = bench.snapshot()
    await bench.cycles(100 * SPACING)
    if bench.delta(before)[1]:
        errors.append(f"saturation flags without forcing: {bench.delta(before)}")
    sites = ((1 << 0, MAGNITUDE, dut.u_dut.u_cordic.u_round_magnitude, "CORDIC magnitude"),
             (1 << 1, PRODUCTS, dut.u_dut.u_round_p, "proportional product"),
             (1 << 2, PRODUCTS, dut.u_dut.u_round_i, "integral product"),
             (1 << 3, NCO, dut.u_dut.u_round_nco, "NCO phase rounding"),
             (1 << 4, NCO, dut.u_dut.u_saturate_integrator, "loop integrator"))
    fixed = []
    for count, (sites_mask, bit, site, name) in enumerate(sites, 2):
        if not await bench.saturable(site, sites_mask, cycles=2 * SPACING):
            fixed.append(name)
            continue
        # a forced product or integrator moves the loop, and the integrator keeps a forced value, so
        # the later stages and the integrator itself may go on saturating after the release
        stateful = name == "loop integrator"
        before = bench.snapshot()
        await bench.expect(sites_mask, count * SPACING, bit, None if stateful else count, 20 * SPACING, errors,
                           name, downstream=(PRODUCTS, NCO), probe=site.saturated_o, value=largest(site.value_i))
        if stateful:
            # one flag per loop update, one update per symbol, while the integrator stays saturated
            moved = bench.delta(before)[0].get(bit, 0)
            updates = bench.probe_cycles / SPACING
            if abs(moved - updates) > 1:
                errors.append(f"{name}: bit {bit} moved by {moved}, the integrator was saturated for "
                              f"{bench.probe_cycles} cycles, about {updates:.0f} symbols")
        await bench.cycles(100 * SPACING)
    dut._log.info("requantizers that cannot saturate for any input: %s", fixed or "none")
    assert not errors, "\n".join(errors)
