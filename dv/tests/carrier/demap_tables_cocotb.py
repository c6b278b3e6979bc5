import math

import cocotb
from cocotb.triggers import Timer

ENTRIES = 256
Q11 = 1 << 11


def log2_entry(k):
    return round(Q11 * math.log2(1 + (k + 0.5) / ENTRIES))


def log_sine_entry(k):
    return round(-Q11 * math.log2(math.sin((k + 0.5) * math.pi / 512)))


async def sweep(dut, output, expected):
    errors = []
    for address in range(ENTRIES):
        dut.addr_i.value = address
        await Timer(1, unit="ns")
        value = int(output.value)
        if value != expected(address):
            errors.append(f"entry {address}: {value}, expected {expected(address)}")
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def log2_table(dut):
    """Every entry of the log2 table equals log2(1 + (k + 0.5)/256) in Q0.11."""
    await sweep(dut, dut.log2_o, log2_entry)


@cocotb.test()
async def log_sine_table(dut):
    """Every entry of the log-sine table equals -log2 sin((k + 0.5) pi/512) in Q4.11."""
    await sweep(dut, dut.log_sine_o, log_sine_entry)
