from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from bdm_directed import (COMMAND, COMMAND_CLEAR, IRQ_BLOCKAGE, IRQ_ENABLE, IRQ_RAW, IRQ_STATUS, PATH_BLOCKAGES,
                          RACE_SAMPLE_START, Probe, collect_responses, launch_write, open_bench, race_words, report)
from bdm_cases import CHANNEL

SEED = cocotb.RANDOM_SEED

PATHS = 2
BLOCKAGE_BITS = tuple(IRQ_BLOCKAGE + 4 * path for path in range(PATHS))
BLOCKAGE_MASK = sum(1 << bit for bit in BLOCKAGE_BITS)

# cycles by which one path's samples trail the other's, so that its two blockage events fall apart
SPLIT_CYCLES = 200


# STIMULUS
def split_words(seed, late_path):
    """The race samples on both paths, with late_path taking them SPLIT_CYCLES later.

    Both arrays get a dead tail of that length, so the late path's second blockage entry still has
    samples to be detected on.
    """
    words = race_words(seed)
    lead = np.concatenate([words, np.zeros(SPLIT_CYCLES, dtype=words.dtype)])
    late = np.concatenate([words[:SPLIT_CYCLES], words])
    return (lead, late) if late_path == 1 else (late, lead)


def same_words(seed):
    words = race_words(seed)
    words = np.concatenate([words, np.zeros(SPLIT_CYCLES, dtype=words.dtype)])
    return words, words


# TRIALS
@dataclass
class Trial:
    probe: Probe
    raw: int  # IRQ_RAW after the samples
    counts: list  # PATH_BLOCKAGES of each path after the samples
    writes: list  # (bvalid rise cycle, address, value) of the writes made by the action, in order

    def set_cycles(self):
        """Status changes seen on irq_o, which follows the status one cycle later."""
        return [cycle - 1 for cycle in self.probe.rises("irq_o")]


class PathTrials:
    """Reset, then the given samples on each path from a fixed cycle, so every blockage event falls
    on the same cycle in each trial. Writes made by an action go through write(), which keeps them
    in order for the probe's B responses."""

    def __init__(self, dut, bench, registers, words):
        self.dut = dut
        self.bench = bench
        self.registers = registers
        self.words = words
        self.probe = Probe(dut)
        self.end_cycle = RACE_SAMPLE_START + len(words[0]) + 160
        self.launched = []

    def write(self, address, value):
        self.launched.append((address, value))
        launch_write(self.bench, address, value)

    async def run(self, enable, action=None):
        bench = self.bench
        await bench.reset()
        self.launched = []
        self.probe.start()
        assert await self.registers.write(IRQ_ENABLE, enable) == 0, "IRQ_ENABLE write refused"
        await self.probe.at_cycle(RACE_SAMPLE_START)
        bench.load(self.words[0], words_other=self.words[1])
        task = cocotb.start_soon(action()) if action is not None else None
        await self.probe.at_cycle(self.end_cycle)
        self.probe.stop()
        if task is not None and not task.done():
            task.cancel()
            raise AssertionError("watchdog: a race trial's register accesses did not finish with its samples")
        raw, _ = await self.registers.read(IRQ_RAW)
        counts = []
        for path in range(PATHS):
            value, _ = await self.registers.read(PATH_BLOCKAGES + 0x40 * path)
            counts.append(value)
        # the first B response is the IRQ_ENABLE write's
        responses = self.probe.rises("s_axil_bvalid")[1:]
        if len(responses) != len(self.launched):
            raise AssertionError(f"race trial: {len(responses)} B responses for {len(self.launched)} writes")
        writes = [(cycle, address, value) for cycle, (address, value) in zip(responses, self.launched)]
        return Trial(self.probe, raw, counts, writes)

    async def write_at(self, cycle, address, value):
        await self.probe.at_cycle(cycle)
        self.write(address, value)
        await collect_responses(self.bench, writes=1)


def status_trace(sets, clears, cycles):
    """One IRQ_RAW bit per cycle from 0 after reset: a hardware set in a cycle wins over a W1C taking
    effect in the same cycle (interface specification, Requests that meet)."""
    value = 0
    trace = {}
    for cycle in range(min(cycles), max(cycles) + 1):
        if cycle in sets:
            value = 1
        elif cycle in clears:
            value = 0
        trace[cycle] = value
    return [trace[cycle] for cycle in cycles]


def expected_outcome(events, trial, enable, cycles, end):
    """irq_o over cycles and the blockage bits of IRQ_RAW in cycle end, from the hardware sets in
    events and the IRQ_STATUS writes of the trial, each taking effect in its first bvalid cycle."""
    traces = {}
    for bit in BLOCKAGE_BITS:
        clears = {cycle for cycle, address, value in trial.writes if address == IRQ_STATUS and value >> bit & 1}
        # irq_o follows the status one cycle later
        traces[bit] = status_trace(set(events[bit]), clears, [cycle - 1 for cycle in cycles] + [end])
    irq = [int(any(traces[bit][index] for bit in BLOCKAGE_BITS if enable >> bit & 1)) for index in range(len(cycles))]
    raw = sum(traces[bit][-1] << bit for bit in BLOCKAGE_BITS)
    return irq, raw


class Races:
    """Calibration and checks of the W1C and clear races on one stimulus."""

    def __init__(self, dut, bench, registers, words, label, errors):
        self.dut = dut
        self.trials = PathTrials(dut, bench, registers, words)
        self.label = label
        self.errors = errors
        self.events = {}
        self.b_latency = None
        self.hits = set()

    def error(self, text):
        self.errors.append(f"{self.label}: {text}")

    async def calibrate(self):
        """Both blockage events of each path, from a W1C of both bits between them, one enable at a time."""
        for bit in BLOCKAGE_BITS:
            trials = self.trials
            state = {}

            async def clear_between():
                await RisingEdge(self.dut.irq_o)
                state["launch"] = len(trials.probe.rows) + 300
                await trials.write_at(state["launch"], IRQ_STATUS, BLOCKAGE_MASK)

            trial = await trials.run(1 << bit, clear_between)
            rises, falls = trial.set_cycles(), trial.probe.falls("irq_o")
            if len(rises) != 2 or len(falls) != 1 or trial.counts[(bit - IRQ_BLOCKAGE) // 4] != 2:
                raise AssertionError(f"{self.label} calibration of bit {bit}: irq_o rises {rises}, falls {falls}, "
                                     f"counters {trial.counts}; expected two blockage events with a W1C between")
            b = trial.writes[0][0]
            # the W1C takes effect in the first bvalid cycle and irq_o follows one cycle later
            if falls[0] != b + 1:
                self.error(f"calibration of bit {bit}: W1C bvalid rose in cycle {b}, irq_o fell in {falls[0]}, "
                           f"expected {b + 1}")
            self.events[bit] = rises
            self.b_latency = b - state["launch"]
        self.dut._log.info("%s: blockage events by IRQ bit %s, W1C launch to bvalid %d cycles", self.label,
                           self.events, self.b_latency)

    def launch_for(self, effect):
        return effect - self.b_latency

    async def check(self, what, enable, writes, counts=None):
        """One trial with W1C writes [(effect cycle aimed at, mask)]; irq_o and IRQ_RAW against the rule."""
        trials = self.trials

        async def action():
            for aim, mask in writes:
                await trials.write_at(self.launch_for(aim), IRQ_STATUS, mask)

        trial = await trials.run(enable, action)
        first = min(min(events) for events in self.events.values())
        rises = trial.set_cycles()
        if not rises or rises[0] != min(min(self.events[bit]) for bit in BLOCKAGE_BITS if enable >> bit & 1):
            self.error(f"{what}: first event in cycle {rises[:1]}, calibration {self.events}: the trials are not "
                       "repeatable")
            return trial
        self.hits.update(cycle for cycle, _, _ in trial.writes)
        cycles = list(range(first - 4, trials.end_cycle - 8))
        expected_irq, expected_raw = expected_outcome(self.events, trial, enable, cycles, trials.end_cycle)
        observed = [trial.probe.rows[cycle]["irq_o"] for cycle in cycles]
        effects = [cycle for cycle, _, _ in trial.writes]
        self.dut._log.info("%s: %s: W1C effects %s, IRQ_RAW %#x", self.label, what, effects, trial.raw)
        if observed != expected_irq:
            differ = [cycle for cycle, o, e in zip(cycles, observed, expected_irq) if o != e]
            self.error(f"{what}: W1C effects in {effects}, events {self.events}: irq_o differs from the expected in "
                       f"cycles {differ[:6]}")
        if trial.raw & BLOCKAGE_MASK != expected_raw:
            self.error(f"{what}: W1C effects in {effects}, events {self.events}: IRQ_RAW blockage bits "
                       f"{trial.raw & BLOCKAGE_MASK:#x}, expected {expected_raw:#x}")
        if trial.raw & ~BLOCKAGE_MASK:
            self.error(f"{what}: IRQ_RAW {trial.raw:#x} has bits set other than the blockage bits")
        if trial.counts != [2, 2]:
            self.error(f"{what}: blockage counters {trial.counts} after two blockages on each path")
        return trial

    async def w1c_race(self, what, enable, bit_event, mask, offsets, before=()):
        """W1C of mask with its effect aimed at bit_event plus each offset, after the W1Cs in before."""
        for offset in offsets:
            await self.check(f"{what} {offset:+d}", enable, list(before) + [(bit_event + offset, mask)])

    async def clear_race(self, what, event, offsets=(-3, -2, -1, 0, 1, 2, 3)):
        """COMMAND[1] around event: each path's counter against its own events."""
        trials = self.trials
        finals = []
        for offset in offsets:
            async def clear():
                await trials.write_at(self.launch_for(event + offset), COMMAND, COMMAND_CLEAR)

            trial = await trials.run(0, clear)
            finals.append((trial.writes[0][0] - event, trial.counts))
        self.dut._log.info("%s: PATH_BLOCKAGES after a clear taking effect at the event plus offset: %s", what, finals)
        for path in range(PATHS):
            bit = BLOCKAGE_BITS[path]
            values = []
            for effect_offset, counts in finals:
                effect = event + effect_offset
                # a clear after both events leaves 0, one between them 1, and one in the cycle of the
                # second event either, since the increment's own cycle is not visible at the ports
                second = self.events[bit][1]
                if effect < self.events[bit][0]:
                    allowed = {2}
                elif effect < second - 4:
                    allowed = {1}
                elif effect > second + 4:
                    allowed = {0}
                else:
                    allowed = {0, 1}
                if counts[path] not in allowed:
                    self.error(f"{what}: path {path} counter {counts[path]} after a clear in cycle {effect}, events "
                               f"{self.events[bit]}, expected {sorted(allowed)}")
                values.append(counts[path])
            if values != sorted(values, reverse=True):
                self.error(f"{what}: path {path} counter after clears in rising cycles {values}, expected no rise")
            second = self.events[bit][1]
            if event - 3 <= second <= event + 3 and (values[0] != 1 or values[-1] != 0):
                self.error(f"{what}: path {path} clears did not straddle the increment: {values}")


@cocotb.test()
async def irq_clear_race_path1(dut):
    """W1C of path 1's blockage bit in the cycle of a new blockage event on path 1 alone, on both paths at
    once, and in the cycle of the other path's event; the statistics clear against path 1's increment."""
    bench, registers = await open_bench(dut, CHANNEL["rolloff"])
    errors = []
    bit0, bit1 = BLOCKAGE_BITS
    offsets = (-2, -1, 0, 1, 2)

    # path 1's events 200 cycles after path 0's
    late = Races(dut, bench, registers, split_words(SEED + 20, late_path=1), "path 1 late", errors)
    await late.calibrate()
    event0, event1 = late.events[bit0][1], late.events[bit1][1]
    order = sorted(late.events[bit0] + late.events[bit1])
    if order != [late.events[bit0][0], late.events[bit1][0], event0, event1] or min(np.diff(order)) < 50:
        report(dut, errors + [f"stimulus: events {late.events} do not alternate between the paths 50 cycles apart"])
    await late.w1c_race("W1C of bit 10 on path 1's own event", 1 << bit1, event1, 1 << bit1, offsets)
    # path 1's bit cleared before its second event, so that event sets it afresh
    between = (late.events[bit1][0] + event1) // 2
    await late.w1c_race("W1C of bit 6 on path 1's event", BLOCKAGE_MASK, event1, 1 << bit0, (-1, 0, 1),
                        before=[(between, 1 << bit1)])
    await late.clear_race("statistics clear on path 1's increment", event1)

    # path 1's events 200 cycles before path 0's
    early = Races(dut, bench, registers, split_words(SEED + 20, late_path=0), "path 1 early", errors)
    await early.calibrate()
    event0 = early.events[bit0][1]
    order = sorted(early.events[bit0] + early.events[bit1])
    if order != [early.events[bit1][0], early.events[bit0][0], early.events[bit1][1], event0] or \
            min(np.diff(order)) < 50:
        report(dut, errors + [f"stimulus: events {early.events} do not alternate between the paths 50 cycles apart"])
    between = (early.events[bit0][0] + event0) // 2
    await early.w1c_race("W1C of bit 10 on path 0's event", BLOCKAGE_MASK, event0, 1 << bit1, (-1, 0, 1),
                         before=[(between, 1 << bit0)])

    # the same samples on both paths
    same = Races(dut, bench, registers, same_words(SEED + 20), "both paths", errors)
    await same.calibrate()
    if same.events[bit0] != same.events[bit1]:
        report(dut, errors + [f"stimulus: the same samples on both paths gave events {same.events}"])
    event = same.events[bit1][1]
    await same.w1c_race("W1C of both bits on both events", BLOCKAGE_MASK, event, BLOCKAGE_MASK, offsets)
    await same.w1c_race("W1C of bit 10 on both events", BLOCKAGE_MASK, event, 1 << bit1, (0,))
    await same.clear_race("statistics clear on both increments", event)

    for races, event in ((late, late.events[bit1][1]), (early, early.events[bit0][1]), (same, same.events[bit1][1])):
        if event not in races.hits:
            errors.append(f"{races.label}: no W1C took effect in the cycle of the event at {event}")
    errors += bench.reset_errors
    report(dut, errors)
