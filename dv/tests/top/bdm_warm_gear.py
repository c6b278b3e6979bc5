from dataclasses import dataclass

import cocotb
import numpy as np

from bdm_acquisition import (CODE, ON_CARRIER_RS, PathPoll, bursts_with_start, frequency_error_rs, log_changes,
                             report)
from bdm_bench import (Bench, RegisterAccess, build_paths, decode_report, decoder_counter_errors, log_status,
                       log_summary, make_stimulus)
from bdm_cases import CODE_SHORT, QPSK, configure
from bdm_frames import SLIPPED, TimedScoreboard, log_output_times, reported_bursts
from model.bglmodel import channel as chm
from model.bglmodel import receiver as rx
from model.bglmodel import scoreboard as sb
from model.bglmodel import transaction as tx
from warm_gear_cases import DEAD_GAP, SEEDS

# REGISTERS (interface specification, Registers)
SEARCH = 0x018
STORE = 0x058
PATH_STRIDE = 0x40
PATH_SLIPS = 0x12C
PATH_WARM_ACQS = 0x138

TICK_CYCLES = 40
LOCK_SYMBOLS = 256
BOTH_LOCKS = 0x30
# The interface specification gives no bound on the reported total frequency. The top-level benches
# hold reports to 2e-4 cycles per sample (8e-4 Rs) of the carrier, and so does this one.
REPORT_RS = 8e-4

def stimulus_for(seed, fields):
    rng = np.random.default_rng([seed, 43])
    channel = dict(rolloff=0.20, esn0_db=fields["esn0_db"], frequency=fields["frequency"],
                   clock_ppm=fields["clock_ppm"], phase=float(rng.uniform(-np.pi, np.pi)), timing=fields["timing"],
                   level=400.0)
    state = {}

    def dead_gap(schedule, model):
        first = int(np.ceil(model.sample_of_symbol(fields["block_symbol"])))
        model.add_blockage(first, fields["gap_samples"], zero_noise=True)
        state["gap"] = (first, first + fields["gap_samples"])

    specs = [(CODE, [QPSK] * CODE.depth)] * fields["frames"]
    stimulus = make_stimulus(specs, seed, channel, tail_frames=[(CODE_SHORT, [QPSK, QPSK])], edit_channel=dead_gap)
    return stimulus, state["gap"]


# MODEL DECISIONS
# The block decides with its own carrier and timing estimates, the model with the channel's own, so a
# symbol near a decision boundary can be decided either way. We take the implementation-loss target
# (0.5 dB) as added noise, and a symbol closer to the boundary than its standard deviation as near.
# At 8.5 dB in QPSK that is 0.13 of a clean point's distance to the boundary.
IMPLEMENTATION_LOSS_DB = 0.5


def near_boundary(esn0_db, modulation):
    """Distance to the boundary, as a share of a clean point's, that the allowed loss spans."""
    noise = np.sqrt((10 ** (IMPLEMENTATION_LOSS_DB / 10) - 1) / (2 * 10 ** (esn0_db / 10)))
    return float(noise / np.sin(np.pi / 2 ** tx.bits_per_symbol(modulation)))


@dataclass
class ModelBurst:
    received: bytes  # payload bytes from the model's hard decisions
    symbols: np.ndarray  # first symbol of each payload byte
    margins: np.ndarray  # lowest distance to a decision boundary of each byte's symbols, clean point 1
    near: float  # margin below which a byte may be decided otherwise by the block


def model_bursts(stimulus, frames, esn0_db):
    """Hard decisions on the floating-point model's symbols of the given frames' payloads, taken with the
    channel's own carrier and timing, by (frame index, b)."""
    schedule = stimulus.schedule
    re, im = chm.unpack_samples(stimulus.words)
    r = rx.genie_symbols(re + 1j * im, stimulus.channel, schedule.symbol_count() - 20)
    bursts = {}
    for position, (index, burst) in enumerate(schedule.bursts):
        if index not in frames:
            continue
        modulation = burst.modulation
        width = tx.bits_per_symbol(modulation)
        step = 8 >> width
        start = schedule.burst_start[position] + tx.UW_LENGTH + tx.HEADER_SYMBOLS
        symbols = r[start:start + tx.payload_symbol_count(len(burst.payload), modulation)]

        # The symbols are scaled over the whole stream, dead gap included, so the amplitude is taken
        # again over the payload along the sent points.
        sent = tx.payload_to_k(burst.payload, modulation)
        amplitude = np.mean(np.real(symbols * np.exp(-1j * np.pi / 4 * sent)))

        # nearest point of the modulation and the distance to its sector edge
        angle = np.angle(symbols)
        nearest = np.round(angle / (step * np.pi / 4)).astype(int)
        decided = (nearest * step) % 8
        sector = step * np.pi / 8
        error = np.abs(angle - nearest * step * np.pi / 4)
        margin = np.abs(symbols) * np.sin(sector - error) / (amplitude * np.sin(sector))

        first = [8 * byte // width for byte in range(len(burst.payload))]
        margins = np.array([np.min(margin[8 * byte // width:(8 * byte + 7) // width + 1])
                            for byte in range(len(burst.payload))])
        bursts[(index, burst.header.b)] = ModelBurst(tx.k_to_payload(decided, modulation, len(burst.payload)),
                                                     start + np.array(first), margins,
                                                     near_boundary(esn0_db, modulation))
    return bursts


@dataclass
class Outcome:
    """What one codeword may look like at the output, from the model's decisions."""

    sent: bytes  # the whole codeword
    model: tx.CodewordResult  # decoded from the model's decisions with the lost bursts erased
    received: list  # each byte as the model decides it, None where its burst was lost
    places: list  # (first symbol, margin, near limit) of each byte, None where its burst was lost
    k: int

    def wrong(self, i):
        return self.received[i] is not None and self.received[i] != self.sent[i]

    def near(self, i):
        return self.places[i] is not None and self.places[i][1] < self.places[i][2]

    @property
    def erased(self):
        return sum(value is None for value in self.received)

    def problem(self, cw, p):
        """None when the codeword agrees with the model, else the disagreement. With e byte errors and f
        erasures the decoder must return the sent data when 2 e + f <= p, and otherwise returns a
        codeword or flags a failure (interface specification, Decoded data stream)."""
        n = len(self.sent)
        if cw.erasures < self.erased:
            return f"erasures {cw.erasures}, the lost bursts alone erase {self.erased}"
        if not cw.failed and cw.corrected > p:
            return f"corrected {cw.corrected} beyond p = {p}"

        # The block's own f is its reported count, and its e is at most the model's errors plus the
        # bytes near a boundary that the model decides right.
        worst = 2 * sum(1 for i in range(n) if self.wrong(i) or self.near(i)) + cw.erasures
        if worst <= p:
            if cw.failed:
                # the data bytes of a failed codeword leave as received and show the block's decisions
                differing = [f"{i} (symbol {symbol}, margin {margin:.3f})"
                             for i, symbol, margin in self.received_differences(cw)]
                return (f"flagged failed, the model repairs it with 2 e + f at most {worst} for p = {p}; data bytes "
                        f"received otherwise than the model decides: {', '.join(differing) or 'none'}")
            if cw.data != self.sent[:self.k]:
                return "data differ from those sent, which the model repairs"
            return None

        # with no byte in doubt the block's decode is the model's
        if cw.erasures == self.erased and not any(self.near(i) for i in range(n)):
            if cw.failed != self.model.failed:
                return f"failed {int(cw.failed)}, the model {int(self.model.failed)} with 2 e + f = {worst} for p = {p}"
            if not cw.failed and cw.data != self.model.data:
                return "data differ from the model's decode"
        return None

    def received_differences(self, cw):
        """(codeword byte, first symbol, model margin) of each data byte of a failed codeword, which
        leaves as received, that differs from the model's decision; erased bytes are left out."""
        return [(i, *self.places[i][:2]) for i, got in enumerate(cw.data)
                if self.received[i] is not None and got != self.received[i]]

    def describe(self):
        n = len(self.sent)
        errors = sum(self.wrong(i) for i in range(n))
        right = sum(self.near(i) and not self.wrong(i) for i in range(n))
        wrong = sum(self.near(i) and self.wrong(i) for i in range(n))
        return (f"model: {errors} byte errors, {right} right and {wrong} wrong near a boundary, {self.erased} "
                f"erased, {'failed' if self.model.failed else 'repaired'}")


def model_outcomes(frame, bursts, missing):
    """Outcome of every codeword of a frame with the given bursts lost."""
    code = frame.code
    count = code.codewords
    size = code.payload_bytes
    received = [[None] * code.n for _ in range(count)]
    places = [[None] * code.n for _ in range(count)]
    for b in range(code.depth):
        if b in missing:
            continue
        decided = bursts[b]
        for byte in range(size):
            c, i = tx.frame_position(b * size + byte, count)
            received[c][i] = decided.received[byte]
            places[c][i] = (int(decided.symbols[byte]), float(decided.margins[byte]), decided.near)
    outcomes = []
    for c in range(count):
        sent = bytes(frame.codewords[c])
        erased = [value is None for value in received[c]]
        model = tx.expected_codeword(sent, received[c], erased, code.p, c == 0)
        outcomes.append(Outcome(sent, model, received[c], places[c], code.k))
    return outcomes


def frames_from_model(schedule, packets, frames, bursts):
    """Outcomes of the given frames from the path reports: a frame with a reported burst must be delivered
    whole, with every burst erased that no path reported or that was reported slipped by any path, and
    each codeword as the model's decisions on the other bursts allow; a frame with no reported burst may
    be missing."""
    kept, reported = reported_bursts(packets)
    checks, outcomes = {}, {}
    for index in frames:
        frame = schedule.frames[index]
        if frame.frame_count not in reported:
            checks[index] = sb.FrameCheck(strict=False)
            continue
        missing = {b for b in range(frame.code.depth) if (frame.frame_count, b) not in kept}
        outcomes[index] = model_outcomes(frame, {b: bursts[(index, b)] for b in range(frame.code.depth)}, missing)
        checks[index] = sb.FrameCheck(strict=True, results=[outcome.model for outcome in outcomes[index]])
    return checks, outcomes


class ModelScoreboard(TimedScoreboard):
    """Timed scoreboard that holds the frames after the return to the model's decisions: a codeword that
    may fail or be miscorrected does not keep its frame from being placed."""

    def __init__(self, schedule, checks, outcomes):
        super().__init__(schedule, checks)
        self.outcomes = outcomes

    def compatible(self, index, group):
        outcomes = self.outcomes.get(index)
        if outcomes is None:
            return super().compatible(index, group)
        code = self.schedule.frames[index].code
        if not self.in_time(index, group) or len(group) != code.codewords:
            return None
        if any(len(cw.data) != code.k for cw in group):
            return None
        hits = 0
        for cw, outcome in zip(group, outcomes):
            if cw.failed:
                continue
            if cw.data == outcome.sent[:code.k]:
                hits += 1
            elif outcome.problem(cw, code.p) is not None:
                return None
        # a frame of failed or miscorrected codewords is placed by its time
        return max(hits, 1)

    def check_frame(self, index, group):
        outcomes = self.outcomes.get(index)
        if outcomes is None:
            return super().check_frame(index, group)
        frame = self.schedule.frames[index]
        for c, (cw, outcome) in enumerate(zip(group, outcomes)):
            where = f"frame {index} ({frame.code}) codeword {c}"
            if cw.frame_first != (c == 0):
                self.error(f"{where}: frame_first {int(cw.frame_first)}")
            problem = outcome.problem(cw, frame.code.p)
            if problem is not None:
                self.error(f"{where}: {problem} ({cw.describe()}; {outcome.describe()})")


async def warm_dead_gap(dut, seed, fields=DEAD_GAP):
    paths = build_paths()
    stimulus, (first_sample, return_sample) = stimulus_for(seed, fields)
    schedule = stimulus.schedule
    model = stimulus.channel
    return_symbol = float(model.symbol_time(return_sample))
    carrier = fields["frequency"]
    bursts = bursts_with_start(schedule)
    tail_index = fields["frames"]
    # every burst whose UW starts a lock time after the return must be reported
    after = [(f, b, start) for _, f, b, start, _ in bursts if start >= return_symbol and f < tail_index]
    required = [(f, b, start) for f, b, start in after if start >= return_symbol + LOCK_SYMBOLS]
    touched = sorted({f for f, _, _ in after})
    dut._log.info("seed %d, %d paths: dead from symbol %.1f (sample %d) to %.1f (sample %d); frames %s after it, "
                  "%d bursts with their UW after the return", seed, paths, model.symbol_time(first_sample),
                  first_sample, return_symbol, return_sample, touched, len(after))
    assert required, "stimulus: no burst after the return"
    decisions = model_bursts(stimulus, touched, fields["esn0_db"])

    bench = Bench(dut, seed=seed, data_pause=0.0, report_pause=0.0, tick_cycles=TICK_CYCLES)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, 0.20)
    assert await registers.write(SEARCH, fields["search"]) == 0, "SEARCH write refused"
    assert await registers.write(STORE, fields["store"]) == 0, "STORE write refused"
    poll = PathPoll(bench, registers, paths)
    poller = cocotb.start_soon(poll.run())
    bench.load(stimulus.words)

    await bench.run_until(lambda: bench.position >= first_sample, 4 * first_sample, "dead gap")
    warm_before = [(await registers.read(PATH_WARM_ACQS + PATH_STRIDE * p))[0] for p in range(paths)]
    await bench.drain(3000, int(len(stimulus.words) * 1.2) + 20000)
    poller.cancel()
    codewords = bench.codewords()
    packets = bench.reports()
    checks = {index: sb.FrameCheck(strict=False) for index in range(tail_index + 1) if index not in touched}
    touched_checks, outcomes = frames_from_model(schedule, packets, touched, decisions)
    checks.update(touched_checks)
    scoreboard = ModelScoreboard(schedule, checks, outcomes)
    scoreboard.compare(codewords, tail_index - 1)
    errors = list(scoreboard.errors) + bench.reset_errors
    errors += await decoder_counter_errors(registers, codewords)
    log_summary(dut, scoreboard, stimulus, bench)
    log_output_times(dut, scoreboard)
    for index, group in scoreboard.matched:
        for c, (cw, outcome) in enumerate(zip(group, outcomes.get(index, ()))):
            dut._log.info("frame %d codeword %d: %s; %s", index, c, cw.describe(), outcome.describe())
            if cw.failed:
                for byte, symbol, margin in outcome.received_differences(cw):
                    dut._log.info("  data byte %d (symbols %d to %d) left as %#04x, the model decides %#04x with "
                                  "margin %.3f, sent %#04x", byte, symbol, symbol + 3, cw.data[byte],
                                  outcome.received[byte], margin, outcome.sent[byte])
    await log_status(dut, registers)

    # both locks within 256 symbols of the return, on every path
    rows = poll.rows
    for path in range(paths):
        label = f"path {path}: " if paths > 1 else ""
        log_changes(dut, rows, path, carrier, origin=0)
        own = [row for row in rows if row[1] == path]
        cleared = next((i for i, row in enumerate(own) if row[0] >= first_sample and row[2] & BOTH_LOCKS != BOTH_LOCKS),
                       None)
        locked = None if cleared is None else next(
            (row for row in own[cleared:] if row[0] >= return_sample and row[2] & BOTH_LOCKS == BOTH_LOCKS), None)
        lock_symbols = None if locked is None else (locked[0] - return_sample) / 4
        if lock_symbols is None or lock_symbols > LOCK_SYMBOLS:
            errors.append(f"{label}both locks {lock_symbols} symbols after the return at symbol {return_symbol:.0f}, "
                          f"limit {LOCK_SYMBOLS}")
        else:
            dut._log.info("%sboth locks %.2f symbols after the return", label, lock_symbols)
            # the loop must hold the carrier while both locks are up over the next LOCK_SYMBOLS symbols
            held = [row for row in own if locked[0] <= row[0] < locked[0] + 4 * LOCK_SYMBOLS
                    and row[2] & BOTH_LOCKS == BOTH_LOCKS]
            worst = max(held, key=lambda row: abs(frequency_error_rs(row, carrier)))
            offset = frequency_error_rs(worst, carrier)
            dut._log.info("%sworst total frequency with both locks over %d symbols from the lock: %+.2e Rs off the "
                          "carrier at symbol %.1f", label, LOCK_SYMBOLS, offset, (worst[0] - return_sample) / 4)
            if abs(offset) > ON_CARRIER_RS:
                errors.append(f"{label}both locks held {offset:+.2e} Rs off the carrier "
                              f"{(worst[0] - return_sample) / 4:.1f} symbols after the return, limit {ON_CARRIER_RS}")
        warm_after, _ = await registers.read(PATH_WARM_ACQS + PATH_STRIDE * path)
        if warm_after == warm_before[path]:
            errors.append(f"{label}the return was not a warm acquisition (PATH warm acquisitions {warm_after})")

    # a report for every burst whose UW follows the return, none slipped, each on the carrier
    seen = {}
    for packet in packets:
        fields_read = decode_report(packet)
        if fields_read["kind"] != 0 or fields_read["beats"] != 4:
            continue
        seen.setdefault((fields_read["path"], fields_read["frame_count"], fields_read["b"]), []).append(fields_read)
    for frame_index, b, start in after:
        frame_count = schedule.frames[frame_index].frame_count
        for path in range(paths):
            label = f"path {path} " if paths > 1 else ""
            found = seen.get((path, frame_count, b), [])
            where = f"burst {b} of frame {frame_index} (UW at symbol {start})"
            if not found and (frame_index, b, start) in required:
                errors.append(f"{label}no report for {where}")
            for fields_read in found:
                offset = fields_read["frequency"] * 4 - carrier
                if fields_read["verdict"] == SLIPPED:
                    errors.append(f"{label}{where} reported slipped, total frequency {offset:+.2e} Rs off the carrier")
                if abs(offset) > REPORT_RS:
                    errors.append(f"{label}{where} reported {offset:+.2e} Rs off the carrier, limit {REPORT_RS}")
    slips = [(await registers.read(PATH_SLIPS + PATH_STRIDE * p))[0] for p in range(paths)]
    dut._log.info("PATH slips at the end %s", slips)
    report(dut, errors)


def _register(seed):
    async def test(dut):
        await warm_dead_gap(dut, seed)
    name = f"warm_dead_gap_gear_s{seed}"
    test.__name__ = test.__qualname__ = name
    test.__doc__ = (f"QPSK 8.5 dB at +0.05147 Rs and +15.8 ppm, a dead gap of 11,773 samples from symbol 4,045, "
                    f"seed {seed}: both locks within 256 symbols of the return and on the carrier for 256 symbols from "
                    f"there, no slipped burst after it, and "
                    f"codewords as the model's decisions on the same samples allow.")
    globals()[name] = cocotb.test()(test)


for _seed in SEEDS:
    _register(_seed)
