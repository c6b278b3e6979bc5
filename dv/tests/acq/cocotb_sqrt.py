"""bgl_seq_sqrt against the integer square root."""

import math
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from acq_bench import start

WIDTH = 30


@cocotb.test()
async def sqrt_values(dut):
    """Edge values and random values, back to back and with idle gaps."""
    await start(dut, 20_000, ("start_i", "value_i"))
    rng = random.Random(11)
    top = (1 << WIDTH) - 1
    values = [0, 1, 2, 3, 4, 15, 16, 17, top, top - 1, (1 << (WIDTH - 2)), (1 << 15) ** 2 - 1]
    values += [rng.randrange(1 << WIDTH) for _ in range(200)]
    values += [rng.randrange(1 << 12) ** 2 for _ in range(20)]
    errors = []
    for index, value in enumerate(values):
        dut.value_i.value = value
        dut.start_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.start_i.value = 0
        dut.value_i.value = rng.randrange(1 << WIDTH)
        for _ in range(WIDTH):
            await ReadOnly()
            if int(dut.done_o.value):
                break
            await RisingEdge(dut.clk_i)
        else:
            raise AssertionError(f"no result for {value} within {WIDTH} cycles")
        root = int(dut.root_o.value)
        if root != math.isqrt(value):
            errors.append((value, root, math.isqrt(value)))
        await RisingEdge(dut.clk_i)
        for _ in range(index % 3):
            await RisingEdge(dut.clk_i)
    assert not errors, f"(value, root, expected): {errors[:5]} of {len(errors)}"
