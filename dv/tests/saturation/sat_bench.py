import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 2.5
# alternating bits put the two top bits of any width apart, so several sites of different widths
# forced together are all out of range
ALTERNATING = 0x5555_5555_5555_5555


def smallest(value_port):
    """The most negative input of a requantizer, as an unsigned word for force_value_i."""
    return 1 << (len(value_port) - 1)


def largest(value_port):
    """The largest positive input of a requantizer: out of range, or rounded out of range, wherever
    the site can saturate at all."""
    return (1 << (len(value_port) - 1)) - 1


class SatBench:
    """Clock, reset and a saturate_o monitor around one unit wrapped with forcing of its requantizers.

    Flags are counted per bit and as the population count of each cycle, which is what the path's
    saturation counter adds.
    """

    def __init__(self, dut, seed=1, flags="saturate_o"):
        self.dut = dut
        self.rng = random.Random(seed)
        self.flags = getattr(dut, flags)
        self.width = len(self.flags)
        self.per_bit = [0] * self.width
        self.total = 0
        self.cycle = 0

    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.force_i.value = 0
        dut.force_value_i.value = ALTERNATING
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            value = self.flags.value
            if not value.is_resolvable:
                raise AssertionError(f"saturate_o unknown in cycle {self.cycle}: {value}")
            value = int(value)
            for bit in range(self.width):
                if value >> bit & 1:
                    self.per_bit[bit] += 1
                    self.total += 1

    def snapshot(self):
        return list(self.per_bit), self.total

    def delta(self, snapshot):
        bits, total = snapshot
        return {bit: self.per_bit[bit] - bits[bit] for bit in range(self.width) if self.per_bit[bit] != bits[bit]}, \
            self.total - total

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def force(self, sites, cycles, value=ALTERNATING):
        """Force the sites (bit mask of force_i) from one falling edge for exactly cycles clock edges."""
        await FallingEdge(self.dut.clk_i)
        self.dut.force_value_i.value = value
        self.dut.force_i.value = sites
        await self.cycles(cycles)
        self.dut.force_i.value = 0

    async def expect(self, sites, cycles, bit, count, settle, errors, what, downstream=(), probe=None,
                     value=ALTERNATING):
        """Force sites for cycles, wait settle cycles, and check that flag bit moved by exactly count.

        downstream lists flag bits of later sites that the forced value may also saturate; the count
        must then move by the sum of the bits. count None only asks for the bit to move, for several
        sites forced at once, whose pipeline stages hold different outputs. probe is the forced
        requantizer's saturated_o, reported when the check fails.
        """
        before = self.snapshot()
        seen = []
        watch = cocotb.start_soon(self._watch(probe, seen)) if probe is not None else None
        await self.force(sites, cycles, value)
        await self.cycles(settle)
        if watch is not None:
            watch.cancel()
            self.probe_cycles = sum(seen)
        moved, total = self.delta(before)
        self.dut._log.info("%s: forced %d cycles, flags moved %s (count +%d)", what, cycles, moved, total)
        others = {b: n for b, n in moved.items() if b != bit}
        exact = moved.get(bit, 0) == count if count is not None else moved.get(bit, 0) > 0
        if not exact or any(b not in downstream for b in others) or total != sum(moved.values()):
            note = ""
            if probe is not None:
                note = f"; the forced requantizer raised its saturated_o in {sum(seen)} cycles"
            errors.append(f"{what}: forced for {cycles} cycles, saturate_o moved {moved} (count +{total}), "
                          f"expected bit {bit} " + (f"by exactly {count}" if count is not None else "to move") +
                          (f" and at most bits {list(downstream)} besides" if downstream else " and no other bit") +
                          note)

    async def saturable(self, site, sites, cycles=8):
        """Whether the requantizer can saturate at all: its saturated_o at the extreme inputs."""
        for value in (largest(site.value_i), smallest(site.value_i)):
            seen = []
            watch = cocotb.start_soon(self._watch(site.saturated_o, seen))
            await self.force(sites, cycles, value)
            await self.cycles(2)
            watch.cancel()
            if any(seen):
                return True
        return False

    async def _watch(self, probe, seen):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            value = probe.value
            seen.append(int(value) if value.is_resolvable else 0)
