"""cocotb test of the pipelined vectoring CORDIC at one vector per cycle."""

import cocotb
import numpy as np

import carrier_model as cm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

LATENCY = 12
PHASE_LIMIT_1024 = 1.5  # LSB of 2*pi/65536 for |v| >= 1024
PHASE_LIMIT_256 = 4.0  # for |v| >= 256


@cocotb.test()
async def cordic_accuracy(dut):
    """Bit exact against the model, magnitude within one LSB, phase within the stated limits."""
    rng = np.random.default_rng(1)
    corners = [(32767, 0), (-32768, 0), (0, 32767), (0, -32768), (-32768, -32768),
               (32767, 32767), (-32768, 32767), (32767, -32768), (0, 0), (1, 0), (-1, 0),
               (0, 1), (0, -1), (-1, -1), (1000, -1), (-1000, 1), (-1000, 0), (-1000, -1)]
    count = 6000
    re = rng.integers(-32768, 32768, count)
    im = rng.integers(-32768, 32768, count)
    small = rng.integers(0, count, 600)
    re[small] //= 256
    im[small] //= 256
    re = np.concatenate([[c[0] for c in corners], re])
    im = np.concatenate([[c[1] for c in corners], im])
    count = len(re)

    dut.rst_ni.value = 0
    dut.in_valid_i.value = 0
    dut.in_i.value = 0
    dut.in_user_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    outputs = []
    sent = {}
    cycle = 0
    index = 0
    while len(outputs) < count:
        await FallingEdge(dut.clk_i)
        cycle += 1
        assert cycle < count + 200, "cycle watchdog"
        if int(dut.out_valid_o.value):
            outputs.append((cycle, int(dut.out_user_o.value), int(dut.out_magnitude_o.value),
                            int(dut.out_phase_o.value)))
        if index < count:
            dut.in_valid_i.value = 1
            dut.in_i.value = ((int(im[index]) & 0xFFFF) << 16) | (int(re[index]) & 0xFFFF)
            dut.in_user_i.value = index & 0xFFFF
            sent[index] = cycle
            index += 1
        else:
            dut.in_valid_i.value = 0

    worst_magnitude = 0.0
    worst_phase = {1024: 0.0, 256: 0.0}
    for number, (out_cycle, user, magnitude, phase) in enumerate(outputs):
        assert user == number & 0xFFFF, "user bits out of order"
        assert out_cycle - sent[number] == LATENCY
        # bit exact against the step-by-step model
        assert (magnitude, phase) == cm.cordic(int(re[number]), int(im[number])), \
            f"({re[number]}, {im[number]}): {magnitude}, {phase}"
        # and within the stated accuracy of the exact values
        z = complex(int(re[number]), int(im[number]))
        error = magnitude - abs(z)
        worst_magnitude = max(worst_magnitude, abs(error))
        assert abs(error) <= 1.0, f"{z}: magnitude {magnitude}"
        expected = np.angle(z) / (2 * np.pi) * 65536
        phase_error = abs((phase - expected + 32768) % 65536 - 32768)
        for floor, limit in ((1024, PHASE_LIMIT_1024), (256, PHASE_LIMIT_256)):
            if abs(z) >= floor:
                worst_phase[floor] = max(worst_phase[floor], phase_error)
                assert phase_error <= limit, f"{z}: phase {phase} against {expected:.2f}"
    dut._log.info(f"worst magnitude error {worst_magnitude:.3f} LSB, phase error "
                  f"{worst_phase[1024]:.3f} LSB above 1024, {worst_phase[256]:.3f} LSB above 256")
