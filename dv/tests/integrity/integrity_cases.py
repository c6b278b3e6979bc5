from dataclasses import dataclass

import cocotb
import numpy as np

from bdm_bench import Stimulus, build_paths, make_stimulus
from bdm_cases import BPSK, CODE_SHORT, LOCK_SYMBOLS, PSK8, QPSK, warm_up
from bdm_directed import (BURST_OVERHEAD, CLEAN, COMMAND, COMMAND_RESTART, burst_position, cut_after_first_header,
                          expect_lost, expect_register, finish_stream, lenient_frames, open_bench, payload_span,
                          report, slip_in_payload, wait_for_sample)
from model.bglmodel import channel as chm
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

# REGISTERS (interface specification, path status)
PATH_UW_MISSES = 0x124
PATH_SLIPS = 0x12C


def path_register(path, address):
    return address + 0x40 * path


# eight bursts, so two lost bursts cost 2 x 6 = 12 erasures of 16 and the frame is repaired
CODE_EIGHT = tx.Code(48, 16, 1, 8)


@dataclass
class HiddenUwBurst(tx.Burst):
    """A burst sent with random BPSK symbols in place of its unique word, so frame sync misses it."""

    uw: np.ndarray = None

    def k(self):
        symbols = super().k()
        symbols[:tx.UW_LENGTH] = self.uw
        return symbols


def hide_uw(schedule, position, rng):
    frame_index, burst = schedule.bursts[position]
    hidden = 4 * rng.integers(0, 2, tx.UW_LENGTH)
    schedule.bursts[position] = (frame_index, HiddenUwBurst(burst.header, burst.payload, burst.header_value, hidden))


# SLIP BEFORE A MISSED UNIQUE WORD
async def slip_before_missed_uw(dut, seed, slipped, missed):
    """Frames A and B of CODE_EIGHT in 8PSK, then a clean frame C. A pi/4 slip in mid-payload of
    burst slipped (frame, b) and a hidden UW on burst missed (frame, b), the burst after it.

    The verdict of the slipped burst comes from the next UW found, whose rotation marks it slipped,
    so it leaves erased (with the missed burst) and both frames are repaired with exactly the
    erasures of the lost bursts, never with rotated bytes taken as unerased.
    """
    paths = build_paths()
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_EIGHT, [PSK8] * CODE_EIGHT.depth)] * 2 + [(CODE_EIGHT, [PSK8, QPSK, BPSK, PSK8] * 2)]
    tail_index = len(specs)

    def inject(schedule, channel):
        slip_in_payload(schedule, channel, first + slipped[0], slipped[1], 0.5)

    def edit(schedule):
        hide_uw(schedule, burst_position(schedule, first + missed[0], missed[1]), rng)

    stimulus = make_stimulus(specs, seed, CLEAN, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit=edit,
                             edit_channel=inject)
    cut_after_first_header(stimulus, tail_index)
    schedule = stimulus.schedule
    checks = lenient_frames(schedule, LOCK_SYMBOLS, after_frame=tail_index - 1)
    for offset in range(3):
        checks[first + offset] = sb.FrameCheck(True, True)
    lost = {}
    for frame, b in (slipped, missed):
        lost.setdefault(first + frame, []).append(b)
    for index, bursts in lost.items():
        checks[index] = expect_lost(schedule, index, bursts)

    bench, registers = await open_bench(dut, CLEAN["rolloff"], seed=seed)
    bench.load(stimulus.words)
    dut._log.info("%d path(s): slip in burst %d of frame %d, UW of burst %d of frame %d hidden", paths,
                  slipped[1], first + slipped[0], missed[1], first + missed[0])
    damaged = [(first + missed[0], missed[1])]
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, tail_index - 1,
                                                        damaged=damaged, quiet_cycles=2000)
    for path in range(paths):
        await expect_register(registers, path_register(path, PATH_SLIPS), 1, f"path {path} PATH_SLIPS", errors)
        await expect_register(registers, path_register(path, PATH_UW_MISSES), 1, f"path {path} PATH_UW_MISSES",
                              errors)
    report(dut, errors)


@cocotb.test()
async def slip_then_missed_uw(dut):
    """Slip in burst 2 of frame A, UW of burst 3 of frame A missed; burst 4 shows the rotation."""
    await slip_before_missed_uw(dut, SEED + 40, (0, 2), (0, 3))


@cocotb.test()
async def slip_then_missed_uw_at_frame_start(dut):
    """Slip in the last burst of frame A, UW of burst 0 of frame B missed: frame A must wait for the
    verdict from burst 1 of frame B, although the missing burst 0 already names frame B."""
    await slip_before_missed_uw(dut, SEED + 41, (0, CODE_EIGHT.depth - 1), (1, 0))


# SILENT FRAME AT THE TOP LEVEL
# three bursts, so a frame whose second burst is aborted still waits for its third
CODE_TRIPLE = tx.Code(30, 10, 1, 3)


@cocotb.test()
async def silent_frame_backstop(dut):
    """A restart in mid-payload of burst 1, then symbols with no unique word: burst 1 is aborted and
    burst 2 never comes while frame sync hunts, so only the backstop closes the frame, D (160 + 8 m n)
    = 1,200 symbols after the start token of burst 0. At one sample per cycle (100 Msym/s) the frame
    must come out then, with bursts 1 and 2 erased, and not before."""
    seed = SEED + 42
    rng = np.random.default_rng(seed)
    specs = warm_up(rng)
    first = len(specs)
    specs += [(CODE_TRIPLE, [QPSK] * 3)] * 2
    silent = first + 1
    backstop = CODE_TRIPLE.depth * (BURST_OVERHEAD + 8 * CODE_TRIPLE.m * CODE_TRIPLE.n)
    state = {}

    schedule = tx.build_schedule(specs, rng)
    start, end = payload_span(schedule, burst_position(schedule, silent, 1))
    state["restart_symbol"] = (start + end) // 2
    burst0 = schedule.burst_start[burst_position(schedule, silent, 0)]
    # the start token follows the header of burst 0
    start_token = burst0 + BURST_OVERHEAD
    end_symbol = start_token + backstop + 600
    # after the restart point the signal goes on with random 8PSK symbols and no unique word
    symbols = schedule.symbols_k()
    symbols = np.concatenate([symbols[:state["restart_symbol"]],
                              rng.integers(0, 8, end_symbol + 64 - state["restart_symbol"])])
    channel = chm.Channel(seed=seed, **CLEAN)
    x = channel.run(tx.k_to_complex(symbols), count=channel.sample_count(end_symbol))
    re, im, clipped = chm.quantize(x)
    stimulus = Stimulus(schedule, channel, chm.pack_samples(re, im), clipped)
    state["restart_sample"] = int(channel.sample_of_symbol(state["restart_symbol"]))
    checks = lenient_frames(schedule, LOCK_SYMBOLS)
    checks[first] = sb.FrameCheck(True, True)
    checks[silent] = expect_lost(schedule, silent, [1, 2])

    bench, registers = await open_bench(dut, CLEAN["rolloff"], seed=seed)
    bench.load(stimulus.words)
    await wait_for_sample(bench, state["restart_sample"], 2 * state["restart_sample"], "restart point")
    assert await registers.write(COMMAND, COMMAND_RESTART) == 0, "COMMAND write refused"
    dut._log.info("restart at symbol %d, no unique word after it; frame %d opened by the start token near symbol %d, "
                  "backstop of %d symbols", state["restart_symbol"], silent, start_token, backstop)

    # sample position as each codeword completes at the output
    arrivals = []

    async def watch_output():
        while True:
            while bench.data.count() > len(arrivals):
                arrivals.append(bench.position)
            await bench.wait_cycles(4)

    watcher = cocotb.start_soon(watch_output())
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, silent,
                                                        damaged=[(silent, 1), (silent, 2)], quiet_cycles=2000)
    watcher.cancel()
    offset = 0
    for index, group in scoreboard.matched:
        if index == silent:
            break
        offset += len(group)
    else:
        offset = None
    if offset is None or offset >= len(arrivals):
        errors.append(f"frame {silent} was not delivered: the backstop never closed it")
    else:
        symbol = float(stimulus.channel.symbol_time(arrivals[offset]))
        dut._log.info("first codeword of frame %d complete at symbol %.0f, %.0f symbols after the start token",
                      silent, symbol, symbol - start_token)
        # the start token comes a few symbols after the header; the decoder and the read side add
        # about 3 n cycles, well under 100 symbols at four cycles a symbol
        if not start_token + backstop <= symbol <= start_token + backstop + 100:
            errors.append(f"frame {silent} came out at symbol {symbol:.0f}, expected {start_token + backstop} "
                          f"to {start_token + backstop + 100} (backstop {backstop} symbols after symbol "
                          f"{start_token})")
    report(dut, errors)
