import json
import os
from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from bgl_sim import BUILD
from path_bench import TOK_UNVERIFIED, PathBench, Stimulus
from path_cocotb import MOD_NAMES, Case, config
from verdict_table import wilson
from model.bglmodel import channel as chm
from model.bglmodel import transaction as tx

BPSK, QPSK, PSK8 = tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_8PSK
RESULTS = BUILD / "verdict_threshold"
VERDICT_FIELDS = {BPSK: "verdict_bpsk", QPSK: "verdict_qpsk", PSK8: "verdict_8psk"}
SEED = int(os.environ.get("BGL_VERDICT_SEED", "1"))

# one D = 1 code per modulation, 256 payload symbols each
CODES = {BPSK: tx.Code(32, 8, 1, 1), QPSK: tx.Code(64, 16, 1, 1), PSK8: tx.Code(96, 16, 1, 1)}
M_ACQ_LOG2 = {BPSK: 2, QPSK: 2, PSK8: 3}

PAIRS = 400  # measured bursts, every other one slipped
WARM_UP_SYMBOLS = 4000
QUALITY_SYMBOLS = 64
PAYLOAD_TAP = 16  # frame sync reads the payload this many symbols behind its input
UW_LEAD = 24  # the gap starts this far into the next UW, so no payload symbol is tagged
GAP_SYMBOLS = 120  # well under GAP, so the path resumes without a restart
SLIP_SPAN = (4, 60)  # slip this many payload symbols before the end


# STIMULUS
def pair_specs(modulation, pairs):
    warm = -(-WARM_UP_SYMBOLS // (tx.UW_LENGTH + tx.HEADER_SYMBOLS + 256))
    return [(CODES[modulation], [modulation]) for _ in range(warm + 2 * pairs + 2)], warm


def make_stimulus(modulation, esn0_db, seed, pairs):
    """Measured bursts at warm + 2 i, each followed by a burst whose UW and header fall in a quiet gap;
    every odd pair has a carrier phase step of 2 pi / M in the measured burst's last symbols."""
    specs, warm = pair_specs(modulation, pairs)
    rng = np.random.default_rng(seed)
    schedule = tx.build_schedule(specs, rng)
    channel = chm.Channel(seed=seed, rolloff=0.20, esn0_db=esn0_db, frequency=0.05, clock_ppm=50.0,
                          phase=0.3 + seed, timing=0.37, level=400.0)
    step = 2 * np.pi / (2 << modulation)
    plan = {}
    for pair in range(pairs):
        measured = warm + 2 * pair
        start = schedule.burst_start[measured] + tx.UW_LENGTH + tx.HEADER_SYMBOLS
        end = start + tx.payload_symbol_count(CODES[modulation].payload_bytes, modulation)
        slipped = pair % 2 == 1
        if slipped:
            symbol = end - int(rng.integers(*SLIP_SPAN))
            channel.add_slip(channel.sample_of_symbol(symbol), step if rng.random() < 0.5 else -step)
        uw = schedule.burst_start[measured + 1]
        first = int(channel.sample_of_symbol(uw + UW_LEAD))
        back = int(channel.sample_of_symbol(uw + UW_LEAD + GAP_SYMBOLS))
        channel.add_blockage(first, back - first, zero_noise=True)
        frame = schedule.frames[schedule.bursts[measured][0]]
        plan[frame.frame_count & 0xFFF] = slipped
    x = channel.run(tx.k_to_complex(schedule.symbols_k()))
    re, im, clipped = chm.quantize(x)
    return Stimulus(schedule, channel, re, im, clipped), plan


# BENCH
class VerdictBench(PathBench):
    """The path bench's drive, with a monitor of frame sync's quality rule only.

    The monitor keeps its own copy of the delay line from frame sync's input to the payload tap, so
    that every payload symbol's quality code is known, not only its compare with VERDICT. The copy is
    checked against the compare on every symbol."""

    def __init__(self, dut, stimulus, cfg, seed):
        super().__init__(dut, stimulus, cfg, seed=seed)
        self.line = deque(maxlen=PAYLOAD_TAP)
        self.codes = []  # quality of the open payload's unblocked symbols, -1 where not valid
        self.ended = {}  # frame counter -> (lowest code over the last symbols, quality_ok_o)
        self.verdicts = []  # (frame counter, lowest code, kind, given at a restart, rule)
        self.mismatches = []
        self.lock_falls = []  # samples accepted when the carrier lock detector fell

    def threshold(self, modulation):
        return self.config["frame"][VERDICT_FIELDS[modulation]]

    def lowest(self):
        last = self.codes[-QUALITY_SYMBOLS:]
        return min(last) if last else -1

    async def _monitor(self):  # replaces the path bench's monitor
        frame_sync = self.dut.u_frame_sync
        payload = frame_sync.u_frame_payload
        lock = frame_sync.u_frame_lock
        lock_was = 0
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()

            # burst end, with the rule as the payload unit gives it
            if int(payload.done_o.value):
                token = self.token_layout.unpack(int(payload.token_o.value))
                self.ended[token["desc"]["frame_count"]] = (self.lowest(), int(payload.quality_ok_o.value))

            # payload symbols at the tap
            if int(payload.start_valid_i.value):
                self.codes = []
            elif int(payload.symbol_take.value) and not int(payload.symbol_blocked_i.value):
                valid, code, modulation = self.line[-1]
                self.codes.append(code if valid else -1)
                expected = int(valid and code >= self.threshold(modulation))
                if expected != int(payload.symbol_quality_i.value):
                    self.mismatches.append(f"sample {self.position}: code {code} valid {valid}, compare "
                                           f"{int(payload.symbol_quality_i.value)}")

            # verdicts by the quality rule
            if int(lock.verdict_valid_o.value) and (int(lock.blocked_verdict.value)
                                                    or int(lock.restart_verdict.value)):
                token = self.token_layout.unpack(int(lock.verdict_o.value))
                frame_count = token["desc"]["frame_count"]
                lowest, rule = self.ended.get(frame_count, (None, None))
                self.verdicts.append((frame_count, lowest, token["kind"], int(lock.restart_verdict.value), rule))

            lock_now = int(self.dut.crec_acq_lock.value)
            if lock_was and not lock_now:
                self.lock_falls.append(self.position)
            lock_was = lock_now

            if int(frame_sync.symbol_valid_i.value):
                symbol = self.demap_layout.unpack(int(frame_sync.in_symbol_q.value))
                self.line.appendleft((symbol["quality_valid"], symbol["quality"], symbol["modulation"]))


async def measure(dut, modulation, esn0_db, name):
    seed = SEED
    stimulus, plan = make_stimulus(modulation, esn0_db, seed, PAIRS)
    case = Case(name, modulation, 0.05, 50.0, esn0_db=esn0_db, m_acq_log2=M_ACQ_LOG2[modulation], seed=seed)
    bench = VerdictBench(dut, stimulus, config(case), seed)
    await bench.start()
    await bench.run(int(len(stimulus.re) * 1.2) + 20000)

    errors = list(bench.mismatches[:5])
    clean, slipped, other = [], [], []
    for frame_count, lowest, kind, at_restart, rule in bench.verdicts:
        if frame_count not in plan or at_restart:
            other.append((frame_count, kind, at_restart))
            continue
        if lowest is None:
            errors.append(f"frame {frame_count}: verdict with no payload end seen")
            continue
        threshold = bench.threshold(modulation)
        expected = lowest >= threshold
        if (kind == TOK_UNVERIFIED) != expected or rule != expected:
            errors.append(f"frame {frame_count}: lowest code {lowest}, VERDICT {threshold}, rule {rule}, "
                          f"verdict kind {kind}")
        (slipped if plan[frame_count] else clean).append(
            dict(lowest=lowest, unverified=int(kind == TOK_UNVERIFIED)))

    result = dict(modulation=MOD_NAMES[modulation], esn0_db=esn0_db, seed=seed, pairs=PAIRS,
                  threshold=bench.threshold(modulation), clean=clean, slipped=slipped, other=len(other))
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / f"{name}.json").write_text(json.dumps(result))
    for label, runs in (("clean", clean), ("slipped", slipped)):
        hits = sum(run["unverified"] for run in runs)
        low, high = wilson(hits, len(runs))
        dut._log.info("%s %.1f dB %s: %d of %d unverified at VERDICT %d (95 %% interval %.3f to %.3f)",
                      MOD_NAMES[modulation], esn0_db, label, hits, len(runs), bench.threshold(modulation), low, high)
    dut._log.info("%d quality-rule verdicts outside the plan (restart or unplanned): %s", len(other), other[:10])

    # too few measured bursts leave the share undecided
    planned = PAIRS // 2
    for label, runs in (("clean", clean), ("slipped", slipped)):
        if len(runs) < 0.9 * planned:
            errors.append(f"{label}: {len(runs)} blocked-UW verdicts of {planned} planned bursts")
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


LOCK_PAIRS = 40


async def lock_over_gaps(dut, modulation, esn0_db):
    """Blocked UWs in traffic, as in measure(), with the carrier lock detector watched from the first
    measured burst on: it must never fall, and every measured burst must get its blocked-UW verdict."""
    seed = SEED
    stimulus, plan = make_stimulus(modulation, esn0_db, seed, LOCK_PAIRS)
    case = Case("lock", modulation, 0.05, 50.0, esn0_db=esn0_db, m_acq_log2=M_ACQ_LOG2[modulation], seed=seed)
    bench = VerdictBench(dut, stimulus, config(case), seed)
    await bench.start()
    await bench.run(int(len(stimulus.re) * 1.2) + 20000)

    _, warm = pair_specs(modulation, LOCK_PAIRS)
    first = int(stimulus.channel.sample_of_symbol(stimulus.schedule.burst_start[warm]))
    falls = [sample for sample in bench.lock_falls if sample >= first]
    judged = {frame_count for frame_count, _, _, at_restart, _ in bench.verdicts
              if frame_count in plan and not at_restart}
    dut._log.info("%s %.1f dB: %d carrier lock falls over %d blocked UWs (samples %s), %d of %d measured "
                  "bursts with a blocked-UW verdict", MOD_NAMES[modulation], esn0_db, len(falls), LOCK_PAIRS,
                  falls[:10], len(judged), len(plan))

    errors = list(bench.mismatches[:5])
    if falls:
        errors.append(f"carrier lock fell {len(falls)} times after the first measured burst")
    if len(judged) != len(plan):
        errors.append(f"{len(plan) - len(judged)} of {len(plan)} measured bursts without a blocked-UW verdict")
    for text in errors:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def lock_blocked_uw_bpsk_6db(dut):
    await lock_over_gaps(dut, BPSK, 6.0)


@cocotb.test()
async def lock_blocked_uw_qpsk_8p5db(dut):
    await lock_over_gaps(dut, QPSK, 8.5)


@cocotb.test()
async def verdict_bpsk_6db(dut):
    await measure(dut, BPSK, 6.0, "verdict_bpsk_6db")


@cocotb.test()
async def verdict_bpsk_3db(dut):
    await measure(dut, BPSK, 3.0, "verdict_bpsk_3db")


@cocotb.test()
async def verdict_qpsk_8p5db(dut):
    await measure(dut, QPSK, 8.5, "verdict_qpsk_8p5db")


@cocotb.test()
async def verdict_qpsk_5p5db(dut):
    await measure(dut, QPSK, 5.5, "verdict_qpsk_5p5db")


@cocotb.test()
async def verdict_8psk_14db(dut):
    await measure(dut, PSK8, 14.0, "verdict_8psk_14db")


@cocotb.test()
async def verdict_8psk_11db(dut):
    await measure(dut, PSK8, 11.0, "verdict_8psk_11db")
