import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from model.bglmodel import store as sm
from store_bench import CLOCK_NS, LIMIT_CYCLES, PREDICT_LIMIT_CYCLES, SETTLE_CYCLES, StoreBench, signed

BPSK, QPSK, PSK8 = 0, 1, 2
SET_BPSK, SET_QPSK, SET_8PSK = 1, 2, 4  # bits of the order set

# The bound never reaches half the window, so an entry turns stale only at the largest age.
NEVER_STALE = dict(freq_error=0, drift_error=0)

# the tracker's shifts round toward minus infinity (acquisition specification, offset store writes)
ROUNDING = "floor"
UPDATE_STAGES = 5


async def open_bench(dut, **config):
    bench = StoreBench(dut, sm.Config(**config), ROUNDING)
    await bench.start()
    return bench


# RESET
@cocotb.test()
async def store_reset_values(dut):
    """Every word reads 0 after reset, from random initial state and again after a reset in use."""
    bench = await open_bench(dut)
    await bench.check_all("after reset")
    observed = await bench.predict(5, "invalid entry after reset")
    if observed is not None and observed[0]:
        bench.error("hit on an entry never written")
    for entry in range(0, 16, 3):
        await bench.preload(entry, 0x1000 * entry + 7, -3 * entry, orders=SET_8PSK)
    await bench.confirm(1, QPSK, 0x0ABC_DEF0, track=False)
    await bench.tick(step=77)
    await bench.check_all("before the second reset")
    await bench.reset()
    await bench.check_all("after a reset in use")
    bench.finish()


# LEARNING AND EXTRAPOLATION
@cocotb.test()
async def store_learning(dut):
    """A carrier drifting at 37.3 FCW per tick with +-2 FCW of noise on the measured total: each
    update against the model, and the learned drift and the prediction after a 2,000,000-tick gap
    against the channel."""
    rng = random.Random(3)
    bench = await open_bench(dut, update_log2=4, alpha_shift=1, beta_shift=2, **NEVER_STALE)
    start, rate, carrier = 0x0123_4567, 37.3, 6
    bench.now = 1000
    bench.dut.tick_count_i.value = bench.now
    await bench.cycles(SETTLE_CYCLES)

    def truth(tick):
        return start + rate * (tick - 1000)

    await bench.confirm(carrier, QPSK, round(truth(bench.now)), track=False)
    await bench.set_inputs(track=True)
    for _ in range(16 * 60):
        await bench.tick(hold=8)
        await bench.set_inputs(total=round(truth(bench.now)) + rng.randint(-2, 2))
    await bench.set_inputs(track=False)
    await bench.check_all("after learning")
    drift = signed(await bench.read_word(carrier, sm.WORD_DRIFT)) / 2**16
    dut._log.info("learned drift %.3f FCW per tick, channel %.3f", drift, rate)
    if abs(drift - rate) > 0.5:
        bench.error(f"learned drift {drift:.3f} FCW per tick, channel {rate}")
    await bench.tick(step=2_000_000)
    observed = await bench.predict(carrier, "after a 2,000,000-tick gap")
    if observed is not None:
        error = observed[1] - truth(bench.now)
        dut._log.info("prediction after 2,000,000 ticks: %d, channel %.0f, error %.0f FCW", observed[1],
                      truth(bench.now), error)
        if abs(error) > 0.5 * 2_000_000:
            bench.error(f"prediction error {error:.0f} FCW after 2,000,000 ticks")
    bench.finish()


@cocotb.test()
async def store_default_interval(dut):
    """The reset STORE value (U = 10, alpha 1, beta 7): a re-anchor and two steps of 1,024 ticks."""
    config = sm.Config()
    bench = await open_bench(dut, update_log2=config.update_log2, alpha_shift=config.alpha_shift,
                             beta_shift=config.beta_shift, **NEVER_STALE)
    await bench.confirm(0, BPSK, track=False)
    await bench.set_inputs(total=-0x0200_0000, track=True)
    kinds = []
    for index in range(3 * 1024 + 10):
        kind = await bench.tick(hold=4)
        if kind:
            kinds.append(kind)
        await bench.set_inputs(total=-0x0200_0000 + 90 * index)
    if kinds != ["anchor", "step", "step"]:
        bench.error(f"writes {kinds}, expected a re-anchor and two steps")
    await bench.check_all("after three updates")
    bench.finish()


@cocotb.test()
async def store_extrapolation(dut):
    """Preloaded entries predicted at ages from 0 to 2,000,000 ticks, positive and negative drift."""
    bench = await open_bench(dut, **NEVER_STALE)
    entries = [(0, 0x0100_0000, 1_234_567), (1, -0x0300_0000, -654_321), (2, 0x7000_0000, 65_536),
               (3, 0, -1), (4, -5, 3)]
    for entry, fcw, drift in entries:
        await bench.preload(entry, fcw, drift, orders=1 << entry % 3)
    for step in (0, 1, 15, 1000, 65_535, 250_000, 1_683_897):
        if step:
            await bench.tick(step=step)
        for entry, _, _ in entries:
            await bench.predict(entry, f"entry {entry} at tick {bench.now}")
    bench.finish()


# ERROR BOUND AND STALE AGE
# cycles from a register change, with no run in flight, to the stale flag read through the window:
# 51 to the new stale age, one to the flag and one to the read data
ONE_RUN_CYCLES = 53
TWO_RUN_CYCLES = 103  # a change in the cycle after a run starts
# (window, frequency error, drift error) and the stale age they give: an exact quotient, the
# reset values (rounded up), an odd window with a remainder, and the bound at 2^31
LIMIT_CASES = [(2000, 500, 0x8000, 1000), (0x0080_0000, 38_400, 38_339, 7_104_028),
               (2 * 1777 + 1, 1000, 12_345, 4125), (0xFFFF_FFFF, 0xFFFF, 0xFFFF, 2_147_450_880)]


async def expect_hit(bench, entry, hit, what, **args):
    observed = await bench.predict(entry, what, **args)
    if observed is not None and observed[0] != int(hit):
        bench.error(f"{what}: hit {observed[0]}, expected {int(hit)}")
    return observed


@cocotb.test()
async def store_stale_boundary(dut):
    """For each case the stale age of the model is checked against the figure worked out by hand, and
    an entry is predicted one tick below it (hit, bound below half the window, not stale in INFO)
    and at it (miss, bound at half the window, stale), then far past it with the age held at the
    stale age, and fresh again after an FCW write."""
    bench = await open_bench(dut)
    for window, freq_error, drift_error, stale_age in LIMIT_CASES:
        what = f"window {window:#x}, errors {freq_error} FCW and {drift_error / 2**16:.4f} FCW per tick"
        await bench.set_config(window=window, freq_error=freq_error, drift_error=drift_error)
        if bench.model.stale_age() != stale_age:
            bench.error(f"{what}: model stale age {bench.model.stale_age()}, worked out {stale_age}")
        half = window >> 1
        await bench.preload(9, 0x0400_0000, 200_000, orders=SET_QPSK)
        await bench.tick(step=stale_age - 1)
        observed = await expect_hit(bench, 9, True, f"{what}, age {stale_age - 1}")
        if observed is not None and not observed[3] < half:
            bench.error(f"{what}: bound {observed[3]} one tick below the stale age, half window {half}")
        await bench.check_all(f"{what}, one tick below the stale age")
        await bench.tick()
        observed = await expect_hit(bench, 9, False, f"{what}, age {stale_age}")
        if observed is not None and observed[3] < half:
            bench.error(f"{what}: bound {observed[3]} at the stale age, half window {half}")
        await bench.check_all(f"{what}, at the stale age")
        await bench.tick(step=123_457)
        await expect_hit(bench, 9, False, f"{what}, past the stale age")
        await bench.write(9, sm.WORD_FCW, 0x0500_0000)
        await expect_hit(bench, 9, True, f"{what}, after an FCW write")
    bench.finish()


@cocotb.test()
async def store_stale_wrap(dut):
    """Stale holds when the 32-bit tick difference wraps to a small value, until a DRIFT write. With
    no drift error the bound never reaches half the window, and the entry turns stale at the largest
    age instead, so a wrapped age never looks fresh. With the frequency error at half the window
    every entry is stale at once."""
    bench = await open_bench(dut, window=2000, freq_error=500, drift_error=0x8000)
    await bench.preload(9, 0x0400_0000, 200_000, orders=SET_QPSK)
    await bench.tick(step=5000)
    await expect_hit(bench, 9, False, "age 5,000, stale age 1,000")
    await bench.tick(step=(1 << 32) - 5000 + 20)
    await expect_hit(bench, 9, False, "tick difference wrapped to 20")
    await bench.check_all("wrapped age")
    await bench.write(9, sm.WORD_DRIFT, 100_000, strobe=0x3)
    await bench.check_all("after a DRIFT write")
    await bench.tick(step=500)
    await expect_hit(bench, 9, True, "age 500 after the write")

    await bench.set_config(freq_error=1000, drift_error=0, window=0x0080_0000)
    await bench.write(9, sm.WORD_FCW, -0x0400_0000)
    await bench.tick(step=(1 << 32) - 2)
    await expect_hit(bench, 9, True, "no drift error, age 2^32 - 2")
    await bench.tick()
    await expect_hit(bench, 9, False, "no drift error, age 2^32 - 1")
    await bench.tick(step=5)
    await expect_hit(bench, 9, False, "no drift error, tick difference wrapped to 4")
    await bench.check_all("no drift error, wrapped age")

    await bench.write(9, sm.WORD_FCW, 0x0100_0000)
    await bench.set_config(window=2000, freq_error=1000, drift_error=0x8000)
    await expect_hit(bench, 9, False, "frequency error at half the window, age 0")
    await bench.check_all("frequency error at half the window")
    bench.finish()


@cocotb.test()
async def store_error_bound(dut):
    """The bound of each prediction against the model's fe + (de * age) >> 16 at ages from 0 to past
    the stale age, at the reset values and near the largest values, and the two cases of the
    acquisition notes at the reset values: two 1.5 s gaps 20 ms apart and the 2 s longest gap, both
    warm at 1 Msym/s with one tick per symbol."""
    bench = await open_bench(dut)
    entries = [(0, 0x0100_0000, 1_234_567), (1, -0x0300_0000, -654_321), (2, 0x7000_0000, 65_536)]
    for entry, fcw, drift in entries:
        await bench.preload(entry, fcw, drift, orders=1 << entry)
    for step in (0, 1, 15, 1000, 65_535, 250_000, 1_683_897, 5_000_000, 2_000_000):
        if step:
            await bench.tick(step=step)
        for entry, _, _ in entries:
            await bench.predict(entry, f"entry {entry} at tick {bench.now}")

    await bench.set_config(window=0xFFFF_FFFF, freq_error=0xFFFF, drift_error=0xFFFF)
    await bench.preload(3, 0x0100_0000, 3, orders=SET_8PSK)
    for step in (1, 1 << 20, 1 << 30, (1 << 31) - (1 << 30) - (1 << 20) - 40_000):
        await bench.tick(step=step)
        await bench.predict(3, f"entry 3 at age {bench.model.age(bench.model.entries[3], bench.now)}")

    await bench.set_config(window=0x0080_0000, freq_error=38_400, drift_error=38_339)
    await bench.preload(4, 0x0123_4567, 12 << 16, orders=SET_QPSK)
    gaps = [(1_500_000, "first 1.5 s gap"), (20_000, "20 ms after it"), (1_500_000, "second 1.5 s gap")]
    for step, what in gaps:
        await bench.tick(step=step)
        observed = await expect_hit(bench, 4, True, f"{what}, age {bench.now - bench.model.entries[4].stamp}")
        if observed is not None:
            dut._log.info("%s: bound %d FCW, half window %d", what, observed[3], 0x0080_0000 >> 1)
    await bench.write(4, sm.WORD_FCW, 0x0123_4567)
    await bench.tick(step=2_000_000)
    observed = await expect_hit(bench, 4, True, "2 s gap")
    if observed is not None:
        dut._log.info("2 s gap: bound %d FCW", observed[3])
    bench.finish()


@cocotb.test()
async def store_error_change(dut):
    """A prediction requested in the first cycles after reset waits for the first stale age and is
    then right. A smaller window written later turns an entry stale once the new stale age is
    computed, and a larger one leaves it stale until it is written."""
    bench = await open_bench(dut)
    dut._log.info("prediction right after reset")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await bench.cycles(4)
    dut.rst_ni.value = 1
    bench.model = sm.OffsetStore(bench.model.config, bench.model.rounding)
    bench.model.drive(carrier=bench.carrier, **bench.levels())
    await bench.write(2, sm.WORD_INFO, 1 | SET_QPSK << 1, settle=False)
    await expect_hit(bench, 2, True, "valid entry right after reset", limit=PREDICT_LIMIT_CYCLES + LIMIT_CYCLES)

    await bench.preload(5, 0x0200_0000, 1 << 16, orders=SET_BPSK)
    await bench.tick(step=600)
    await expect_hit(bench, 5, True, "age 600 at the reset values")
    await bench.set_config(window=2000, freq_error=500, drift_error=0x8000)
    await bench.check_all("stale age 1,000 at age 600")
    # one run of the divider from the change, with no run in flight, read through the window
    bench.model.config = replace(bench.model.config, window=1000)
    bench.drive_config()
    start = bench.cycle
    while not await bench.read_word(5, sm.WORD_INFO) & sm.INFO_STALE and bench.cycle - start < 2 * LIMIT_CYCLES:
        pass
    dut._log.info("stale shown %d cycles after the window write", bench.cycle - start)
    if bench.cycle - start > ONE_RUN_CYCLES:
        bench.error(f"stale shown {bench.cycle - start} cycles after the window write, limit {ONE_RUN_CYCLES}")
    await bench.set_config(window=1000)
    await bench.check_all("stale age 0 at age 600")
    await expect_hit(bench, 5, False, "window 1,000")
    await bench.set_config(window=0x0080_0000)
    await expect_hit(bench, 5, False, "larger window, still stale")
    await bench.write(5, sm.WORD_DRIFT, 2 << 16)
    await expect_hit(bench, 5, True, "written again")

    # a change while a run is in flight waits for the run, then takes one of its own
    bench.model.config = replace(bench.model.config, window=0x0040_0000)
    bench.drive_config()
    await bench.cycles(5)
    bench.model.config = replace(bench.model.config, window=1000)
    bench.drive_config()
    start = bench.cycle
    while not await bench.read_word(5, sm.WORD_INFO) & sm.INFO_STALE and bench.cycle - start < 3 * LIMIT_CYCLES:
        pass
    dut._log.info("stale shown %d cycles after a window write during a run", bench.cycle - start)
    if bench.cycle - start > TWO_RUN_CYCLES:
        bench.error(f"stale shown {bench.cycle - start} cycles after a window write during a run, limit "
                    f"{TWO_RUN_CYCLES}")
    await bench.cycles(2 * LIMIT_CYCLES)
    await bench.check_all("after two window writes")
    bench.finish()


# CONFIRM RULES
@cocotb.test()
async def store_confirm_rules(dut):
    """A confirm adds its modulation to the order set of the entry, valid or not, and writes nothing
    else, tracking or not: no frequency, drift, stamp or rate, and an invalid entry stays invalid."""
    bench = await open_bench(dut, **NEVER_STALE)
    await bench.tick(step=10)
    await bench.confirm(2, QPSK, 0x0111_1111, track=False)
    await bench.check_all("confirm of an invalid entry")
    await bench.write(2, sm.WORD_DRIFT, 4321)
    await bench.tick(step=5)
    await bench.confirm(2, BPSK, 0x0222_2222)
    await bench.check_all("confirm of a valid entry, BPSK")
    await bench.set_inputs(track=True)
    await bench.confirm(2, PSK8, 0x0333_3333)
    await bench.check_all("confirm while tracking, 8PSK")
    await bench.confirm(2, BPSK, 0x0444_4444)
    await bench.check_all("confirm while tracking, BPSK again")
    await bench.set_inputs(track=False)
    await bench.write(7, sm.WORD_DRIFT, -999)
    await bench.write(7, sm.WORD_INFO, SET_8PSK << 1)
    await bench.tick()
    await bench.confirm(7, BPSK, -0x0555_5555)
    await bench.check_all("confirm of an invalidated entry with a drift")
    bench.finish()


@cocotb.test()
async def store_order_set(dut):
    """The order set gathers the modulation of every confirm and of every tracking write, a re-anchor
    keeps it, an INFO write replaces it with bits 3:1, the reserved code counts as 8PSK, and each
    prediction gives the set of its entry."""
    bench = await open_bench(dut, update_log2=2, **NEVER_STALE)
    await bench.preload(2, 0x0100_0000, 0, orders=SET_BPSK)
    for modulation, label in ((QPSK, "QPSK"), (PSK8, "8PSK"), (BPSK, "BPSK again")):
        await bench.confirm(2, modulation)
        await bench.check_all(f"entry 2 after a {label} confirm")
    await bench.predict(2, "entry 2 with all three orders")
    await bench.write(2, sm.WORD_INFO, 1 | (SET_QPSK | SET_8PSK) << 1)
    await bench.predict(2, "entry 2 after an INFO write of QPSK and 8PSK")
    await bench.write(2, sm.WORD_INFO, 1)
    await bench.predict(2, "entry 2 with an empty set")
    await bench.confirm(2, 3)
    await bench.check_all("entry 2 after a confirm of the reserved code")

    # learning on an invalid entry: the re-anchor and the steps add the modulation of the last confirm
    await trusted(bench, 6, 0x0300_0000)
    for _ in range(4):
        await bench.tick(hold=8)
    await bench.check_all("entry 6 after its re-anchor")
    await bench.confirm(6, BPSK)
    for _ in range(4):
        await bench.tick(hold=8)
    await bench.check_all("entry 6 after a BPSK confirm and a step")
    await bench.restart()
    await bench.set_inputs(track=False)
    await bench.confirm(6, PSK8)
    await bench.set_inputs(track=True)
    kinds = [await bench.tick(hold=8) for _ in range(4)]
    if kinds[-1] != "anchor":
        bench.error(f"writes {kinds} after a restart and a confirm, expected a re-anchor")
    await bench.set_inputs(track=False)
    await bench.check_all("entry 6 after the re-anchor")
    observed = await bench.predict(6, "entry 6 after learning")
    if observed is not None and observed[2] != SET_BPSK | SET_QPSK | SET_8PSK:
        bench.error(f"entry 6 order set {observed[2]:#x} after QPSK, BPSK and 8PSK confirms")
    bench.finish()


# REGISTER ACCESS
@cocotb.test()
async def store_register_access(dut):
    """Random words and byte strobes on every word of every entry: FCW and DRIFT take the strobed
    bytes and the stamp, STAMP ignores writes, INFO takes valid and order and ignores the rest."""
    rng = random.Random(11)
    bench = await open_bench(dut, window=300, freq_error=100, drift_error=0xFFFF)
    for round_index in range(6):
        for _ in range(48):
            await bench.write(rng.randrange(16), rng.randrange(4), rng.getrandbits(32), rng.randrange(16),
                              settle=rng.random() < 0.5)
            if rng.random() < 0.1:
                await bench.tick(step=rng.choice((1, 7, 49, 50, 300)))
        await bench.cycles(SETTLE_CYCLES)
        await bench.check_all(f"round {round_index}")
    for entry in range(16):
        await bench.write(entry, sm.WORD_INFO, 0)
    await bench.check_all("every entry invalidated")
    observed = await bench.predict(4, "invalidated entry")
    if observed is not None and observed[0]:
        bench.error("hit on an invalidated entry")
    bench.finish()


# REGISTER WRITE MEETING A HARDWARE WRITE
def entry_words(entry):
    return [entry.word(word) for word in range(4)]


def copy_model(bench, base):
    """The bench's model with the entries of base."""
    model = sm.OffsetStore(bench.model.config, bench.model.rounding)
    model.entries = [replace(entry) for entry in base]
    model.carrier, model.anchored = bench.model.carrier, bench.model.anchored
    model.drift_hold = bench.model.drift_hold
    model.confirmed, model.track, model.inputs = bench.model.confirmed, bench.model.track, dict(bench.model.inputs)
    return model


def outcome_states(bench, base, entries, steps):
    """Words of the entries after applying steps (callables on a model copy) in order."""
    model = copy_model(bench, base)
    for step in steps:
        step(model)
    return {entry: entry_words(model.entries[entry]) for entry in entries}


async def sweep(bench, what, prepare, event, offsets, same_entry, longest_drop=1):
    """Start the register write at each offset from the hardware event's cycle.

    prepare() sets the entries up and returns (entries, {outcome: [legal words]}). On one entry the
    outcomes must run "register first" (the hardware write lands after it), then "register only"
    (the hardware write dropped) at one offset, or at up to longest_drop offsets where a write
    in flight is dropped too, then "hardware first". On different entries both writes are applied
    at every offset.
    """
    sequence = []
    for offset in offsets:
        entries, outcomes = await prepare()
        await event(offset)
        words = {entry: await bench.read_entry(entry) for entry in entries}
        names = [name for name, choices in outcomes.items() if words in choices]
        bench.dut._log.info("%s, register write at offset %+d: %s", what, offset, names or words)
        if not names:
            bench.error(f"{what}, offset {offset:+d}: entries {words} match no legal outcome {outcomes}")
        sequence.append(names[0] if names else "?")
    if same_entry:
        compact = [name for i, name in enumerate(sequence) if i == 0 or name != sequence[i - 1]]
        dropped = sequence.count("register only")
        if compact != ["register first", "register only", "hardware first"] or not 1 <= dropped <= longest_drop:
            bench.error(f"{what}: outcomes by offset {list(zip(offsets, sequence))}; expected register first, "
                        f"register only at 1 to {longest_drop} offsets, then hardware first")
    elif any(name != "both" for name in sequence):
        bench.error(f"{what}: outcomes by offset {list(zip(offsets, sequence))}; both writes must apply")


def drive_write(dut, entry, word, value, strobe):
    dut.regs_store_addr_i.value = entry << 2 | word
    dut.regs_store_wdata_i.value = value & 0xFFFFFFFF
    dut.regs_store_wstrb_i.value = strobe
    dut.regs_store_write_i.value = 1


@cocotb.test()
async def store_register_meets_confirm(dut):
    """A confirm (8PSK added to the set) and a register write of INFO (set to BPSK alone) or FCW
    (two bytes strobed), swept over the cycles around the confirm, on the same entry and on another
    one. Writes in different cycles both apply in their order, and in the same cycle the register
    write wins and the confirm's write is dropped."""
    bench = await open_bench(dut, **NEVER_STALE)
    target, other = 3, 12
    writes = ((sm.WORD_INFO, 1 | SET_BPSK << 1, 0x1, "INFO"), (sm.WORD_FCW, 0x1234_5678, 0x5, "FCW"))
    for word, value, strobe, label in writes:
        for register_entry in (target, other):
            for offset in range(-4, 7):
                await bench.preload(target, 0x0100_0000, 777, orders=SET_QPSK)
                await bench.preload(other, -0x0100_0000, -777, orders=SET_BPSK)
                await bench.set_inputs(carrier=target, track=False)
                base = bench.model.snapshot()
                now = bench.now

                def hw(model):
                    model.confirm(target, PSK8)

                def reg(model, word=word, value=value, strobe=strobe, register_entry=register_entry):
                    model.register_write(register_entry << 2 | word, value, strobe, now)

                if register_entry == target and offset == 0:
                    steps = [reg]
                elif offset < 0:
                    steps = [reg, hw]
                else:
                    steps = [hw, reg]
                wanted = outcome_states(bench, base, (target, other), steps)
                for cycle in range(min(offset, 0), max(offset, 0) + 1):
                    if cycle == 0:
                        dut.acq_store_confirm_mod_i.value = PSK8
                        dut.acq_store_confirm_i.value = 1
                    if cycle == offset:
                        drive_write(dut, register_entry, word, value, strobe)
                    await bench.cycles(1)
                    dut.acq_store_confirm_i.value = 0
                    dut.regs_store_write_i.value = 0
                await bench.cycles(SETTLE_CYCLES)
                bench.confirm_mod = PSK8
                model = copy_model(bench, base)
                for step in steps:
                    step(model)
                model.confirmed = True  # a confirm opens trust even when its write is dropped
                bench.model = model
                words = {entry: await bench.read_entry(entry) for entry in (target, other)}
                if words != wanted:
                    bench.error(f"confirm against a {label} write to entry {register_entry} at offset {offset:+d}: "
                                f"{words}, model {wanted}")
    bench.finish()


@cocotb.test()
async def store_register_meets_update(dut):
    """An alpha-beta step (U = 0, one per tick, after the re-anchor and the steps that keep the drift)
    and a register write of FCW (two bytes strobed) swept over the cycles around the tick, on the
    same entry and on another one. An
    update computed from the entry before the write must never land after it: a write while the
    update is in flight drops the update (acquisition specification, five pipeline stages), and a
    write of the learned entry before the tick makes the update a re-anchor."""
    bench = await open_bench(dut, update_log2=0, alpha_shift=1, beta_shift=1, **NEVER_STALE)
    anchored_at, measured, value, strobe = 0x0200_0040, 0x0200_0440, 0x00AA_55CC, 0x3
    target, other = 5, 10
    for register_entry in (target, other):
        async def prepare(register_entry=register_entry):
            await bench.set_inputs(track=False)
            await bench.preload(target, 0x0200_0000, 5000, orders=SET_QPSK)
            await bench.preload(other, 0x0300_0000, -5000, orders=SET_QPSK)
            await bench.set_inputs(carrier=target, total=anchored_at)
            await bench.confirm(target, QPSK)
            await bench.set_inputs(track=True)
            if await bench.tick() != "anchor":
                bench.error("the first write after trust is not a re-anchor")
            # the swept step is the first that moves the drift, so that its write is seen
            for _ in range(sm.DRIFT_HOLD_STEPS):
                if await bench.tick() != "step":
                    bench.error("no alpha-beta step that keeps the drift")
            await bench.set_inputs(total=measured)
            base = bench.model.snapshot()
            # The count moves the cycle after the tick. A register write takes the count of its own
            # cycle, and the update the count after its tick.
            counts = (bench.now, (bench.now + 1) & sm.TICK_MASK)
            outcomes = {}
            for register_now in counts:
                for update_now in counts[1:]:
                    def hw(model, update_now=update_now):
                        model.track_update(target, measured, update_now, bench.rate, bench.confirm_mod)

                    def reg(model, register_now=register_now):
                        model.register_write(register_entry << 2 | sm.WORD_FCW, value, strobe, register_now)

                    if register_entry == target:
                        for name, steps in (("register first", [reg, hw]), ("register only", [reg]),
                                            ("hardware first", [hw, reg])):
                            outcomes.setdefault(name, []).append(
                                outcome_states(bench, base, (target, other), steps))
                    else:
                        outcomes.setdefault("both", []).append(outcome_states(bench, base, (target, other), [hw, reg]))
            return (target, other), outcomes

        async def event(offset, register_entry=register_entry):
            for cycle in range(min(offset, 0), max(offset, 1) + 1):
                if cycle == 0:
                    dut.tick_i.value = 1
                if cycle == 1:
                    bench.now = (bench.now + 1) & sm.TICK_MASK
                    dut.tick_count_i.value = bench.now
                if cycle == offset:
                    drive_write(dut, register_entry, sm.WORD_FCW, value, strobe)
                await bench.cycles(1)
                dut.tick_i.value = 0
                dut.regs_store_write_i.value = 0
            await bench.cycles(SETTLE_CYCLES + 4)
            await bench.set_inputs(track=False)

        await sweep(bench, f"tracking update against an FCW write to entry {register_entry}", prepare, event,
                    list(range(-4, 11)), register_entry == target, longest_drop=UPDATE_STAGES + 1)
    bench.finish()


# RANDOM SEQUENCES
async def random_sequence(dut, seed, operations=900):
    """Random operations as the controller and software issue them: tracking starts after a confirm
    of the carrier, the carrier changes only while not tracking, and the measured frequency follows
    a ramp with noise. Values stay where no sum of the tracker overflows, which the specification
    leaves open."""
    rng = random.Random(seed)
    errors = rng.choice((NEVER_STALE, dict(window=2800, freq_error=1000, drift_error=0xFFFF),
                         dict(window=16_000, freq_error=3000, drift_error=0xFFFF)))
    bench = await open_bench(dut, update_log2=rng.randrange(1, 4), alpha_shift=rng.randrange(4),
                             beta_shift=rng.randrange(2, 5), **errors)
    bench.now = rng.choice((0, 123_456, (1 << 32) - 3000))
    dut.tick_count_i.value = bench.now
    bench.model.update_stale(bench.now)
    total = rng.randrange(-1 << 28, 1 << 28)
    rate = rng.uniform(-200, 200)
    await bench.set_inputs(total=total)
    for index in range(operations):
        choice = rng.random()
        if choice < 0.45:
            step = 1 if bench.track or rng.random() < 0.8 else rng.choice((100, 399, 400, 4999, 60_000))
            await bench.tick(step=step, hold=rng.choice((12, 40)))
            total += rate * step
            await bench.set_inputs(total=round(total) + rng.randint(-50, 50))
        elif choice < 0.53:
            if bench.track:
                way = rng.randrange(4)
                if way == 0:
                    await bench.set_inputs(track=False)
                elif way == 1:
                    await bench.restart()
                elif way == 2:
                    # one loop leaves its lock or its tracking gear, and comes back
                    loops = list(bench.loops)
                    loops[rng.randrange(4)] = False
                    await bench.set_inputs(loops=loops)
                    await bench.set_inputs(loops=(True,) * 4)
                else:
                    await bench.set_inputs(select=(bench.carrier + 1) % 16)
                    await bench.set_inputs(select=bench.carrier)
            else:
                if rng.random() < 0.3:
                    await bench.set_inputs(carrier=rng.randrange(16))
                await bench.confirm(bench.carrier, rng.randrange(3), round(total) + rng.randint(-100, 100))
                await bench.set_inputs(track=True)
        elif choice < 0.63:
            await bench.confirm(bench.carrier, rng.randrange(3), round(total) + rng.randint(-100, 100))
        elif choice < 0.75:
            await bench.predict(rng.randrange(16) if not bench.track else bench.carrier, f"operation {index}")
        elif choice < 0.90:
            entry = rng.randrange(16)
            word = rng.randrange(4)
            strobe = 0xF
            if word == sm.WORD_FCW:
                data = round(total) + rng.randint(-4000, 4000)
            elif word == sm.WORD_DRIFT:
                data = rng.randrange(-1 << 20, 1 << 20)
            else:
                data = rng.getrandbits(32) & ~0xE | rng.randrange(8) << 1
                strobe = rng.randrange(1, 16)
            if word in (sm.WORD_FCW, sm.WORD_DRIFT) and rng.random() < 0.3:
                # a partial write of the low bytes only, so the value stays near the ramp
                old = bench.model.register_read(entry << 2 | word)
                strobe = rng.choice((0x1, 0x2, 0x3))
                mask = sum(0xFF << 8 * b for b in range(4) if strobe >> b & 1)
                data = (old & ~mask) | (data & mask)
            await bench.write(entry, word, data, strobe)
        elif choice < 0.93 and not bench.track:
            await bench.set_config(update_log2=rng.randrange(1, 4), alpha_shift=rng.randrange(4),
                                   beta_shift=rng.randrange(2, 5), freq_error=rng.randrange(900, 1100),
                                   drift_error=rng.choice((0, 0x8000, 0xFFFF)))
        else:
            await bench.check_all(f"operation {index}")
        if len(bench.errors) > 20:
            break
    await bench.check_all("end")
    dut._log.info("seed %d: %d operations", seed, operations)
    bench.finish()


@cocotb.test()
async def store_random_1(dut):
    await random_sequence(dut, 1)


@cocotb.test()
async def store_random_2(dut):
    await random_sequence(dut, 2)


@cocotb.test()
async def store_random_3(dut):
    await random_sequence(dut, 3)


# TIMING RATE
@cocotb.test()
async def store_timing_rate(dut):
    """The timing rate is learned under the trust rule: a confirm writes no rate, each write of a
    trusted interval takes the rate present at its tick, a rate seen only while untrusted is never
    stored, the rate is read in STORE_INFO[31:12] and given with the prediction, and a register
    write leaves it alone."""
    bench = await open_bench(dut, update_log2=2, **NEVER_STALE)
    await bench.set_inputs(rate=-13421)
    await bench.confirm(3, QPSK)
    await bench.set_inputs(rate=9000)
    await bench.confirm(5, BPSK)
    await bench.check_all("after two confirms of invalid entries")
    await bench.predict(3, "entry 3 after its confirm")

    # a trusted interval writes the entry with the rate of its tick
    await bench.set_inputs(carrier=5, rate=-524288, total=0x0200_0000)
    await bench.confirm(5, PSK8)
    await bench.set_inputs(track=True)
    for _ in range(4):
        await bench.tick()
    await bench.check_all("after the re-anchor")
    await bench.set_inputs(rate=77_777)
    for _ in range(4):
        await bench.tick()
    await bench.check_all("after a step")
    await bench.predict(5, "entry 5 after its update")

    # a lock loss withdraws trust: the rate of a false lock never reaches the entry
    await bench.set_inputs(loops=(True, False, True, True))
    await bench.set_inputs(loops=(True,) * 4, rate=-300_000)
    for _ in range(12):
        await bench.tick()
    await bench.check_all("after a lock loss, no confirm since")
    await bench.set_inputs(track=False)

    # software writes keep the rate
    await bench.write(5, sm.WORD_FCW, 0x0300_0000)
    await bench.write(5, sm.WORD_INFO, 0xFFFF_F003)
    await bench.check_all("after register writes")
    await bench.predict(5, "entry 5 after register writes")
    bench.finish()


# TRUST RULE
async def trusted(bench, carrier, total, rate=0):
    """A confirm on the carrier with the loops down, then tracking with both loops held."""
    await bench.set_inputs(carrier=carrier, total=total, rate=rate, track=False)
    await bench.confirm(carrier, QPSK)
    await bench.set_inputs(track=True)


async def ticks_without_write(bench, count, what):
    """count ticks in which no write may land, checked on the stamp of the learned entry."""
    stamp = await bench.read_word(bench.carrier, sm.WORD_STAMP)
    for _ in range(count):
        if await bench.tick(hold=8):
            bench.error(f"{what}: the model expects a write")
    if await bench.read_word(bench.carrier, sm.WORD_STAMP) != stamp:
        bench.error(f"{what}: entry {bench.carrier} written without trust")
    await bench.check_all(what)


@cocotb.test()
async def store_trust_interval(dut):
    """Writes come only after a whole interval of trust: none before a confirm, none when trust
    falls one tick short of the interval, and the interval restarts when trust returns."""
    bench = await open_bench(dut, update_log2=3, **NEVER_STALE)
    await bench.preload(4, 0x0100_0000, 3000, orders=SET_QPSK)
    await bench.set_inputs(carrier=4, total=0x0100_0100, track=True)
    await ticks_without_write(bench, 20, "tracking with no confirm")

    await bench.set_inputs(track=False)
    await bench.confirm(4, QPSK)
    await bench.set_inputs(track=True)
    await ticks_without_write(bench, 7, "seven ticks of trust")
    await bench.set_inputs(track=False)
    await ticks_without_write(bench, 3, "trust fell one tick short of the interval")

    # trust back without a confirm: still none
    await bench.set_inputs(track=True)
    await ticks_without_write(bench, 12, "tracking again without a new confirm")

    # a confirm in mid-tick; the interval counts from the rise of trust
    await bench.confirm(4, QPSK)
    kinds = [await bench.tick(hold=8) for _ in range(24)]
    if [kind for kind in kinds if kind] != ["anchor", "step", "step"] or kinds[7] != "anchor":
        bench.error(f"writes by tick {kinds}, expected a re-anchor at the 8th tick and steps every 8")
    await bench.check_all("after three intervals")
    bench.finish()


@cocotb.test()
async def store_trust_withdrawal(dut):
    """Each way of withdrawing trust stops the writes until the next confirm, and the write after it
    re-anchors: a lock lost by either loop, a tracking gear dropped by either loop, CTRL carrier
    select moved away and back, a new entry index, a restart pulse and the end of tracking."""
    bench = await open_bench(dut, update_log2=2, alpha_shift=1, beta_shift=2, **NEVER_STALE)
    carrier, total = 9, 0x0100_0000
    await bench.preload(carrier, total, 50 << 16, orders=SET_QPSK)
    ways = [
        ("timing lock lost", dict(loops=(True, False, True, True))),
        ("carrier lock lost", dict(loops=(True, True, True, False))),
        ("timing gear dropped", dict(loops=(False, True, True, True))),
        ("carrier gear dropped", dict(loops=(True, True, False, True))),
        ("carrier select moved", dict(select=2)),
        ("entry index moved", dict(carrier=2)),
        ("restart", None),
        ("tracking ended", dict(track=False)),
    ]
    for name, change in ways:
        await trusted(bench, carrier, total)
        for _ in range(8):
            total += 200
            await bench.set_inputs(total=total)
            await bench.tick(hold=8)
        if change is None:
            await bench.restart()
        else:
            await bench.set_inputs(**change)
        await bench.set_inputs(carrier=carrier, loops=(True,) * 4, track=True)
        if bench.model.track:
            bench.error(f"{name}: the model still trusts")
        await ticks_without_write(bench, 9, f"after {name}")
        await bench.confirm(carrier, QPSK)
        total += 5000
        await bench.set_inputs(total=total)
        kinds = [await bench.tick(hold=8) for _ in range(4)]
        if kinds[-1] != "anchor":
            bench.error(f"after {name} and a confirm: writes {kinds}, expected a re-anchor")
        await bench.check_all(f"re-anchor after {name}")
    bench.finish()


@cocotb.test()
async def store_gap_reanchor(dut):
    """The fault this rule closes: a carrier drifting at the stress figure of 1,200 FCW per tick is
    learned, trust falls for a 50,000-tick gap over which the carrier moves on, and trust returns
    after a confirm. The first write takes the frequency and stamp and keeps the drift, so the
    residual built up over the gap is not read as one interval; an alpha-beta step over the gap would
    have moved the drift by the whole move."""
    rng = random.Random(5)
    bench = await open_bench(dut, update_log2=4, alpha_shift=1, beta_shift=3, **NEVER_STALE)
    drift, carrier = 1200.0, 11
    start = 0x0040_0000
    bench.now = 5000
    bench.dut.tick_count_i.value = bench.now
    await bench.cycles(SETTLE_CYCLES)

    def truth(tick):
        return start + drift * (tick - 5000)

    await trusted(bench, carrier, round(truth(bench.now)))
    for _ in range(16 * 40):
        await bench.tick(hold=4)
        await bench.set_inputs(total=round(truth(bench.now)) + rng.randint(-20, 20))
    learned = signed(await bench.read_word(carrier, sm.WORD_DRIFT))
    dut._log.info("learned drift %.2f FCW per tick, channel %.1f", learned / 2**16, drift)

    await bench.set_inputs(track=False)
    await bench.tick(step=50_000)
    await bench.set_inputs(total=round(truth(bench.now)))
    entry = bench.model.entries[carrier]
    _, _, one_interval, _ = bench.model.tracker_terms(entry, round(truth(bench.now + 16)))
    dut._log.info("an alpha-beta step over the gap would have stored %.1f FCW per tick",
                  one_interval / 2**16)
    await trusted(bench, carrier, round(truth(bench.now)))
    kinds = []
    for _ in range(16 * 4):
        kinds.append(await bench.tick(hold=4))
        await bench.set_inputs(total=round(truth(bench.now)) + rng.randint(-20, 20))
        if kinds[-1] == "anchor":
            kept = signed(await bench.read_word(carrier, sm.WORD_DRIFT))
            if kept != learned:
                bench.error(f"re-anchor after the gap changed the drift from {learned} to {kept}")
    if [kind for kind in kinds if kind][:1] != ["anchor"]:
        bench.error(f"first write after the gap: {[kind for kind in kinds if kind][:1]}, expected a re-anchor")
    final = signed(await bench.read_word(carrier, sm.WORD_DRIFT)) / 2**16
    if abs(final - drift) > 0.05 * drift:
        bench.error(f"drift {final:.1f} FCW per tick three steps after the gap, channel {drift}")
    await bench.check_all("after the gap")
    bench.finish()


@cocotb.test()
async def store_drift_hold(dut):
    """The two alpha-beta steps after a re-anchor keep the drift, and the third moves it. The stress
    drift of 12 FCW per tick is learned, then each of three short stretches of trust (as between
    returns) gets an anchor sample 40,000 FCW above the line and two step samples 40,000 FCW below it,
    the integrator noise of about 1.4 sigma at QPSK 8.5 dB. Steps that took those residuals into the
    drift would move it by about 0.6 FCW per tick per stretch."""
    bench = await open_bench(dut, **NEVER_STALE)
    drift, carrier, noise = 12.0, 3, 40_000
    start = 0x0300_0000
    learned = round(drift * 2**16)
    await bench.preload(carrier, start, learned, orders=SET_QPSK)

    def truth(tick):
        return round(start + drift * tick)

    for stretch in range(3):
        await trusted(bench, carrier, truth(bench.now) + noise)
        kinds = []
        while len(kinds) < 1 + sm.DRIFT_HOLD_STEPS:
            kind = await bench.tick(hold=2)
            await bench.set_inputs(total=truth(bench.now) + (noise if not kinds and not kind else -noise))
            if kind:
                kinds.append(kind)
        held = signed(await bench.read_word(carrier, sm.WORD_DRIFT))
        if kinds != ["anchor"] + ["step"] * sm.DRIFT_HOLD_STEPS:
            bench.error(f"stretch {stretch}: writes {kinds}, expected a re-anchor and two steps")
        if held != learned:
            bench.error(f"stretch {stretch}: drift {held / 2**16:.3f} FCW per tick after the re-anchor and two "
                        f"steps, learned {learned / 2**16:.3f}")
        await bench.set_inputs(track=False)
        await bench.tick(step=100_000)

    await trusted(bench, carrier, truth(bench.now))
    kinds = []
    while len(kinds) < 2 + sm.DRIFT_HOLD_STEPS:
        kind = await bench.tick(hold=2)
        await bench.set_inputs(total=truth(bench.now) + (noise if len(kinds) == 1 + sm.DRIFT_HOLD_STEPS else 0))
        if kind:
            kinds.append(kind)
    moved = signed(await bench.read_word(carrier, sm.WORD_DRIFT))
    if moved == learned:
        bench.error("the third step after a re-anchor kept the drift")
    await bench.check_all("after the held steps")
    bench.finish()


@cocotb.test()
async def store_anchor_after_register_write(dut):
    """A register write of the learned entry while trusted makes the next write a re-anchor that keeps
    the written drift; a write of another entry does not."""
    bench = await open_bench(dut, update_log2=2, **NEVER_STALE)
    await trusted(bench, 6, 0x0500_0000)
    kinds = [await bench.tick(hold=8) for _ in range(8)]
    await bench.write(6, sm.WORD_DRIFT, 123_456)
    await bench.set_inputs(total=0x0500_4000)
    kinds += [await bench.tick(hold=8) for _ in range(4)]
    await bench.write(8, sm.WORD_DRIFT, 654_321)
    kinds += [await bench.tick(hold=8) for _ in range(4)]
    if [kind for kind in kinds if kind] != ["anchor", "step", "anchor", "step"]:
        bench.error(f"writes {[kind for kind in kinds if kind]}, expected anchor, step, anchor, step")
    await bench.check_all("after the register writes")
    bench.finish()


@cocotb.test()
async def store_drift_saturation(dut):
    """Alpha-beta steps whose drift saturates at either limit raise saturate_o[0] once each, a
    re-anchor never does, and steps that do not saturate raise nothing."""
    bench = await open_bench(dut, update_log2=0, alpha_shift=0, beta_shift=0, **NEVER_STALE)
    cases = [(0x7FFF_0000, 0x4000_0000, "upper limit"), (-0x7FFF_0000, -0x4000_0000, "lower limit"),
             (1000, 5000, "no saturation")]
    for drift, jump, label in cases:
        await bench.set_inputs(track=False)
        await bench.preload(1, 0, drift, orders=SET_QPSK)
        await trusted(bench, 1, 0)
        if await bench.tick() != "anchor":
            bench.error(f"{label}: no re-anchor")
        for _ in range(sm.DRIFT_HOLD_STEPS):
            if await bench.tick() != "step":
                bench.error(f"{label}: no alpha-beta step that keeps the drift")
        await bench.set_inputs(total=jump)
        before = bench.model.saturations
        if await bench.tick() != "step":
            bench.error(f"{label}: no alpha-beta step")
        saturated = bench.model.saturations - before
        dut._log.info("%s: drift %#x after the step, %d saturation", label,
                      await bench.read_word(1, sm.WORD_DRIFT), saturated)
        if saturated != (label != "no saturation"):
            bench.error(f"{label}: the model counts {saturated} saturations")
    if bench.saturate_pulses != bench.model.saturations:
        bench.error(f"{bench.saturate_pulses} saturation flags, model {bench.model.saturations}")
    bench.finish()


# TICKS CLOSER THAN THE UPDATE
async def train(bench, what, totals, spacing, **args):
    """A tick train checked on the stamps read during it and on every entry after it."""
    kinds, stamps, expected = await bench.tick_train(totals, spacing, **args)
    if stamps != expected:
        bench.error(f"{what}: stamps {stamps} read in turn, model {expected}")
    await bench.check_all(what)
    return [kind for kind in kinds if kind]


@cocotb.test()
async def store_dense_ticks(dut):
    """Ticks 1, 2, 3 and 4 cycles apart, so that up to four more ticks move the count before the
    five-stage update lands. Each write takes the frequency and rate of the tick that ends its
    interval, not of a later cycle, and its stamp is the count after that tick. Every interval spans
    at least six cycles, so no update is skipped."""
    rng = random.Random(9)
    bench = await open_bench(dut, update_log2=1, alpha_shift=1, beta_shift=2, **NEVER_STALE)
    carrier, total = 7, 0x0100_0000
    await bench.preload(carrier, total, 40 << 16, orders=SET_QPSK)
    for spacing, update_log2 in ((1, 3), (2, 2), (3, 1), (4, 1)):
        await bench.set_inputs(track=False)
        await bench.set_config(update_log2=update_log2)
        await trusted(bench, carrier, total, rate=-1000 * spacing)
        interval = 1 << update_log2
        count = 3 * interval + interval - 1  # the last write lands after the ticks that follow it
        totals = [total + 40 * (index + 1) + rng.randint(-8, 8) for index in range(count)]
        rates = [rng.randrange(-200_000, 200_000) for _ in range(count)]
        kinds = await train(bench, f"ticks {spacing} cycles apart", totals, spacing, rates=rates)
        if kinds != ["anchor", "step", "step"]:
            bench.error(f"ticks {spacing} cycles apart, U = {update_log2}: writes {kinds}, expected a re-anchor "
                        "and two steps")
        total = totals[-1]
    if bench.saturate_pulses != bench.model.saturations:
        bench.error(f"{bench.saturate_pulses} saturation flags, model {bench.model.saturations}")
    bench.finish()


@cocotb.test()
async def store_skipped_interval(dut):
    """Intervals shorter than the update: U = 0 with ticks 4 and 5 cycles apart and U = 1 with ticks
    2 cycles apart. An interval that ends while the update before it is in flight is skipped, and the
    write after it re-anchors, so a step never spans a skipped interval. With ticks 6 cycles apart
    and U = 0 none is skipped."""
    bench = await open_bench(dut, update_log2=0, alpha_shift=1, beta_shift=2, **NEVER_STALE)
    carrier, total = 12, 0x0200_0000
    await bench.preload(carrier, total, 12 << 16, orders=SET_QPSK)
    cases = [(0, 4, ["anchor", "skipped"] * 4), (0, 5, ["anchor", "skipped"] * 4),
             (1, 2, ["anchor", "skipped"] * 4), (0, 6, ["anchor"] + ["step"] * 7)]
    for update_log2, spacing, wanted in cases:
        what = f"U = {update_log2}, ticks {spacing} cycles apart"
        await bench.set_inputs(track=False)
        await bench.set_config(update_log2=update_log2)
        await trusted(bench, carrier, total)
        totals = [total + 12 * (index + 1) + 3 * (index % 2) for index in range(8 << update_log2)]
        kinds = await train(bench, what, totals, spacing)
        if kinds != wanted:
            bench.error(f"{what}: writes {kinds}, expected {wanted}")
        total = totals[-1]
    bench.finish()


@cocotb.test()
async def store_lock_at_interval_tick(dut):
    """The tick that ends an interval belongs to it. With ticks 4 and 40 cycles apart, a carrier or
    timing lock that falls in the cycle of that tick drops its update, and the write after the next
    confirm re-anchors. A lock that falls in the cycle after the tick leaves the update to land,
    with the frequency and stamp of the tick."""
    bench = await open_bench(dut, update_log2=2, alpha_shift=1, beta_shift=2, **NEVER_STALE)
    carrier, total = 3, -0x0080_0000
    await bench.preload(carrier, total, -25 << 16, orders=SET_BPSK)
    cases = [(4, (True, True, True, False), "carrier lock"), (40, (True, False, True, True), "timing lock"),
             (4, (True, False, True, True), "timing lock"), (40, (True, True, True, False), "carrier lock")]
    for spacing, lost, name in cases:
        for offset in (0, 1):
            what = f"{name} lost {offset} cycles after the second interval's tick, ticks {spacing} cycles apart"
            await bench.set_inputs(track=False)
            await trusted(bench, carrier, total)
            totals = [total - 30 * (index + 1) for index in range(10)]
            kinds = await train(bench, what, totals, spacing, loops_at={(7, offset): lost})
            wanted = ["anchor"] if offset == 0 else ["anchor", "step"]
            if kinds != wanted:
                bench.error(f"{what}: writes {kinds}, expected {wanted}")
            await bench.set_inputs(loops=(True,) * 4)
            if bench.model.track:
                bench.error(f"{what}: the model still trusts")
            await bench.confirm(carrier, QPSK)
            totals = [totals[-1] - 30 * (index + 1) for index in range(4)]
            kinds = await train(bench, f"{what}, after a confirm", totals, spacing)
            if kinds != ["anchor"]:
                bench.error(f"{what}, after a confirm: writes {kinds}, expected a re-anchor")
            total = totals[-1]
    bench.finish()


# COVER POINTS FROM RESET
@cocotb.test()
async def store_cover_before_reset(dut):
    """The update stages hold a saturated alpha-beta write on four clock edges before the first
    reset, as a random initial state can leave them, then the store is reset and left idle. The
    pytest entry reads the coverage data of this run, in which the drift saturation point must not
    be hit."""
    bench = StoreBench(dut, sm.Config())
    for name in ("tick_i", "acq_store_confirm_i", "acq_store_track_i", "acq_store_predict_i",
                 "acq_store_restart_i", "regs_store_write_i", "tick_count_i", "acq_store_total_fcw_i"):
        getattr(dut, name).value = 0
    bench.drive_config()
    dut.rst_ni.value = 1
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    # the state of an alpha-beta write whose drift saturated, held over four edges
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        dut.update_stage_q.value = 1 << (UPDATE_STAGES - 1)
        dut.update_killed_q.value = 0
        dut.update_anchor_q.value = 0
        dut.update_saturated_q.value = 1
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(16):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.saturate_o.value) == 0, "saturate_o set after the reset with no update"
