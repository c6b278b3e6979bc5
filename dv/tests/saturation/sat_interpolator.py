import cocotb

from sat_bench import SatBench, largest
from sat_derotator import pack_sample

# mask bits 20 to 23 belong to the interpolator
INTERNAL = 0
OUTPUT = 1
SITES = (("scaled sum", "u_scaled_round"), ("O3", "u_o3_round"), ("product 3", "u_product3_round"),
         ("Q", "u_q_round"), ("product 2", "u_product2_round"), ("R", "u_r_round"),
         ("product 1", "u_product1_round"))
PHASE_1_5 = 3 << 15  # timing phase 1.5 samples, Q2.16


async def drive(dut, bench):
    """A small sample every cycle at a fixed timing phase, so a symbol leaves every fourth sample."""
    while True:
        await bench.cycles(1)
        dut.sample_valid_i.value = 1
        dut.sample_i.value = pack_sample(bench.rng.randint(-1500, 1500), bench.rng.randint(-1500, 1500))


@cocotb.test()
async def interpolator_farrow_terms(dut):
    """The Farrow internal terms cannot saturate from the ports, so each is forced alone for 4 N cycles,
    which hold exactly N symbols at its stage: bit 0 (mask bit 20) moves by exactly N. A forced term
    may also saturate the output (bit 1, mask bit 21), which is then counted as well."""
    bench = SatBench(dut)
    dut.sample_valid_i.value = 0
    dut.sample_i.value = 0
    dut.timing_phase_i.value = PHASE_1_5
    await bench.start()
    errors = []
    cocotb.start_soon(drive(dut, bench))
    await bench.cycles(100)
    before = bench.snapshot()
    await bench.cycles(200)
    if bench.delta(before)[1]:
        errors.append(f"saturation flags without forcing: {bench.delta(before)}")
    fixed = []
    for index, (name, instance) in enumerate(SITES):
        site = getattr(dut.u_dut.u_rail_re, instance)
        # a requantizer whose input range fits its output cannot saturate, forced or not
        if not await bench.saturable(site, 1 << index):
            fixed.append(name)
            await bench.cycles(40)
            continue
        await bench.expect(1 << index, 4 * (index + 1), INTERNAL, index + 1, 40, errors, f"real rail {name}",
                           downstream=(OUTPUT,), probe=site.saturated_o, value=largest(site.value_i))
    dut._log.info("requantizers that cannot saturate for any input: %s", fixed or "none")
    # several stages forced at once hold different symbols, so only the bits are checked
    await bench.expect(0x80, 8, INTERNAL, None, 40, errors, "every term of the imaginary rail", downstream=(OUTPUT,))
    await bench.expect(0xFF, 12, INTERNAL, None, 40, errors, "every term of both rails", downstream=(OUTPUT,))
    assert not errors, "\n".join(errors)
