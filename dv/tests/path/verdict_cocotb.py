import json
import os
from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from bgl_sim import BUILD
from path_bench import TOK_BYTE, TOK_UNVERIFIED, TOKEN_NAMES, PathBench, Stimulus
from path_cocotb import MOD_NAMES, Case, config
from verdict_table import wilson
from model.bglmodel import channel as chm
from model.bglmodel import transaction as tx

BPSK, QPSK, PSK8 = tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_8PSK
RESULTS = BUILD / os.environ.get("BGL_VERDICT_RESULTS", "verdict_threshold")
VERDICT_FIELDS = {BPSK: "verdict_bpsk", QPSK: "verdict_qpsk", PSK8: "verdict_8psk"}
SEED = int(os.environ.get("BGL_VERDICT_SEED", "1"))
EXACT_STEPS = os.environ.get("BGL_VERDICT_EXACT", "0") == "1"  # the steps of exactly 2 pi / M that came first

# one D = 1 code per modulation, 256 payload symbols each
CODES = {BPSK: tx.Code(32, 8, 1, 1), QPSK: tx.Code(64, 16, 1, 1), PSK8: tx.Code(96, 16, 1, 1)}
M_ACQ_LOG2 = {BPSK: 2, QPSK: 2, PSK8: 3}

PAIRS = int(os.environ.get("BGL_VERDICT_PAIRS", "400"))  # measured bursts, every other one slipped
WARM_UP_SYMBOLS = 4000
QUALITY_SYMBOLS = 64
PAYLOAD_TAP = 16  # frame sync reads the payload this many symbols behind its input
UW_LEAD = 24  # the gap starts this far into the next UW, so no payload symbol is tagged
GAP_SYMBOLS = 120  # well under GAP, so the path resumes without a restart
STEP_PAST = 0.25  # the step is (1 + STEP_PAST) pi / M, so the loop pulls the wrong way
STEP_SPAN = (128, 240)  # step this many payload symbols before the end, so the loop has pulled
SLIP_SPAN = (4, 60)  # exact 2 pi / M steps this many payload symbols before the end
SETTLE_BURSTS = 1
TRUTH_SYMBOLS = 32  # the rotation against the sent symbols is taken over the payload's last symbols
WALK_WIDTH = 30  # walk units, 2 pi = 2**30
WALK_MASK = (1 << WALK_WIDTH) - 1
PAYLOAD_WAIT = 1  # payload unit state before its first symbol


def signed30(value):
    value &= WALK_MASK
    return value - ((value >> (WALK_WIDTH - 1)) << WALK_WIDTH)


def signed32(value):
    return value - ((value >> 31) << 32)


# STIMULUS
def pair_specs(modulation, pairs, period=2):
    warm = -(-WARM_UP_SYMBOLS // (tx.UW_LENGTH + tx.HEADER_SYMBOLS + 256))
    return [(CODES[modulation], [modulation]) for _ in range(warm + period * pairs + 2)], warm


def make_stimulus(modulation, esn0_db, seed, pairs, loop_slips=True):
    """Measured bursts, each followed by a burst whose UW and header fall in a quiet gap.

    Every odd pair has a carrier phase step in the measured burst's payload: a little past pi / M, so
    that the loop settles 2 pi / M away from the signal, or with loop_slips False exactly 2 pi / M in
    the last symbols, which the loop does not follow. After a loop slip the integrator takes over a
    thousand symbols to settle, so those pairs are followed by SETTLE_BURSTS plain bursts."""
    period = 2 + (SETTLE_BURSTS if loop_slips else 0)
    specs, warm = pair_specs(modulation, pairs, period)
    rng = np.random.default_rng(seed)
    schedule = tx.build_schedule(specs, rng)
    channel = chm.Channel(seed=seed, rolloff=0.20, esn0_db=esn0_db, frequency=0.05, clock_ppm=50.0,
                          phase=0.3 + seed, timing=0.37, level=400.0)
    if loop_slips:
        step, span = (1 + STEP_PAST) * np.pi / (2 << modulation), STEP_SPAN
    else:
        step, span = 2 * np.pi / (2 << modulation), SLIP_SPAN
    plan, bursts = {}, {}
    for pair in range(pairs):
        measured = warm + period * pair
        start = schedule.burst_start[measured] + tx.UW_LENGTH + tx.HEADER_SYMBOLS
        end = start + tx.payload_symbol_count(CODES[modulation].payload_bytes, modulation)
        slipped = 0  # symbols from the step to the payload's end, 0 for none
        if pair % 2 == 1:
            slipped = int(rng.integers(*span))
            channel.add_slip(channel.sample_of_symbol(end - slipped), step if rng.random() < 0.5 else -step)
        uw = schedule.burst_start[measured + 1]
        first = int(channel.sample_of_symbol(uw + UW_LEAD))
        back = int(channel.sample_of_symbol(uw + UW_LEAD + GAP_SYMBOLS))
        channel.add_blockage(first, back - first, zero_noise=True)
        frame = schedule.frames[schedule.bursts[measured][0]]
        plan[frame.frame_count & 0xFFF] = slipped
        bursts[frame.frame_count & 0xFFF] = start
    x = channel.run(tx.k_to_complex(schedule.symbols_k()))
    re, im, clipped = chm.quantize(x)
    return Stimulus(schedule, channel, re, im, clipped), plan, bursts


# BENCH
class VerdictBench(PathBench):
    """The path bench's drive, with a monitor of frame sync's blocked-UW rule only.

    The monitor keeps its own copy of the delay line from frame sync's input to the payload tap, so
    that every payload symbol's quality code is known, not only its compare with VERDICT. The copy is
    checked against the compare on every symbol. It also follows the carrier loop's NCO phase and
    integrator and forms the walk of every payload as the specification states it, which is checked
    against the payload unit's walk result."""

    def __init__(self, dut, stimulus, cfg, seed, payloads=None):
        super().__init__(dut, stimulus, cfg, seed=seed)
        self.payloads = payloads or {}  # frame counter -> first payload symbol of a measured burst
        self.sent = stimulus.schedule.symbols_k()
        self.burst_layout = self.pkg.layout("burst_desc_t")
        self.line = deque(maxlen=PAYLOAD_TAP)
        self.loop = {}  # sequence number -> (NCO phase, integrator) the carrier loop used for that symbol
        self.walk = dict(phase=0, rate=0, line=0, value=0)  # the walk registers as specified
        self.open = None  # frame counter and (sequence number, corrected phase, blocked) of the payload
        self.walks = {}  # frame counter -> loop walks and sent-symbol rotation of a measured burst
        self.log = []  # (sample, text) of frame sync's tokens and events
        self.codes = []  # quality of the open payload's unblocked symbols, -1 where not valid
        self.ended = {}  # frame counter -> (lowest code over the last symbols, quality_ok_o, walk, walk_ok_o)
        self.verdicts = []  # (frame counter, what self.ended holds for it, kind, given at a restart)
        self.mismatches = []
        self.lock_falls = []  # samples accepted when the carrier lock detector fell

    def threshold(self, modulation):
        return self.config["frame"][VERDICT_FIELDS[modulation]]

    def walk_limit(self, modulation):
        """Largest walk of an unverified burst in 2**30 units, or None with the check off."""
        field = self.config["frame"]["verdict_walk"]
        return field << (WALK_WIDTH - 9 - min(modulation, PSK8)) if field else None

    def walk_passes(self, walk, modulation):
        limit = self.walk_limit(modulation)
        return limit is None or abs(walk) < limit

    def lowest(self):
        last = self.codes[-QUALITY_SYMBOLS:]
        return min(last) if last else -1

    def close_payload(self, walk, modulation):
        """Loop walks over a measured payload and its rotation against the sent symbols."""
        if self.open is None:
            return
        frame_count, symbols = self.open
        self.open = None
        if frame_count not in self.payloads or not symbols:
            return
        m = 2 << min(modulation, PSK8)
        first = self.payloads[frame_count]

        # rotation of the corrected phase against the sent symbols over the last unblocked symbols
        offsets = [phase / 65536 * 2 * np.pi - self.sent[first + j] * np.pi / 4
                   for j, (_, phase, blocked) in enumerate(symbols) if not blocked][-TRUTH_SYMBOLS:]
        offset = float(np.angle(np.mean(np.exp(1j * np.array(offsets))))) if offsets else 0.0
        rotation = int(round(offset / (2 * np.pi / m))) % m

        # NCO phase over exactly the payload's symbols, against the line of the integrator at its
        # first symbol or at its last
        def exact(line):
            start, end = symbols[0][0], symbols[-1][0]
            if start not in self.loop or end not in self.loop:
                return None
            (nco_start, integrator_start), (nco_end, integrator_end) = self.loop[start], self.loop[end]
            rate = integrator_start if line == "start" else integrator_end
            return signed30(nco_end - nco_start - ((end - start) & 0xFFFF) * rate) / (1 << WALK_WIDTH) * m

        errors = [((phase + 0x8000 // m) % (0x10000 // m)) - 0x8000 // m for _, phase, blocked in symbols
                  if not blocked]
        self.walks[frame_count] = dict(
            rotation=rotation, offset=offset / (2 * np.pi / m), walk=walk / (1 << WALK_WIDTH) * m,
            walk_payload=exact("start"), walk_end_line=exact("end"),
            error_sign=sum(np.sign(errors)) / max(len(errors), 1))

    def story(self, frame_count):
        """Frame sync's tokens and events from the measured burst's UW to the burst after the next."""
        first = self.payloads[frame_count] - tx.UW_LENGTH - tx.HEADER_SYMBOLS
        channel = self.stimulus.channel
        low = channel.sample_of_symbol(first - 32)
        high = channel.sample_of_symbol(first + 3 * (tx.UW_LENGTH + tx.HEADER_SYMBOLS + 256))
        return [f"{(sample - low) / 4:.0f}:{text}" for sample, text in self.log if low <= sample <= high]

    def step_walk(self, payload, carrier, first_take):
        """The walk registers of the payload unit for one cycle; returns the walk held in this cycle."""
        walk = self.walk
        phase = int(carrier.nco_rounded_q.value)
        rate = int(carrier.integrator_q.value) & WALK_MASK
        update = int(carrier.crec_demap_valid_o.value)
        held = walk["value"]
        walk["value"] = signed30((((phase - walk["phase"]) & 0xFFFF) << (WALK_WIDTH - 16)) - walk["line"])
        if first_take:
            walk.update(phase=phase, rate=rate, line=rate if update else 0)
        elif update:
            walk["line"] = (walk["line"] + walk["rate"]) & WALK_MASK
        return held

    async def _monitor(self):  # replaces the path bench's monitor
        frame_sync = self.dut.u_frame_sync
        payload = frame_sync.u_frame_payload
        lock = frame_sync.u_frame_lock
        carrier = self.dut.u_carrier_rec
        lock_was = 0
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()

            # carrier loop state of each symbol leaving carrier recovery
            if int(carrier.crec_demap_valid_o.value):
                seq = int(carrier.crec_demap_symbol_o.value) >> (self.carrier_layout.width - 16)
                self.loop[seq] = (int(carrier.nco_q.value), signed32(int(carrier.integrator_q.value)))
            take = int(payload.symbol_take.value)
            walk = self.step_walk(payload, carrier, take and int(payload.state_q.value) == PAYLOAD_WAIT)

            # burst end, with both rules as the payload unit gives them
            if int(payload.done_o.value):
                token = self.token_layout.unpack(int(payload.token_o.value))
                frame_count = token["desc"]["frame_count"]
                modulation = token["desc"]["modulation"]
                walk_ok = int(payload.walk_ok_o.value)
                if walk_ok != int(self.walk_passes(walk, modulation)):
                    self.mismatches.append(f"sample {self.position}: frame {frame_count} walk {walk}, limit "
                                           f"{self.walk_limit(modulation)}, walk_ok_o {walk_ok}")
                self.ended[frame_count] = (self.lowest(), int(payload.quality_ok_o.value), walk, walk_ok)
                self.close_payload(walk, modulation)

            # payload symbols at the tap
            if int(payload.start_valid_i.value):
                self.codes = []
                desc = self.burst_layout.unpack(int(payload.start_desc_i.value))
                self.open = (desc["frame_count"], [])
            elif take and self.open is not None:
                self.open[1].append((int(payload.symbol_seq_i.value), self.line[-1][3],
                                     int(payload.symbol_blocked_i.value)))
            if take and not int(payload.symbol_blocked_i.value) and not int(payload.start_valid_i.value):
                valid, code, modulation, _ = self.line[-1]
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
                ended = self.ended.get(frame_count, (None, None, None, None))
                self.verdicts.append((frame_count, ended, token["kind"], int(lock.restart_verdict.value)))

            # tokens and events for the story of a burst
            if int(frame_sync.fs_tok_valid_o.value):
                token = self.token_layout.unpack(int(frame_sync.fs_tok_o.value))
                if token["kind"] != TOK_BYTE:
                    self.log.append((self.position, f"{TOKEN_NAMES[token['kind']]} {token['desc']['frame_count']}"))
            events = int(frame_sync.fs_stat_events_o.value)
            if events:
                names = [name for name, bit in (("uw_miss", 7), ("header_fail", 6), ("slip", 5))
                         if events >> bit & 1]
                if names:
                    self.log.append((self.position, "+".join(names)))
            if int(frame_sync.acq_fs_restart_i.value):
                self.log.append((self.position, "restart"))
            locked = int(frame_sync.fs_acq_locked_o.value)
            if locked != getattr(self, "_locked", 0):
                self.log.append((self.position, "frame lock" if locked else "frame hunt"))
                self._locked = locked

            lock_now = int(self.dut.crec_acq_lock.value)
            if lock_was and not lock_now:
                self.lock_falls.append(self.position)
                self.log.append((self.position, "carrier lock fell"))
            lock_was = lock_now

            if int(frame_sync.symbol_valid_i.value):
                symbol = self.demap_layout.unpack(int(frame_sync.in_symbol_q.value))
                self.line.appendleft((symbol["quality_valid"], symbol["quality"], symbol["modulation"],
                                      symbol["phase"]))


async def measure(dut, modulation, esn0_db, name):
    seed = SEED
    stimulus, plan, payloads = make_stimulus(modulation, esn0_db, seed, PAIRS, loop_slips=not EXACT_STEPS)
    case = Case(name, modulation, 0.05, 50.0, esn0_db=esn0_db, m_acq_log2=M_ACQ_LOG2[modulation], seed=seed)
    bench = VerdictBench(dut, stimulus, config(case), seed, payloads)
    await bench.start()
    await bench.run(int(len(stimulus.re) * 1.2) + 20000)

    errors = list(bench.mismatches[:5])
    clean, slipped, other = [], [], []
    judged = set()
    for frame_count, (lowest, quality_ok, walk, walk_ok), kind, at_restart in bench.verdicts:
        if frame_count not in plan or at_restart:
            other.append((frame_count, kind, at_restart))
            continue
        if lowest is None:
            errors.append(f"frame {frame_count}: verdict with no payload end seen")
            continue
        quality = lowest >= bench.threshold(modulation)
        passes = bench.walk_passes(walk, modulation)
        if (kind == TOK_UNVERIFIED) != (quality and passes) or quality_ok != quality:
            errors.append(f"frame {frame_count}: lowest code {lowest}, VERDICT {bench.threshold(modulation)}, "
                          f"quality_ok_o {quality_ok}, walk {walk} (walk_ok_o {walk_ok}), verdict kind {kind}")
        judged.add(frame_count)
        run = dict(frame=frame_count, stepped=int(plan[frame_count] > 0), step_before_end=plan[frame_count],
                   lowest=lowest, quality=int(quality), unverified=int(kind == TOK_UNVERIFIED),
                   **bench.walks.get(frame_count, {}))
        (slipped if plan[frame_count] else clean).append(run)

    # what each measured burst without a blocked-UW verdict got instead
    unjudged = sorted(set(plan) - judged)
    stories = {frame_count: bench.story(frame_count) for frame_count in unjudged}

    result = dict(modulation=MOD_NAMES[modulation], esn0_db=esn0_db, seed=seed, pairs=PAIRS,
                  threshold=bench.threshold(modulation), walk_field=bench.config["frame"]["verdict_walk"],
                  step_past=STEP_PAST, clean=clean, slipped=slipped,
                  other=len(other), unjudged=stories)
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / f"{name}.json").write_text(json.dumps(result))
    for label, group in (("stepped", slipped), ("unstepped", clean)):
        for truth in (0, 1):
            picked = [run for run in group if (run.get("rotation", 0) != 0) == truth]
            hits = sum(run["unverified"] for run in picked)
            walks = sorted(abs(run["walk"]) for run in picked if run.get("walk") is not None)
            dut._log.info("%s %.1f dB %s, %s in truth: %d of %d unverified at VERDICT %d, |walk| min %s "
                          "max %s", MOD_NAMES[modulation], esn0_db, label, "slipped" if truth else "clean",
                          hits, len(picked), bench.threshold(modulation), f"{walks[0]:.3f}" if walks else "-",
                          f"{walks[-1]:.3f}" if walks else "-")
    dut._log.info("%d quality-rule verdicts outside the plan (restart or unplanned): %s", len(other), other[:10])
    for frame_count, story in list(stories.items())[:40]:
        dut._log.info("frame %d without a blocked-UW verdict: %s", frame_count, story)

    # too few measured bursts leave the share undecided
    planned = PAIRS // 2
    for label, group in (("clean", clean), ("slipped", slipped)):
        if len(group) < 0.9 * planned:
            errors.append(f"{label}: {len(group)} blocked-UW verdicts of {planned} planned bursts")
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


LOCK_PAIRS = 40


async def lock_over_gaps(dut, modulation, esn0_db):
    """Blocked UWs in traffic, as in measure(), with the carrier lock detector watched from the first
    measured burst on: it must never fall, and every measured burst must get its blocked-UW verdict."""
    seed = SEED
    stimulus, plan, _ = make_stimulus(modulation, esn0_db, seed, LOCK_PAIRS, loop_slips=False)
    case = Case("lock", modulation, 0.05, 50.0, esn0_db=esn0_db, m_acq_log2=M_ACQ_LOG2[modulation], seed=seed)
    bench = VerdictBench(dut, stimulus, config(case), seed)
    await bench.start()
    await bench.run(int(len(stimulus.re) * 1.2) + 20000)

    _, warm = pair_specs(modulation, LOCK_PAIRS)
    first = int(stimulus.channel.sample_of_symbol(stimulus.schedule.burst_start[warm]))
    falls = [sample for sample in bench.lock_falls if sample >= first]
    judged = {frame_count for frame_count, _, _, at_restart in bench.verdicts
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
