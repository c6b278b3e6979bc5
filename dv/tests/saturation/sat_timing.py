import cocotb
import numpy as np

from model.bglmodel import channel as chm
from model.bglmodel import transaction as tx
from cocotb.triggers import ReadOnly, RisingEdge

from sat_bench import SatBench, largest

# mask bits 16 to 19 belong to blind timing
ENVELOPE, TRACKER, OUTPUT = 0, 2, 3
ROLLOFF_020 = 2
RATE_SITE = 1 << 4
# enough for every forcing below, so estimates reach the tracker to the end
SAMPLE_COUNT = 120000


def timing_cfg():
    """The reset values of TIMING, TIMING_RATE, TIMING_ACQ_GAIN and TIMING_TRACK_GAIN, packed as timing_cfg_t."""
    block, rate, acq, track = 0x2, 0x00000240, 0x00000103, 0x010B0106
    fields = [(block & 3, 2), ((block >> 4) & 1, 1), (rate & 0xFF, 8), ((rate >> 8) & 3, 2), (acq & 0x1FF, 9), ((acq >> 16) & 0x1FF, 9),
              (track & 0x1FF, 9), ((track >> 16) & 0x1FF, 9)]
    value = 0
    for field, width in fields:
        value = (value << width) | field
    return value


def samples(count, seed):
    """QPSK at four samples per symbol, roll-off 0.20, a complex RMS of 6,000 on 16-bit rails."""
    rng = np.random.default_rng(seed)
    channel = chm.Channel(rolloff=0.20, esn0_db=30.0, clock_ppm=50.0, timing=0.3, level=6000.0, seed=seed)
    x = channel.run(tx.k_to_complex(2 * rng.integers(0, 4, count // 4 + 64)), count=count)
    re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    return [((int(i) & 0xFFFF) << 16) | (int(r) & 0xFFFF) for r, i in zip(re, im)]


async def drive(dut, bench, words):
    for word in words:
        await bench.cycles(1)
        dut.sample_valid_i.value = 1
        dut.sample_i.value = word
    dut.sample_valid_i.value = 0


async def count_rate_updates(dut, counted):
    """Estimates whose rate the tracker takes while the rate requantizer is forced and saturated."""
    tracker = dut.u_dut.u_tracker
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        taken = int(tracker.valid_s6.value) and not int(tracker.jump_s6.value) and \
            not int(tracker.prior_s6.value) and not int(dut.acq_timing_restart_i.value)
        if taken and int(dut.force_i.value) & RATE_SITE and int(tracker.u_rate_sat.saturated_o.value):
            counted[0] += 1


@cocotb.test()
async def timing_sites(dut):
    """No timing site saturates from the ports, so each is forced alone. The squared envelope is
    formed once a sample, so N forced cycles with a sample every cycle move bit 0 (mask bit 16) by
    exactly N. The tracker sites (bits 2 and 3, mask bits 18 and 19) work once a block or carry a
    forced value on, so they are checked for their bit only, except the rate: it is taken once an
    estimate in the tracking gear, and bit 3 moves by exactly the number of estimates taken while it
    is forced. Samples run to the end, so every forced site sees estimates."""
    bench = SatBench(dut)
    dut.cfg_i.value = timing_cfg()
    dut.sample_valid_i.value = 0
    dut.sample_i.value = 0
    dut.acq_timing_restart_i.value = 0
    dut.acq_timing_gear_i.value = 0
    dut.acq_timing_hold_i.value = 0
    dut.rolloff_i.value = ROLLOFF_020
    await bench.start()
    errors = []
    cocotb.start_soon(drive(dut, bench, samples(SAMPLE_COUNT, 5)))
    await bench.cycles(1)
    dut.acq_timing_restart_i.value = 1
    await bench.cycles(1)
    dut.acq_timing_restart_i.value = 0
    await bench.cycles(12000)
    dut.acq_timing_gear_i.value = 1
    before = bench.snapshot()
    await bench.cycles(2000)
    if bench.delta(before)[1]:
        errors.append(f"saturation flags without forcing: {bench.delta(before)}")

    site = dut.u_dut.u_power_round
    await bench.expect(1, 5, ENVELOPE, 5, 200, errors, "squared envelope", probe=site.saturated_o,
                       value=largest(site.value_i))
    await bench.cycles(4000)
    fixed = []
    tracker = dut.u_dut.u_tracker
    for sites_mask, bit, site, name in ((1 << 1, TRACKER, tracker.u_error_round, "tracker error"),
                                        (1 << 2, TRACKER, tracker.u_phase_step_round, "phase step"),
                                        (1 << 3, TRACKER, tracker.u_rate_step_round, "rate step"),
                                        (1 << 4, OUTPUT, tracker.u_rate_sat, "tracker rate"),
                                        (1 << 5, OUTPUT, tracker.u_phase_out_round, "timing phase output")):
        if not await bench.saturable(site, sites_mask, cycles=3000):
            fixed.append(name)
            continue
        await bench.cycles(4000)
        counted = [0]
        start = bench.snapshot()
        counter = cocotb.start_soon(count_rate_updates(dut, counted)) if sites_mask == RATE_SITE else None
        # a forced step or rate moves the tracker, so its later sites may saturate with it
        await bench.expect(sites_mask, 3000, bit, None, 200, errors, name, downstream=(TRACKER, OUTPUT),
                           probe=site.saturated_o, value=largest(site.value_i))
        if counter is not None:
            counter.cancel()
            moved = bench.delta(start)[0].get(OUTPUT, 0)
            if not counted[0] or moved != counted[0]:
                errors.append(f"{name}: {counted[0]} saturated rates taken while forced, bit {OUTPUT} "
                              f"moved by {moved}")
        await bench.cycles(4000)
    dut._log.info("requantizers that cannot saturate for any input: %s", fixed or "none")
    assert not errors, "\n".join(errors)
