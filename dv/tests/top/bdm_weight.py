import cocotb
import numpy as np

from bdm_bench import make_stimulus
from bdm_cases import CHANNEL, CODE_SHORT, QPSK
from bdm_directed import (COMMAND, COMMAND_RESTART, burst_position, finish_stream, open_bench, payload_span, report,
                          wait_for_sample)
from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx

SEED = cocotb.RANDOM_SEED

DEMAP = 0x038

# A 4,080-symbol QPSK burst covers a cold acquisition, so every path locks inside it and accepts the
# burst after it first. That burst carries 64 payload symbols, the count the running estimate needs
# to fill, so its report and its codeword show nothing but the first bytes after a restart.
CODE_COVER = tx.Code(255, 32, 4, 1)
CODE_FIRST = tx.Code(16, 4, 1, 1)
SHORT_BURSTS = 4
RESTARTS = 2
RESTART_INTO_PAYLOAD = 200  # symbols into a covering payload

# the model's estimate starts this many symbols ahead of a UW, long before the payload it weights
LEAD_SYMBOLS = 200

# a model code this close to the other copy's or to the erasure threshold may fall either way in the
# fixed-point design, whose phases and estimate differ a little from the model's
MARGIN_CODES = 4


# STIMULUS
def restart_specs():
    """One epoch per restart and one from reset: a covering burst, then short bursts (all D = 1)."""
    epoch = [(CODE_COVER, [QPSK])] + [(CODE_FIRST, [QPSK])] * SHORT_BURSTS
    return epoch * (RESTARTS + 1)


def epoch_frames():
    """(covering frame, first short frame, short frames) of each epoch, the first being the one from reset."""
    size = 1 + SHORT_BURSTS
    return [(e * size, e * size + 1, range(e * size + 1, (e + 1) * size)) for e in range(RESTARTS + 1)]


def restart_samples(stimulus):
    """Sample of path 0 at which each COMMAND restart is written, inside a covering payload."""
    schedule = stimulus.schedule
    samples = []
    for cover, _, _ in epoch_frames()[1:]:
        start, _ = payload_span(schedule, burst_position(schedule, cover))
        samples.append(int(stimulus.channel.sample_of_symbol(start + RESTART_INTO_PAYLOAD)))
    return samples


async def write_restarts(dut, bench, registers, samples):
    for sample in samples:
        await wait_for_sample(bench, sample, 4 * sample + 20000, "restart point")
        assert await registers.write(COMMAND, COMMAND_RESTART) == 0, "COMMAND write refused"
        dut._log.info("restart at sample %d", bench.position)


# MODEL
def genie(stimulus):
    if stimulus.genie is None:
        re, im = chm.unpack_samples(stimulus.words)
        stimulus.genie = rx.genie_symbols(re + 1j * im, stimulus.channel, stimulus.schedule.symbol_count() - 20)
    return stimulus.genie


def burst_of(schedule, frame_index):
    position = burst_position(schedule, frame_index)
    return position, schedule.bursts[position][1]


def model_byte_codes(stimulus, frame_index):
    """Reliability code of each payload byte of a frame's only burst, from the model fed the path's own
    samples, with the estimate summed over the UW and header before the payload."""
    schedule = stimulus.schedule
    position, burst = burst_of(schedule, frame_index)
    previous = schedule.bursts[position - 1][1].modulation
    first = schedule.burst_start[position] - LEAD_SYMBOLS
    return rx.payload_byte_reliabilities(genie(stimulus)[first:], previous, burst.modulation, len(burst.payload),
                                         LEAD_SYMBOLS)


def payload_only_byte_codes(stimulus, frame_index, magnitude=8192.0):
    """The same bytes with an estimate that starts at the payload, at the AGC's symbol magnitude. No rule
    of the specification gives these; they show what the case tells apart."""
    schedule = stimulus.schedule
    position, burst = burst_of(schedule, frame_index)
    start, end = payload_span(schedule, position)
    codes = rx.weighted_reliabilities(genie(stimulus)[start:end] * magnitude, [burst.modulation] * (end - start))
    return rx.byte_reliabilities(codes, burst.modulation, len(burst.payload))


# SINGLE PATH
@cocotb.test()
async def first_burst_weight_erasure(dut):
    """30 dB QPSK with DEMAP at 184 (an LLR of 128), from reset and after two COMMAND restarts, each followed
    by bursts of 64 payload symbols. The UW and header fill the estimate, so the first burst after each
    restart is weighted at the path's own 30 dB and keeps the bytes the model keeps (all of them). With the
    neutral weight of 10 dB each of its bytes would be erased and the codeword would fail."""
    seed = SEED + 90
    threshold = 184
    stimulus = make_stimulus(restart_specs(), seed, dict(CHANNEL, esn0_db=30.0),
                             tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    schedule = stimulus.schedule
    errors = []
    checks = {index: sb.FrameCheck(strict=False) for index in range(len(schedule.frames))}
    for epoch, (_, first, frames) in enumerate(epoch_frames()):
        for index in frames:
            codes = model_byte_codes(stimulus, index)
            near = np.flatnonzero(np.abs(codes - threshold) <= MARGIN_CODES)
            if near.size:
                errors.append(f"stimulus: frame {index} has model byte codes {codes[near]} within {MARGIN_CODES} "
                              f"of the threshold {threshold}")
            erased = [int(j) for j in np.flatnonzero(codes < threshold)]
            checks[index] = sb.FrameCheck(True, True, tx.expected_frame(schedule.frames[index], erased_bytes=erased))
            if index == first:
                alternative = payload_only_byte_codes(stimulus, index)
                dut._log.info("epoch %d, frame %d: model byte codes %s, %d erased; with an estimate started at the "
                              "payload %d would be erased", epoch, index, [int(c) for c in codes], len(erased),
                              int(np.sum(alternative < threshold)))
    if errors:
        report(dut, errors)

    async def setup(registers):
        assert await registers.write(DEMAP, threshold) == 0

    bench, registers = await open_bench(dut, CHANNEL["rolloff"], seed=seed, setup=setup)
    bench.load(stimulus.words)
    restarts = cocotb.start_soon(write_restarts(dut, bench, registers, restart_samples(stimulus)))
    last = len(schedule.frames) - 2
    scoreboard, codewords, errors = await finish_stream(dut, bench, registers, stimulus, checks, last,
                                                        quiet_cycles=2000)
    if not restarts.done():
        restarts.cancel()
        errors.append("the restarts were not all written before the samples ran out")
    report(dut, errors)
