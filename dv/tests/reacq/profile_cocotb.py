import json
import os
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import reacq_bench
from reacq_bench import CLOCK_NS, QPSK, ReacqBench, build_stream, load_stream, open_run

CYCLES = int(os.environ.get("PROFILE_CYCLES", "40000"))
RESULTS = reacq_bench.ROOT_RESULTS.parent / "profile_results"
SAMPLE_WORD = 0x0123_0456


async def timed(dut, label, cycles=CYCLES):
    """Process CPU time (simulator and Python together) of cycles clock cycles."""
    start = time.process_time()
    await Timer(cycles * CLOCK_NS, unit="ns")
    seconds = time.process_time() - start
    dut._log.info("%s: %d cycles in %.2f CPU s, %.0f cycles per CPU second", label, cycles, seconds,
                  cycles / seconds)
    RESULTS.mkdir(parents=True, exist_ok=True)
    path = RESULTS / f"{label}.json"
    path.write_text(json.dumps(dict(label=label, cycles=cycles, seconds=round(seconds, 3))))


async def bare_reset(dut, clock_impl):
    dut.rst_ni.value = 0
    dut.s_axis_sample_tvalid.value = 0
    dut.s_axis_sample_tdata.value = 0
    dut.time_tick_i.value = 0
    dut.m_axis_data_tready.value = 1
    dut.m_axis_report_tready.value = 1
    for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
        getattr(dut, f"s_axil_{name}").value = 0
    Clock(dut.clk_i, CLOCK_NS, unit="ns", impl=clock_impl).start()
    await Timer(40 * CLOCK_NS, unit="ns")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def sample_driver(dut):
    """The bench's per-cycle sample write alone."""
    edge = RisingEdge(dut.clk_i)
    while True:
        await edge
        dut.s_axis_sample_tvalid.value = 1
        dut.s_axis_sample_tdata.value = SAMPLE_WORD


# MODEL WITH THE CLOCK ONLY
@cocotb.test()
async def profile_clock_py_held(dut):
    """Python clock, samples held and a tick in every cycle, as in a gap."""
    await bare_reset(dut, "py")
    dut.time_tick_i.value = 1
    await timed(dut, "clock_py_held")


@cocotb.test()
async def profile_clock_gpi_held(dut):
    """Simulator clock, samples held and a tick in every cycle."""
    await bare_reset(dut, "gpi")
    dut.time_tick_i.value = 1
    await timed(dut, "clock_gpi_held")


@cocotb.test()
async def profile_clock_py_samples(dut):
    """Python clock and a sample written in every cycle by one coroutine."""
    await bare_reset(dut, "py")
    cocotb.start_soon(sample_driver(dut))
    await timed(dut, "clock_py_samples")


@cocotb.test()
async def profile_clock_gpi_samples(dut):
    """Simulator clock and a sample written in every cycle by one coroutine."""
    await bare_reset(dut, "gpi")
    cocotb.start_soon(sample_driver(dut))
    await timed(dut, "clock_gpi_samples")


# REACQUISITION BENCH
async def bench_in_traffic(dut):
    """The reacquisition bench at 100 Msym/s, QPSK at 8.5 dB, past the cold acquisition."""
    stream = build_stream(1, QPSK, 0.20, [], esn0_db=8.5, warm_up_symbols=2600, learn_symbols=12_000)
    bench, registers = await open_run(dut, 1, 0.20)
    load_stream(bench, stream)
    await bench.wait_position(4 * 4000, 200_000, "end of the cold acquisition")
    return bench


async def unpack_watch(bench):
    """The lock watch as it was: the whole status struct unpacked in every cycle."""
    while True:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        bench.locks(0)


async def field_watch(bench):
    while True:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        bench.status_fields(0)


@cocotb.test()
async def profile_bench_held(dut):
    """The bench in a gap: samples held, ticks one per cycle."""
    bench = ReacqBench(dut, 1)
    await bench.start()
    bench.hold_at = 0
    await bench.wait_cycles(64)
    cocotb.start_soon(bench.tick_burst(2 * CYCLES))
    await timed(dut, "bench_held")


@cocotb.test()
async def profile_bench_traffic(dut):
    """The bench in traffic, samples back to back, no lock watch."""
    await bench_in_traffic(dut)
    await timed(dut, "bench_traffic")


@cocotb.test()
async def profile_bench_traffic_unpack_watch(dut):
    bench = await bench_in_traffic(dut)
    cocotb.start_soon(unpack_watch(bench))
    await timed(dut, "bench_traffic_unpack_watch")


@cocotb.test()
async def profile_bench_traffic_field_watch(dut):
    bench = await bench_in_traffic(dut)
    cocotb.start_soon(field_watch(bench))
    await timed(dut, "bench_traffic_field_watch")
