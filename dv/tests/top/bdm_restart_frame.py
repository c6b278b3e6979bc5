import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from bdm_bench import (Bench, RegisterAccess, build_paths, decode_report, decoder_counter_errors, log_status,
                       log_summary, make_stimulus)
from bdm_cases import configure
from bdm_frames import TimedScoreboard, frames_from_reports, log_output_times
from bdm_line_exit import second_path
from model.bglmodel import transaction as tx
from restart_frame_cases import RESTART_CASES, STARTUP_CASES

BPSK = tx.MOD_BPSK

# REGISTERS (interface specification, Registers)
COMMAND = 0x00C
SEARCH = 0x018
PATH_STRIDE = 0x40
PATH_BURSTS = 0x120
BURSTS_DROPPED = 0x214

TICK_CYCLES = 40
COMMAND_RESTART = 0x1
SEARCH_TWO_FRAMES = 0x0200_0002
# cycles from the start of an AXI4-Lite write to its response
WRITE_CYCLES = 3

# BPSK at 20 dB (6 dB at start-up), no clock offset, RS(60,44) m = 1 D = 3, ten frames and a short tail
# frame that closes the last one
CODE = tx.Code(60, 16, 1, 3)
TAIL_CODE = tx.Code(40, 8, 1, 2)
FRAMES = 10
RESTART_FRAME = 3
RESTART_BURST = 1


def stimulus_for(seed, esn0_db, carrier, paths):
    rng = np.random.default_rng([seed, 59])
    channel = dict(rolloff=0.20, esn0_db=esn0_db, frequency=carrier, clock_ppm=0.0,
                   phase=float(rng.uniform(-np.pi, np.pi)), timing=float(rng.uniform(0, 1)), level=400.0)
    specs = [(CODE, [BPSK] * CODE.depth)] * FRAMES
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(TAIL_CODE, [BPSK, BPSK])])
    other = second_path(stimulus, channel, seed + 1000) if paths == 2 else None
    return stimulus, other


async def run_frames(dut, seed, esn0_db, carrier, restart_offset=None):
    """The stream with COMMAND[0] written restart_offset symbols after the UW of burst 1 of frame 3 starts
    (None: no restart). Every frame with a reported burst must be delivered whole and decode as the model
    gives it with its unreported and slipped bursts lost, and no frame or burst may be dropped."""
    paths = build_paths()
    stimulus, other = stimulus_for(seed, esn0_db, carrier, paths)
    schedule = stimulus.schedule
    channel = stimulus.channel
    position = next(i for i, (f, burst) in enumerate(schedule.bursts)
                    if f == RESTART_FRAME and burst.header.b == RESTART_BURST)
    uw_symbol = schedule.burst_start[position]
    dut._log.info("seed %d, %d paths, BPSK %.1f dB at %+.4f Rs, %s", seed, paths, esn0_db, carrier,
                  "no restart" if restart_offset is None else
                  f"COMMAND[0] {restart_offset} symbols after the UW of burst {RESTART_BURST} of frame "
                  f"{RESTART_FRAME} starts (symbol {uw_symbol})")

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    assert await registers.write(SEARCH, SEARCH_TWO_FRAMES) == 0, "SEARCH write refused"
    watcher = cocotb.start_soon(bench.watch_path(registers, period=1024))
    bench.load(stimulus.words, words_other=other)
    if restart_offset is not None:
        restart_sample = int(round(float(channel.sample_of_symbol(uw_symbol + restart_offset))))
        await bench.run_until(lambda: bench.position >= restart_sample - 1024, 2 * restart_sample, "restart point")
        while bench.position < restart_sample - WRITE_CYCLES:
            await RisingEdge(dut.clk_i)
        accepted = [(await registers.read(PATH_BURSTS + PATH_STRIDE * path))[0] for path in range(paths)]
        assert await registers.write(COMMAND, COMMAND_RESTART) == 0, "COMMAND write refused"
        answered = float(channel.symbol_time(bench.position))
        dut._log.info("COMMAND[0] answered at sample %d (symbol %.1f, %.1f after the UW start)", bench.position,
                      answered, answered - uw_symbol)
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)
    watcher.cancel()
    codewords = bench.codewords()
    packets = bench.reports()

    checks = frames_from_reports(schedule, packets, range(FRAMES))
    scoreboard = TimedScoreboard(schedule, dict(checks))
    scoreboard.compare(codewords, FRAMES - 1)
    errors = list(scoreboard.errors) + bench.reset_errors
    errors += await decoder_counter_errors(registers, codewords)
    dropped, _ = await registers.read(BURSTS_DROPPED)
    if dropped:
        errors.append(f"BURSTS_DROPPED {dropped}, expected 0")
    log_summary(dut, scoreboard, stimulus, bench)
    log_output_times(dut, scoreboard)
    await log_status(dut, registers)
    reported = {}
    for packet in packets:
        fields = decode_report(packet)
        if fields["kind"] == 0 and fields["beats"] == 4:
            reported.setdefault(fields["frame_count"], set()).add((fields["path"], fields["b"], fields["verdict"]))
    for index in range(FRAMES):
        frame_count = schedule.frames[index].frame_count
        dut._log.info("frame %d: reports (path, b, verdict) %s, %s", index, sorted(reported.get(frame_count, ())),
                      "checked" if checks[index].strict else "not reported, not required")
    # A burst whose payload frame sync still reads at the restart is aborted and has no report, so the
    # headers accepted before the restart may outnumber the reports of the bursts started before it.
    if restart_offset is not None:
        restart_symbol = uw_symbol + restart_offset
        for path in range(paths):
            before = sum(1 for packet in packets if _path_report_before(packet, path, schedule, restart_symbol))
            dut._log.info("path %d: %d headers accepted before COMMAND[0], %d reports of bursts started before it",
                          path, accepted[path], before)
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def _path_report_before(packet, path, schedule, symbol):
    fields = decode_report(packet)
    if fields["kind"] != 0 or fields["beats"] != 4 or fields["path"] != path:
        return False
    for position, (index, burst) in enumerate(schedule.bursts):
        if schedule.frames[index].frame_count == fields["frame_count"] and burst.header.b == fields["b"]:
            return schedule.burst_start[position] < symbol
    return False


def _register(name, arguments, doc):
    async def test(dut):
        await run_frames(dut, *arguments)
    test.__name__ = test.__qualname__ = name
    test.__doc__ = doc
    globals()[name] = cocotb.test()(test)


for _name, (_seed, _carrier, _offset) in RESTART_CASES.items():
    _register(_name, (_seed, 20.0, _carrier, _offset),
              f"BPSK 20 dB, COMMAND[0] {_offset} symbols into the UW of burst 1 of frame 3, seed {_seed}: every "
              f"frame with a reported burst is delivered whole.")
for _name, (_seed, _carrier) in STARTUP_CASES.items():
    _register(_name, (_seed, 6.0, _carrier, None),
              f"BPSK 6 dB at {_carrier:+.4f} Rs from start-up, seed {_seed}: every frame with a reported burst is "
              f"delivered whole.")
