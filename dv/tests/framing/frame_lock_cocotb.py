"""cocotb test of the frame lock output of bgl_frame_sync from reset."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import framing_model as fm
from framing_bench import FrameSyncBench
from framing_cocotb import TIMEOUT_US, make_frame, sprinkle


async def watch_lock(dut, errors, seen):
    """Frame lock is low in reset and until the first valid header after it."""
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        locked = int(dut.fs_acq_locked_o.value)
        if not int(dut.rst_ni.value):
            if locked and len(errors) < 10:
                errors.append(f"cycle {seen['cycles']}: locked in reset")
            seen["header"] = False
        else:
            if int(dut.fs_acq_uw_found_o.value):
                seen["header"] = True
            if locked and not seen["header"] and len(errors) < 10:
                errors.append(f"cycle {seen['cycles']}: locked before any valid header")
        seen["cycles"] += 1


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def lock_from_reset(dut):
    """Frame lock stays low through reset and hunting, and rises with the first valid header."""
    rng = random.Random(21)
    bursts = make_frame(rng, 7, 2, 40, 8, 2, [fm.MOD_QPSK, fm.MOD_BPSK])
    stream = fm.Stream(rng, bursts)
    stream.rotate_from(0, 2)
    sprinkle(rng, stream, bursts)
    bench = FrameSyncBench(dut, stream, latency=6, spacing=(3, 4), rng=rng)
    expected = fm.model_frame_sync(stream, bench.miss_limit, bench.restart_at, bench.restart_delay,
                                   bench.threshold)
    errors = []
    seen = {"header": False, "cycles": 0}
    cocotb.start_soon(watch_lock(dut, errors, seen))
    await bench.run()
    bench.check(expected, dut._log)
    if not seen["header"]:
        errors.append("no valid header found")
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
