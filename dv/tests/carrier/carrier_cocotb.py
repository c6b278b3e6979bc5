"""cocotb tests of bgl_carrier_rec and bgl_demapper fed with symbol streams."""

from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from scipy.stats import norm

import carrier_model as cm
from model.bglmodel.channel import Channel
from model.bglmodel.receiver import matched_filter

LATENCY = 18  # cycles from a symbol valid to its demapped symbol
ESN0_LATENCY = 45  # cycles from the demapper input of the next section's first symbol
LOCK_LIMIT = 256  # symbols from a reseed to carrier lock
FRESH_ENTRY_BOUND_FCW = 38_400  # STORE_ERROR frequency error at reset, the bound of an entry of age 0
LOCK_THRESHOLD = 0x2000  # mean cos(M * error) of 0.25, Q1.15
LOCK_ENTER = 1  # register reset values
LOCK_LEAVE = 8
AMPLITUDE = 8000
UW_LENGTH = 64
MIN_SPACING = 3

SYMBOL_FIELDS = [("seq", 16), ("blocked", 1), ("im", 16), ("re", 16)]
DESC_FIELDS = [("start_seq", 16), ("section", 2), ("modulation", 2), ("rotation", 3), ("confirm", 1)]
CREC_FIELDS = [("seq", 16), ("blocked", 1), ("unconfirmed", 1), ("section", 2), ("modulation", 2),
               ("phase", 16), ("magnitude", 16)]
DEMAP_FIELDS = [("seq", 16), ("blocked", 1), ("erased", 1), ("section", 2), ("modulation", 2),
                ("bits", 3), ("reliability", 8), ("quality", 8), ("quality_valid", 1), ("phase", 16),
                ("magnitude", 16)]
CARRIER_CFG_FIELDS = [("acq_kp_mantissa", 4), ("acq_kp_shift", 5), ("acq_ki_mantissa", 4),
                      ("acq_ki_shift", 5), ("track_kp_mantissa", 4), ("track_kp_shift", 5),
                      ("track_ki_mantissa", 4), ("track_ki_shift", 5), ("seed_log2", 5),
                      ("lock_threshold", 16), ("lock_enter", 4), ("lock_leave", 4)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# ---------------------------------------------------------------------------
# BENCH
# ---------------------------------------------------------------------------
CLOCKS = []  # one clock per simulation, however many benches a test starts

@dataclass
class Stream:
    """Symbols and the control actions taken just before given symbols enter."""
    re: np.ndarray
    im: np.ndarray
    blocked: np.ndarray = None
    actions: dict = field(default_factory=dict)  # symbol index -> list of (kind, value)

    def __post_init__(self):
        if self.blocked is None:
            self.blocked = np.zeros(len(self.re), bool)

    def at(self, index, kind, value=None):
        self.actions.setdefault(index, []).append((kind, value))


@dataclass
class Record:
    crec: list = field(default_factory=list)
    demap: list = field(default_factory=list)
    esn0: list = field(default_factory=list)
    input_cycle: dict = field(default_factory=dict)
    restarts: list = field(default_factory=list)  # cycles of the reseed pulses
    saturations: int = 0


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.seq = 0
        self.record = Record()
        self.windows = None  # (cycle, above, lock before, steady before) per lock window when watched
        self.lock_trace = None  # (cycle, lock) at every change when watched
        self.hold_trace = None  # (cycle, reseed, seed jump, frame sync hold) per cycle when watched

    async def start(self, gains=None, seed_log2=5, erase_threshold=0, lock_threshold=LOCK_THRESHOLD,
                    start_seq=0, lock_enter=LOCK_ENTER, lock_leave=LOCK_LEAVE):
        dut = self.dut
        dut.rst_ni.value = 0
        gains = gains or cm.DESIGN_GAINS
        cfg = {"seed_log2": seed_log2, "lock_threshold": lock_threshold, "lock_enter": lock_enter,
               "lock_leave": lock_leave}
        for name, (mantissa, shift) in gains.items():
            cfg[f"{name}_mantissa"] = mantissa
            cfg[f"{name}_shift"] = shift
        dut.carrier_cfg_i.value = pack(CARRIER_CFG_FIELDS, cfg)
        dut.demap_cfg_i.value = erase_threshold
        self.idle_inputs()
        dut.gear_i.value = 0
        dut.hold_i.value = 0
        dut.m_hunt_i.value = cm.MOD_QPSK
        dut.seed_warm_i.value = 0
        dut.rate_bound_i.value = 0
        if not CLOCKS:
            CLOCKS.append(cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start()))
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.seq = start_seq

    def idle_inputs(self):
        dut = self.dut
        dut.symbol_valid_i.value = 0
        dut.symbol_i.value = 0
        dut.desc_valid_i.value = 0
        dut.desc_i.value = 0
        dut.reseed_i.value = 0
        dut.step_valid_i.value = 0
        dut.step_i.value = 0

    def watch_lock(self):
        self.windows = []
        self.lock_trace = []

    def watch_hold(self):
        self.hold_trace = []

    def sample(self):
        dut = self.dut
        record = self.record
        if self.windows is not None:
            detector = dut.u_carrier_rec.u_seed.u_lock
            lock = int(detector.lock_q.value)
            if int(detector.window_done.value):
                self.windows.append((self.cycle, int(detector.above.value), lock, int(dut.lock_steady_o.value)))
            if not self.lock_trace or self.lock_trace[-1][1] != lock:
                self.lock_trace.append((self.cycle, lock))
        if self.hold_trace is not None:
            carrier_rec = dut.u_carrier_rec
            self.hold_trace.append((self.cycle, int(dut.reseed_i.value), int(carrier_rec.seed_apply.value),
                                    int(carrier_rec.crec_fs_hold_o.value)))
        if int(dut.crec_valid_o.value):
            values = unpack(CREC_FIELDS, int(dut.crec_symbol_o.value))
            values["lock"] = int(dut.lock_o.value)
            values["integrator"] = signed(int(dut.integrator_o.value), 32)
            values["cycle"] = self.cycle
            record.crec.append(values)
        if int(dut.demap_valid_o.value):
            values = unpack(DEMAP_FIELDS, int(dut.demap_symbol_o.value))
            values["cycle"] = self.cycle
            record.demap.append(values)
        if int(dut.esn0_valid_o.value):
            record.esn0.append((self.cycle, signed(int(dut.esn0_o.value), 16)))
        if int(dut.saturate_o.value):
            record.saturations += 1

    async def tick(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.sample()

    def apply(self, kind, value):
        dut = self.dut
        if kind == "desc":
            dut.desc_valid_i.value = 1
            dut.desc_i.value = pack(DESC_FIELDS, value)
        elif kind in ("reseed", "warm_reseed"):
            dut.reseed_i.value = 1
            if kind == "warm_reseed":
                # the error bound of a fresh entry at the reset value of STORE_ERROR
                dut.seed_warm_i.value = 1
                dut.rate_bound_i.value = FRESH_ENTRY_BOUND_FCW
            self.record.restarts.append(self.cycle)
        elif kind == "step":
            dut.step_valid_i.value = 1
            dut.step_i.value = int(value) & 0xFFFFFFFF
        elif kind == "hold":
            dut.hold_i.value = value
        elif kind == "gear":
            dut.gear_i.value = value
        elif kind == "m_hunt":
            dut.m_hunt_i.value = value
        elif kind == "warm":
            dut.seed_warm_i.value = value
        elif kind == "bound":
            dut.rate_bound_i.value = value
        else:
            raise ValueError(kind)

    async def run(self, stream, spacing=(MIN_SPACING, MIN_SPACING), drain=True, lead=True):
        """Drive the stream, one symbol every spacing cycles (inclusive range, drawn per symbol).

        Without lead, the first symbol goes in the first cycle. Returns the first sequence number.
        """
        dut = self.dut
        first_seq = self.seq
        count = len(stream.re)
        limit = self.cycle + count * spacing[1] + 200
        for index in range(count):
            gap = int(self.rng.integers(spacing[0], spacing[1] + 1))
            if index == 0 and not lead:
                gap = 1
                for kind, value in stream.actions.get(0, []):
                    self.apply(kind, value)
            for idle in range(gap - 1):
                if idle == 0:
                    for kind, value in stream.actions.get(index, []):
                        self.apply(kind, value)
                await self.tick()
                self.idle_inputs()
            dut.symbol_valid_i.value = 1
            dut.symbol_i.value = pack(SYMBOL_FIELDS, {
                "seq": self.seq, "blocked": stream.blocked[index],
                "re": stream.re[index], "im": stream.im[index]})
            self.record.input_cycle[self.seq] = self.cycle
            self.seq = (self.seq + 1) & 0xFFFF
            await self.tick()
            self.idle_inputs()
            assert self.cycle < limit, "cycle watchdog"
        if drain:
            for _ in range(LATENCY + 2):
                await self.tick()
        return first_seq

    async def reset_pulse(self, cycles=3):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await self.tick()
        self.dut.rst_ni.value = 1


# ---------------------------------------------------------------------------
# HELPERS
# ---------------------------------------------------------------------------
INVERSE_GRAY = {m: {label: k for k, label in table.items()} for m, table in cm.GRAY.items()}


def decided_points(record, seq_first, count):
    """Grid index and modulation of each demapped symbol by its position in the stream."""
    points = np.full(count, -1)
    modulations = np.full(count, -1)
    for index, out in enumerate(by_index(record.demap, seq_first, count)):
        modulation = out["modulation"]
        label = out["bits"] >> (3 - cm.BITS[modulation])
        points[index] = INVERSE_GRAY[modulation][label]
        modulations[index] = modulation
    return points, modulations


def by_index(items, seq_first, count):
    """Outputs of a stream in order, checking that each symbol came out once."""
    table = [item for item in items if item["seq"] == seq_first][:1]
    assert table, "first symbol of the stream missing"
    start = items.index(table[0])
    table = items[start:start + count]
    assert len(table) == count, f"{len(table)} outputs for {count} symbols"
    for index, item in enumerate(table):
        assert item["seq"] == (seq_first + index) & 0xFFFF, f"output {index} out of order"
    return table


def symbol_error_rate(modulation, esn0_db):
    order = cm.ORDER[modulation]
    gamma = 10 ** (esn0_db / 10)
    if order == 2:
        return norm.sf(np.sqrt(2 * gamma))
    return 2 * norm.sf(np.sqrt(2 * gamma) * np.sin(np.pi / order))


def lock_index(record, seq_first):
    for out in record.crec:
        if out["lock"]:
            return (out["seq"] - seq_first) & 0xFFFF
    return None


def rotation_and_errors(points, tx, order, start, stop):
    """Most common grid rotation over a window and the symbols off it."""
    diff = (points[start:stop] - tx[start:stop]) % 8
    rotation = int(np.bincount(diff, minlength=8).argmax())
    errors = int(np.count_nonzero(diff != rotation))
    assert rotation % (8 // order) == 0, f"rotation {rotation} is not a multiple of 2*pi/{order}"
    return rotation, errors


def hunt_stream(modulation, count, esn0_db, frequency, phase, rng, slips=None):
    tx = cm.random_points(modulation, count, rng)
    re, im, carrier = cm.channel(tx, esn0_db, AMPLITUDE, frequency, phase, rng, slips)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", modulation)
    stream.at(0, "reseed")
    return stream, tx, carrier


def model_outputs(record, erase_threshold=0):
    """The fixed-point model run over the demapper's own inputs, with the bench's restarts.

    A restart in cycle t clears the sums ahead of the first input of cycle t - 5 or later and drops
    the update of an input of cycle t - 6, which falls in the restart cycle. Every input of cycle
    t - 1 or later reads its weight after the restart and finds it neutral.
    """
    model = cm.DemapQuality()
    sums = list(record.restarts)
    weights = list(record.restarts)
    outputs = []
    for symbol in record.crec:
        lost = False
        while sums and symbol["cycle"] >= sums[0] - 6:
            lost = symbol["cycle"] == sums[0] - 6
            model.restart()
            sums.pop(0)
        while weights and symbol["cycle"] >= weights[0] - 1:
            model.neutral()
            weights.pop(0)
        outputs.append(model.step(symbol, erase_threshold, lost)[0])
    return outputs


def check_demap_against_model(record, erase_threshold=0):
    """Bits, reliability, erasure, quality and its valid flag exactly as the fixed-point model gives
    them from the demapper's own inputs."""
    expected = model_outputs(record, erase_threshold)
    assert len(expected) == len(record.demap), f"{len(record.demap)} outputs for {len(expected)} inputs"
    mismatches = []
    for out, model in zip(record.demap, expected):
        for name in ("bits", "reliability", "erased", "quality", "quality_valid"):
            if out[name] != model[name]:
                mismatches.append(f"seq {out['seq']}: {name} {out[name]}, model {model[name]}")
        assert out["erased"] >= out["blocked"]
    assert not mismatches, f"{len(mismatches)} fields off the model, first: {mismatches[:5]}"


def check_latency(record):
    for out in record.demap:
        assert out["cycle"] - record.input_cycle[out["seq"]] == LATENCY, \
            f"seq {out['seq']}: latency {out['cycle'] - record.input_cycle[out['seq']]}"


# ---------------------------------------------------------------------------
# LOCK AND DECISIONS
# ---------------------------------------------------------------------------
async def lock_and_decide(dut, modulation, esn0_db, frequency, seed_log2, spacing):
    rng = np.random.default_rng(10 + modulation)
    bench = Bench(dut, seed=modulation)
    await bench.start(seed_log2=seed_log2, start_seq=65000)
    count = 2500
    stream, tx, _ = hunt_stream(modulation, count, esn0_db, frequency, 0.37, rng)
    first = await bench.run(stream, spacing=spacing)
    record = bench.record

    found = lock_index(record, first)
    assert found is not None and found < LOCK_LIMIT, f"lock at symbol {found}"
    points, _ = decided_points(record, first, count)
    order = cm.ORDER[modulation]
    rotation, errors = rotation_and_errors(points, tx, order, LOCK_LIMIT, count)
    expected = symbol_error_rate(modulation, esn0_db) * (count - LOCK_LIMIT)
    dut._log.info(f"lock at {found}, rotation {rotation}, errors {errors}, theory {expected:.2f}")
    assert errors <= max(2, 4 * expected)

    tail = record.crec[-200:]
    assert all(out["lock"] for out in tail), "lock dropped"
    measured = tail[-1]["integrator"] / cm.FCW_PER_CYCLE_PER_SYMBOL
    assert abs(measured - frequency) < 2e-4, f"integrator {measured} against {frequency}"
    assert record.saturations == 0
    check_demap_against_model(record)
    check_latency(record)
    for index, out in enumerate(by_index(record.crec, first, count)):
        assert out["magnitude"] == cm.cordic(int(stream.re[index]), int(stream.im[index]))[0]


@cocotb.test()
async def lock_bpsk(dut):
    await lock_and_decide(dut, cm.MOD_BPSK, 10.0, 2.5e-3, 5, (3, 3))


@cocotb.test()
async def lock_qpsk(dut):
    await lock_and_decide(dut, cm.MOD_QPSK, 14.0, -3.0e-3, 5, (3, 6))


@cocotb.test()
async def lock_8psk(dut):
    await lock_and_decide(dut, cm.MOD_8PSK, 20.0, 1.5e-3, 4, (3, 4))


@cocotb.test()
async def hunt_order(dut):
    """Seed, loop and lock detector follow the hunting order: 8PSK locks with M = 8 only."""
    for m_hunt, expect_lock in ((cm.MOD_QPSK, False), (cm.MOD_8PSK, True)):
        rng = np.random.default_rng(40)
        bench = Bench(dut, seed=4)
        await bench.start(seed_log2=4)
        count = 700
        tx = cm.random_points(cm.MOD_8PSK, count, rng)
        re, im, _ = cm.channel(tx, 15.0, AMPLITUDE, 1.0e-3, 0.1, rng)
        stream = Stream(re, im)
        stream.at(0, "m_hunt", m_hunt)
        stream.at(0, "reseed")
        first = await bench.run(stream)
        found = lock_index(bench.record, first)
        dut._log.info(f"hunting order {cm.ORDER[m_hunt]}: lock at {found}")
        if expect_lock:
            assert found is not None and found < LOCK_LIMIT
            points, modulations = decided_points(bench.record, first, count)
            assert np.all(modulations == cm.MOD_8PSK)
            _, errors = rotation_and_errors(points, tx, 8, LOCK_LIMIT, count)
            assert errors <= 2
        else:
            assert found is None, "QPSK hunting must not lock on 8PSK"


# ---------------------------------------------------------------------------
# WARM SEED
# ---------------------------------------------------------------------------
WARM_SEED_LOG2 = 4
WARM_SYMBOLS = 600
WARM_JUMP = 2 * (1 << WARM_SEED_LOG2) - 1 + cm.CarrierModel.APPLY_SYMBOLS  # the seed symbol


# a bound of 2e-5 cycles per symbol, a wide one and none
WARM_CASES = [(1.5e-3, 21475, False), (-1.5e-3, 21475, False), (2.0e-4, 1 << 20, True), (1.5e-3, 0, False)]


def warm_limit(bound):
    """The seed's rate at the limit for 8PSK, in FCW units: the bound rounded down to the LSB of the
    block change, 2^14 / (M N)."""
    shift = 14 - WARM_SEED_LOG2 - 3
    return (bound >> shift) << shift


async def warm_run(dut, frequency, warm, bound):
    """8PSK at Es/N0 30 dB after a reseed in the given form, with the model run on the same symbols."""
    rng = np.random.default_rng(90)
    bench = Bench(dut, seed=9)
    await bench.start(seed_log2=WARM_SEED_LOG2)
    tx = cm.random_points(cm.MOD_8PSK, WARM_SYMBOLS, rng)
    re, im, carrier = cm.channel(tx, 30.0, AMPLITUDE, frequency, 0.21, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_8PSK)
    stream.at(0, "warm", warm)
    stream.at(0, "bound", bound)
    stream.at(0, "reseed")
    first = await bench.run(stream)
    crec = by_index(bench.record.crec, first, WARM_SYMBOLS)

    model = cm.CarrierModel(seed_log2=WARM_SEED_LOG2)
    model.reseed(warm=bool(warm), rate_bound=bound / cm.FCW_PER_CYCLE_PER_SYMBOL)
    angle = np.angle(re + 1j * im) / (2 * np.pi)
    magnitude = np.abs(re + 1j * im)
    model_psi = np.array([model.step(angle[n], magnitude[n], 8) for n in range(WARM_SYMBOLS)])
    psi = np.array([c["phase"] for c in crec]) / 65536.0
    # the integrator a symbol shows is the one before its own update
    rate = crec[WARM_JUMP + 1]["integrator"]
    assert crec[WARM_JUMP]["integrator"] == 0, "integrator moved before the seed"
    residual = cm.wrap(carrier - (angle - psi), 1.0 / 8)
    return dict(rate=rate, psi=psi, model_psi=model_psi, lock=lock_index(bench.record, first),
                residual=residual, crec=crec)


@cocotb.test()
async def warm_seed(dut):
    """A warm reseed sets the phase and moves the integrator by at most the rate bound, whatever the
    seed's rate measures; a cold reseed takes the seed's rate as before."""
    after = slice(WARM_JUMP + 1, WARM_JUMP + 5)
    for frequency, bound, inside in WARM_CASES:
        warm = await warm_run(dut, frequency, 1, bound)
        cold = await warm_run(dut, frequency, 0, bound)
        measured = cold["rate"] / cm.FCW_PER_CYCLE_PER_SYMBOL
        dut._log.info(f"offset {frequency:+.1e}, bound {bound}: seed rate {cold['rate']} cold, {warm['rate']} "
                      f"warm; lock at {cold['lock']} cold, {warm['lock']} warm")

        # cold form: the seed's rate measures the offset, and the bound is not used
        assert abs(measured - frequency) < 3e-4, f"cold seed rate {measured} against {frequency}"
        assert np.max(np.abs(cm.wrap(cold["psi"][after] - cold["model_psi"][after]))) < 2e-3

        # warm form: the integrator starts from zero and moves by the seed's own rate inside the bound
        # and by the limit past it
        limit = warm_limit(bound)
        assert abs(warm["rate"]) <= bound
        assert (abs(cold["rate"]) <= limit) == inside
        if inside:
            assert warm["rate"] == cold["rate"], "a rate inside the bound is the seed's own"
        else:
            assert warm["rate"] == np.sign(cold["rate"]) * limit, f"warm rate {warm['rate']}, limit {limit}"

        # the phase is set from the second block, carried to the jump at the clamped rate
        phase_error = np.max(np.abs(cm.wrap(warm["psi"][after] - warm["model_psi"][after])))
        assert phase_error < 2e-3, f"warm phase {phase_error} cycles off the model"
        # carrier less NCO, from the middle of the second block to the symbols after the jump
        leftover = (frequency - warm["rate"] / cm.FCW_PER_CYCLE_PER_SYMBOL) * (8.5 + 8 + 1.5)
        assert abs(np.mean(warm["residual"][after]) - leftover) < 0.01, "warm phase off the carrier"
        assert warm["lock"] is not None and warm["lock"] < LOCK_LIMIT, f"warm lock at {warm['lock']}"


# ---------------------------------------------------------------------------
# SECTIONS, ROTATION AND CONFIRM
# ---------------------------------------------------------------------------
def expected_sections(schedule, count, first, m_hunt):
    """Section and modulation per symbol from a descriptor schedule of (index, desc)."""
    section, modulation = cm.SEC_HUNT, m_hunt
    starts = {index: desc for index, desc in schedule}
    out = []
    for n in range(count):
        if n in starts:
            desc = starts[n]
            section = desc["section"]
            if section == cm.SEC_HUNT:
                modulation = m_hunt
            elif section == cm.SEC_HEADER:
                modulation = cm.MOD_BPSK
            elif section == cm.SEC_PAYLOAD:
                modulation = desc["modulation"] if desc["modulation"] != 3 else cm.MOD_8PSK
        out.append((section, modulation))
    return out


@cocotb.test()
async def sections(dut):
    """M per section (hunt, UW keeps the last M, header BPSK, payload) across a sequence wrap."""
    rng = np.random.default_rng(50)
    bench = Bench(dut, seed=6)
    await bench.start(start_seq=65500)
    count = 900
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, _ = cm.channel(tx, 20.0, AMPLITUDE, 0.0, 0.0, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    schedule = [
        (30, {"section": cm.SEC_UW}),
        (94, {"section": cm.SEC_HEADER}),
        (190, {"section": cm.SEC_PAYLOAD, "modulation": cm.MOD_8PSK}),
        (490, {"section": cm.SEC_UW}),
        (554, {"section": cm.SEC_HEADER}),
        (650, {"section": cm.SEC_PAYLOAD, "modulation": 3}),
        (700, {"section": cm.SEC_UW}),
        (764, {"section": cm.SEC_HUNT}),
    ]
    for index, desc in schedule:
        desc = dict(desc, start_seq=(65500 + index) & 0xFFFF)
        stream.at(index - 20, "desc", desc)
    stream.at(820, "m_hunt", cm.MOD_BPSK)
    first = await bench.run(stream)
    expected = expected_sections(schedule, count, first, cm.MOD_QPSK)
    for n in range(820, count):
        expected[n] = (expected[n][0], cm.MOD_BPSK)
    crec = by_index(bench.record.crec, first, count)
    for n in range(count):
        got = (crec[n]["section"], crec[n]["modulation"])
        assert got == expected[n], f"symbol {n}: section, modulation {got} != {expected[n]}"


@cocotb.test()
async def rotation_exact(dut):
    """A rotation descriptor with confirm fixes the ambiguity from its start symbol on, exactly."""
    for modulation, phase in ((cm.MOD_QPSK, 0.30), (cm.MOD_8PSK, 0.16)):
        rng = np.random.default_rng(30 + modulation)
        bench = Bench(dut, seed=5)
        erase_threshold = 4
        await bench.start(seed_log2=4, erase_threshold=erase_threshold)
        count = 1500
        stream, tx, _ = hunt_stream(modulation, count, 20.0, -1.2e-3, phase, rng)
        measure, start = 650, 700
        # the bench plays frame sync: it measures the rotation on the outputs so far
        first = bench.seq
        head = Stream(stream.re[:measure], stream.im[:measure], actions=stream.actions)
        await bench.run(head, drain=False)
        points, _ = decided_points(bench.record, first, 600)
        rotation, errors = rotation_and_errors(points, tx, cm.ORDER[modulation], 300, 600)
        assert errors == 0
        assert rotation != 0, "the phase must leave a rotation to fix"
        rest = Stream(stream.re[measure:], stream.im[measure:])
        rest.at(0, "desc", {"start_seq": (first + start) & 0xFFFF, "section": cm.SEC_PAYLOAD,
                            "modulation": modulation, "rotation": rotation, "confirm": 1})
        await bench.run(rest)

        points, _ = decided_points(bench.record, first, count)
        diff = (points - tx) % 8
        assert np.all(diff[300:start] == rotation)
        wrong = np.flatnonzero(diff[start:] != 0)
        assert wrong.size == 0, f"first wrong symbol {start + wrong[0]}"
        crec = by_index(bench.record.crec, first, count)
        demapped = by_index(bench.record.demap, first, count)
        assert all(c["unconfirmed"] for c in crec[:start])
        assert not any(c["unconfirmed"] for c in crec[start:])
        assert all(d["erased"] for d in demapped[:start]), "unconfirmed symbols are erased"
        for d in demapped[start:]:
            assert d["erased"] == (d["reliability"] < erase_threshold)
        dut._log.info(f"order {cm.ORDER[modulation]}: rotation {rotation} fixed at {start}")


# ---------------------------------------------------------------------------
# FCW STEP, HOLD AND BLOCKED SYMBOLS
# ---------------------------------------------------------------------------
async def step_run(dut, compensate):
    rng = np.random.default_rng(60)
    bench = Bench(dut, seed=7)
    await bench.start()
    count = 1400
    jump = 800
    old, new = 2.0e-3, -6.0e-3
    increments = np.full(count, old)
    increments[jump + 1:] = new
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, carrier = cm.channel(tx, 15.0, AMPLITUDE, increments, 0.2, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(0, "reseed")
    stream.at(400, "gear", 1)
    step = int(round((old - new) * cm.FCW_PER_CYCLE_PER_SYMBOL))
    if compensate:
        stream.at(jump, "step", step)
    first = await bench.run(stream)
    crec = by_index(bench.record.crec, first, count)
    angle = np.angle(re + 1j * im) / (2 * np.pi)
    psi = np.array([c["phase"] for c in crec]) / 65536.0
    error = cm.wrap(angle - psi - carrier - tx / 8.0, 0.25) * 360.0
    return bench, crec, error, jump, step, first, tx


@cocotb.test()
async def step_compensation(dut):
    """An FCW step taken with a symbol moves the integrator by the step and leaves no transient."""
    bench, crec, error, jump, step, first, tx = await step_run(dut, True)
    before = crec[jump]["integrator"]
    after = crec[jump + 2]["integrator"]
    change = after - before
    dut._log.info(f"integrator change {change} for step {step}")
    assert abs(change + step) < 0.002 * abs(step)
    quiet = np.max(np.abs(error[jump - 200:jump]))
    transient = np.max(np.abs(error[jump:jump + 200]))
    dut._log.info(f"phase error peak before {quiet:.1f} deg, after {transient:.1f} deg")
    assert transient < quiet + 3.0
    points, _ = decided_points(bench.record, first, len(tx))
    _, errors = rotation_and_errors(points, tx, 4, 400, len(tx))
    assert errors == 0

    # the same frequency jump without the step shows the transient the compensation removes
    _, _, error, jump, _, _, _ = await step_run(dut, False)
    assert np.max(np.abs(error[jump:jump + 200])) > 20.0


@cocotb.test()
async def hold_and_blocked(dut):
    """Hold and blocked symbols freeze the loop while the NCO runs on at the held frequency."""
    rng = np.random.default_rng(70)
    bench = Bench(dut, seed=8)
    await bench.start()
    count = 1600
    frequency = 1.5e-3
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, _ = cm.channel(tx, 15.0, AMPLITUDE, frequency, 0.6, rng)
    # a gap of noise only, first under hold, then tagged blocked
    gaps = [(600, 800, "hold"), (1000, 1200, "blocked")]
    noise = rng.standard_normal((2, count)) * AMPLITUDE
    blocked = np.zeros(count, bool)
    for begin, end, _kind in gaps:
        re[begin:end] = np.round(noise[0, begin:end]).astype(int)
        im[begin:end] = np.round(noise[1, begin:end]).astype(int)
    blocked[1000:1200] = True
    stream = Stream(re, im, blocked)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(0, "reseed")
    stream.at(400, "gear", 1)
    stream.at(600, "hold", 1)
    stream.at(800, "hold", 0)
    first = await bench.run(stream)
    crec = by_index(bench.record.crec, first, count)
    for begin, end, kind in gaps:
        held = {c["integrator"] for c in crec[begin + 1:end + 1]}
        assert len(held) == 1, f"integrator moved under {kind}"
        assert all(c["lock"] for c in crec[begin:end]), f"lock dropped under {kind}"
    demapped = by_index(bench.record.demap, first, count)
    assert all(d["erased"] for d in demapped[1000:1200]), "blocked symbols are erased"
    points, _ = decided_points(bench.record, first, count)
    rotation, errors = rotation_and_errors(points, tx, 4, 400, 600)
    for begin, end, kind in gaps:
        diff = (points[end:end + 200] - tx[end:end + 200]) % 8
        assert np.all(diff == rotation), f"decisions off after the {kind} gap"


# ---------------------------------------------------------------------------
# RUNNING ESTIMATE AND WEIGHT
# ---------------------------------------------------------------------------
def quality_db(code):
    return code / 16 * 10 * np.log10(2)


def mean_quality_db(demapped, begin, end):
    codes = [d["quality"] for d in demapped[begin:end]]
    assert all(d["quality_valid"] for d in demapped[begin:end]), f"estimate not valid over {begin}..{end}"
    return quality_db(np.mean(codes))


def first_valid(demapped, begin):
    return next(i for i in range(begin, len(demapped)) if demapped[i]["quality_valid"])


def faded_channel(points, esn0_db, gains, frequency, phase, rng):
    """Complex int16 pairs with the signal scaled per symbol and the noise of the unfaded level."""
    count = len(points)
    carrier = phase + frequency * np.arange(count)
    sigma = AMPLITUDE * np.sqrt(0.5 / 10 ** (esn0_db / 10))
    noisy = AMPLITUDE * gains * np.exp(2j * np.pi * (points / 8.0 + carrier))
    noisy = noisy + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return np.round(noisy.real).astype(int), np.round(noisy.imag).astype(int)


@cocotb.test()
async def weight_restart(dut):
    """A restart mid-stream: every field against the model, the weight neutral and quality_valid low
    from the first symbol that reads after the pulse until 64 symbols have been summed after it, and the
    refilled estimate within 1 dB of the channel's Es/N0."""
    rng = np.random.default_rng(90)
    bench = Bench(dut, seed=10)
    await bench.start()
    count, restart = 1800, 900
    stream, _, _ = hunt_stream(cm.MOD_QPSK, count, 14.0, 1.0e-3, 0.2, rng)
    stream.at(restart, "reseed")
    first = await bench.run(stream, spacing=(3, 6))
    check_demap_against_model(bench.record)
    demapped = by_index(bench.record.demap, first, count)
    valid = first_valid(demapped, restart)
    # up to five symbols inside carrier recovery at the pulse are summed after it
    assert 64 - 5 <= valid - restart <= 64 + 4, f"estimate valid again {valid - restart} symbols after the restart"
    assert not any(d["quality_valid"] for d in demapped[restart + 6:valid])
    before, after = mean_quality_db(demapped, 500, restart - 8), mean_quality_db(demapped, valid + 300, count)
    dut._log.info(f"valid again {valid - restart} symbols after the restart; quality {before:.2f} dB before, "
                  f"{after:.2f} dB after, channel 14 dB")
    for value in (before, after):
        assert abs(value - 14.0) < 1.0


@cocotb.test()
async def weight_fill(dut):
    """Blocked symbols are left out of the fill: quality_valid rises four symbols after the 64th
    unblocked symbol since the restart, and until then every reliability uses the neutral weight."""
    rng = np.random.default_rng(91)
    bench = Bench(dut, seed=11)
    await bench.start()
    count = 900
    stream, _, _ = hunt_stream(cm.MOD_QPSK, count, 14.0, 1.0e-3, 0.4, rng)
    stream.blocked[20:60] = True
    first = await bench.run(stream, spacing=(3, 5))
    check_demap_against_model(bench.record)
    demapped = by_index(bench.record.demap, first, count)
    crec = by_index(bench.record.crec, first, count)
    unblocked = np.flatnonzero(~stream.blocked)
    expected = unblocked[63] + cm.WEIGHT_DELAY
    valid = first_valid(demapped, 0)
    assert valid == expected, f"quality_valid from symbol {valid}, expected {expected}"
    # the neutral weight in floating point: 2 A / sigma^2 of 10 dB at magnitude 8192
    neutral = 4 * np.sqrt(10 * 11) / 8192
    off = 0
    for c, d in zip(crec[4:valid], demapped[4:valid]):
        if c["blocked"]:
            continue
        _, _, distance = cm.demap(c["phase"], c["magnitude"], c["modulation"])
        llr = distance * np.sin(np.pi / 4) * neutral
        off += abs(d["reliability"] - cm.reliability_code(llr)) > 1
    assert off == 0, f"{off} reliabilities before the fill are off the neutral weight by more than one code"


@cocotb.test()
async def weight_code_change(dut):
    """QPSK then 8PSK payload at the same Es/N0 under one descriptor: the estimate carries over the
    change (valid throughout, mean within 1 dB on both sides), and the reliability takes the 8PSK
    spacing from the first 8PSK symbol, as the model gives it."""
    rng = np.random.default_rng(92)
    bench = Bench(dut, seed=12)
    await bench.start()
    count, change = 1600, 900
    tx = np.concatenate([cm.random_points(cm.MOD_QPSK, change, rng),
                         cm.random_points(cm.MOD_8PSK, count - change, rng)])
    re, im, _ = cm.channel(tx, 17.0, AMPLITUDE, 1.0e-3, 0.3, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(0, "reseed")
    stream.at(400, "gear", 1)
    head = Stream(re[:600], im[:600], actions=stream.actions)
    first = await bench.run(head, drain=False)
    rest = Stream(re[600:], im[600:])
    rest.at(0, "desc", {"start_seq": (first + change) & 0xFFFF, "section": cm.SEC_PAYLOAD,
                        "modulation": cm.MOD_8PSK, "rotation": 0, "confirm": 0})
    await bench.run(rest, spacing=(3, 4))
    check_demap_against_model(bench.record)
    demapped = by_index(bench.record.demap, first, count)
    assert [d["modulation"] for d in demapped[change - 1:change + 1]] == [cm.MOD_QPSK, cm.MOD_8PSK]
    before = mean_quality_db(demapped, change - 400, change)
    after = mean_quality_db(demapped, change, change + 400)
    dut._log.info(f"quality {before:.2f} dB before the change, {after:.2f} dB after, channel 17 dB")
    assert abs(before - 17.0) < 1.0 and abs(after - 17.0) < 1.0


@cocotb.test()
async def weight_fade(dut):
    """The signal fades by 6 dB for 400 symbols with the noise unchanged and no blocked tag: the quality
    follows within 150 symbols to 6 dB below, within 1.5 dB, and back after the fade, and every field
    stays on the model."""
    rng = np.random.default_rng(93)
    bench = Bench(dut, seed=13)
    await bench.start()
    count, fade_start, fade_end = 2200, 1000, 1400
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    gains = np.ones(count)
    gains[fade_start:fade_end] = 10 ** (-6 / 20)
    re, im = faded_channel(tx, 18.0, gains, 1.0e-3, 0.7, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(0, "reseed")
    stream.at(400, "gear", 1)
    first = await bench.run(stream, spacing=(3, 8))
    check_demap_against_model(bench.record)
    demapped = by_index(bench.record.demap, first, count)
    before = mean_quality_db(demapped, fade_start - 400, fade_start)
    inside = mean_quality_db(demapped, fade_start + 150, fade_end)
    after = mean_quality_db(demapped, fade_end + 150, fade_end + 550)
    dut._log.info(f"quality {before:.2f} dB before the fade, {inside:.2f} dB in it, {after:.2f} dB after")
    assert abs(before - 18.0) < 1.0 and abs(after - 18.0) < 1.0
    assert abs(inside - 12.0) < 1.5
    weight_gap = np.mean([d["reliability"] for d in demapped[fade_start - 250:fade_start]]) - \
        np.mean([d["reliability"] for d in demapped[fade_start + 150:fade_end]])
    # the log-likelihood ratio scales with A^2 / sigma^2, 4 times lower, 16 codes
    assert 12 <= weight_gap <= 20, f"reliability fell by {weight_gap:.1f} codes in the fade"


# ---------------------------------------------------------------------------
# CYCLE SLIP THROUGH THE UNIQUE WORD
# ---------------------------------------------------------------------------
async def slip_run(dut, uw_section):
    """8PSK payload with a pi/4 slip, then a 64-symbol BPSK UW under the given section."""
    rng = np.random.default_rng(80)
    bench = Bench(dut, seed=9)
    await bench.start(seed_log2=4)
    payload_start, slip, uw_start = 300, 700, 900
    header_start = uw_start + UW_LENGTH
    count = header_start + 200
    tx = cm.random_points(cm.MOD_8PSK, count, rng)
    tx[uw_start:header_start] = 4 * rng.integers(0, 2, header_start - uw_start)
    tx[header_start:] = 4 * rng.integers(0, 2, count - header_start)
    re, im, _ = cm.channel(tx, 20.0, AMPLITUDE, 1.0e-3, 0.05, rng, jumps={slip: 1.0 / 8})
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_8PSK)
    stream.at(0, "reseed")
    stream.at(250, "gear", 1)
    first = bench.seq
    head = Stream(re[:280], im[:280], actions=stream.actions)
    await bench.run(head, drain=False)
    points, _ = decided_points(bench.record, first, 260)
    rotation, _ = rotation_and_errors(points, tx, 8, 200, 260)
    rest = Stream(re[280:], im[280:])
    rest.at(payload_start - 280, "desc", {"start_seq": (first + payload_start) & 0xFFFF,
                                          "section": cm.SEC_PAYLOAD, "modulation": cm.MOD_8PSK,
                                          "rotation": rotation, "confirm": 1})
    rest.at(uw_start - 280 - 50, "desc", {"start_seq": (first + uw_start) & 0xFFFF,
                                          "section": uw_section})
    rest.at(uw_start - 280 + 10, "desc", {"start_seq": (first + header_start) & 0xFFFF,
                                          "section": cm.SEC_HEADER, "rotation": 1})
    await bench.run(rest)
    crec = by_index(bench.record.crec, first, count)
    offset = np.array([cm.wrap(crec[n]["phase"] / 65536.0 - tx[n] / 8.0)
                       for n in range(count)]) * 360.0
    points, _ = decided_points(bench.record, first, count)
    return offset, points, tx, slip, uw_start, header_start


@cocotb.test()
async def slip_through_uw(dut):
    """The UW keeps the payload's M = 8, so a pi/4 slip is still whole when the UW ends (R14)."""
    offset, points, tx, slip, uw_start, header_start = await slip_run(dut, cm.SEC_UW)
    uw = offset[uw_start:header_start]
    dut._log.info(f"UW offset mean {uw.mean():.1f} deg, last 16 {uw[-16:].mean():.1f} deg")
    assert np.all(np.abs(uw - 45.0) < 15.0), "the slip was pulled back during the UW"
    assert abs(uw[-16:].mean() - 45.0) < 4.0
    uw_diff = (points[uw_start:header_start] - tx[uw_start:header_start]) % 8
    assert np.all(uw_diff == 1)
    header_diff = (points[header_start:] - tx[header_start:]) % 8
    assert np.all(header_diff == 0), "the header rotation did not take the slip out"

    # with M = 2 over the UW the loop would have pulled the slip back before it is measured
    offset, _, _, _, uw_start, header_start = await slip_run(dut, cm.SEC_HEADER)
    pulled = offset[header_start - 16:header_start].mean()
    dut._log.info(f"with M = 2 the last 16 UW symbols sit at {pulled:.1f} deg")
    assert pulled < 38.0


# ---------------------------------------------------------------------------
# ES/N0
# ---------------------------------------------------------------------------
@cocotb.test()
async def esn0_m2m4(dut):
    """M2M4 Es/N0 per payload section at 6, 10 and 15 dB, with blocked symbols left out."""
    rng = np.random.default_rng(90)
    bench = Bench(dut, seed=10)
    await bench.start()
    length = 4096
    plan = [(cm.MOD_QPSK, 6.0), (cm.MOD_8PSK, 10.0), (cm.MOD_QPSK, 15.0), (cm.MOD_BPSK, 10.0)]
    re_all, im_all, blocked_all, expected_float, truth = [], [], [], [], []
    stream_actions = {}
    position = 100
    lead = cm.random_points(cm.MOD_QPSK, position, rng)
    re, im, _ = cm.channel(lead, 15.0, AMPLITUDE, 0.0, 0.0, rng)
    re_all.append(re), im_all.append(im), blocked_all.append(np.zeros(position, bool))
    for number, (modulation, esn0_db) in enumerate(plan):
        count = length if number < 3 else 50
        tx = cm.random_points(modulation, count, rng)
        re, im, _ = cm.channel(tx, esn0_db, AMPLITUDE, 1.0e-3, 0.3, rng)
        blocked = np.zeros(count, bool)
        if number == 1:
            # blocked symbols carry a large level that would spoil the estimate
            blocked[1000:1300] = True
            re[1000:1300] = 30000
            im[1000:1300] = 0
        if number == 3:
            blocked[:] = True
        magnitudes = np.hypot(re, im)[~blocked]
        expected_float.append(cm.m2m4_db(magnitudes) if magnitudes.size else None)
        truth.append(esn0_db if number < 3 else None)
        stream_actions.setdefault(position - 30, []).append(
            ("desc", {"start_seq": position, "section": cm.SEC_PAYLOAD, "modulation": modulation}))
        stream_actions.setdefault(position + count - 30, []).append(
            ("desc", {"start_seq": position + count, "section": cm.SEC_UW}))
        re_all.append(re), im_all.append(im), blocked_all.append(blocked)
        position += count
        tail = cm.random_points(cm.MOD_BPSK, 64, rng)
        re, im, _ = cm.channel(tail, 15.0, AMPLITUDE, 0.0, 0.0, rng)
        re_all.append(re), im_all.append(im), blocked_all.append(np.zeros(64, bool))
        position += 64
    stream = Stream(np.concatenate(re_all), np.concatenate(im_all), np.concatenate(blocked_all),
                    actions=stream_actions)
    await bench.run(stream)
    results = [value for _cycle, value in bench.record.esn0]
    assert len(results) == len(plan), f"{len(results)} estimates for {len(plan)} sections"
    ends = [later["cycle"] for earlier, later in zip(bench.record.crec, bench.record.crec[1:])
            if earlier["section"] == cm.SEC_PAYLOAD and later["section"] != cm.SEC_PAYLOAD]
    delays = [cycle - end for (cycle, _value), end in zip(bench.record.esn0, ends)]
    assert delays[:3] == [ESN0_LATENCY] * 3 and delays[3] <= ESN0_LATENCY, f"delays {delays}"

    # the fixed-point sequence of the model on the demapper's own magnitudes is bit exact
    sections_seen, current, previous = [], [], False
    for out in bench.record.demap:
        payload = out["section"] == cm.SEC_PAYLOAD
        if payload and not out["blocked"]:
            current.append(out["magnitude"])
        if previous and not payload:
            sections_seen.append(current)
            current = []
        previous = payload
    assert len(sections_seen) == len(plan)
    for value, magnitudes in zip(results, sections_seen):
        assert value == cm.esn0_fixed(*cm.moment_sums(magnitudes))

    for number, value in enumerate(results):
        db = value / 256.0
        dut._log.info(f"section {number}: {db:.3f} dB, float {expected_float[number]}, "
                      f"true {truth[number]}")
        if expected_float[number] is None:
            assert value == -32768, "a section with no symbols gives the lowest value"
            continue
        assert abs(db - expected_float[number]) < 0.05
        assert abs(db - truth[number]) < 0.6


# ---------------------------------------------------------------------------
# LOOP RESPONSE AND NOISE BANDWIDTH
# ---------------------------------------------------------------------------
def model_step_response(kp, ki, length):
    phi, integrator, response = 0.0, 0.0, np.zeros(length)
    for n in range(length):
        response[n] = phi
        error = 1.0 - phi
        phi, integrator = phi + integrator + kp * error, integrator + ki * error
    return response


@cocotb.test()
async def loop_response(dut):
    """Noise-free phase steps: the loop follows the design response in both gears."""
    rng = np.random.default_rng(100)
    bench = Bench(dut, seed=11)
    await bench.start()
    count = 2600
    size = 0.05
    steps = {800: size, 2000: size}
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, carrier = cm.channel(tx, None, AMPLITUDE, 0.0, 0.1, rng, jumps=steps)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(0, "reseed")
    stream.at(1200, "gear", 1)
    first = await bench.run(stream)
    crec = by_index(bench.record.crec, first, count)
    angle = np.angle(re + 1j * im) / (2 * np.pi)
    nco = np.array([cm.wrap(angle[n] - crec[n]["phase"] / 65536.0 - tx[n] / 8.0, 0.25)
                    for n in range(count)])
    for start, gear, length in ((800, 0, 400), (2000, 1, 600)):
        kp = cm.gain(cm.DESIGN_GAINS["track_kp" if gear else "acq_kp"])
        ki = cm.gain(cm.DESIGN_GAINS["track_ki" if gear else "acq_ki"])
        base = nco[start - 1]
        response = cm.wrap(nco[start:start + length] - base, 0.25) / size
        model = model_step_response(kp, ki, length)
        worst = np.max(np.abs(response - model))
        bandwidth = 0.5 * np.sum(np.diff(np.concatenate(([0.0], response))) ** 2)
        design = cm.noise_bandwidth(kp, ki, 1.0)
        dut._log.info(f"gear {gear}: worst step deviation {worst:.4f}, "
                      f"BL*T {bandwidth:.5f} against {design:.5f}")
        assert worst < 0.01
        assert abs(bandwidth / design - 1) < 0.02


async def bandwidth_run(dut, gear, count):
    rng = np.random.default_rng(110 + gear)
    slope, variance = cm.detector_statistics(cm.DESIGN_MODULATION, cm.DESIGN_ESN0_DB, rng)
    kp = cm.gain(cm.DESIGN_GAINS["track_kp" if gear else "acq_kp"])
    ki = cm.gain(cm.DESIGN_GAINS["track_ki" if gear else "acq_ki"])
    design = cm.noise_bandwidth(kp, ki, slope)
    bench = Bench(dut, seed=12)
    await bench.start()
    tx = cm.random_points(cm.DESIGN_MODULATION, count, rng)
    re, im, carrier = cm.channel(tx, cm.DESIGN_ESN0_DB, AMPLITUDE, 1.0e-3, 0.1, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.DESIGN_MODULATION)
    stream.at(0, "reseed")
    stream.at(300, "gear", gear)
    first = await bench.run(stream)
    crec = by_index(bench.record.crec, first, count)
    angle = np.angle(re + 1j * im) / (2 * np.pi)
    settle = 2000
    psi = np.array([c["phase"] for c in crec[settle:]]) / 65536.0
    error = cm.wrap(angle[settle:] - psi - carrier[settle:] - tx[settle:] / 8.0, 0.25)
    error_rad = 2 * np.pi * (error - error.mean())
    measured = error_rad.var() * slope ** 2 / (2 * variance)
    dut._log.info(f"gear {gear}: BL*T {measured:.5f}, design {design:.5f} at slope {slope:.3f}, "
                  f"ratio {measured / design:.3f}")
    assert abs(measured / design - 1) < 0.10


@cocotb.test()
async def bandwidth_acquisition(dut):
    await bandwidth_run(dut, 0, 150_000)


@cocotb.test()
async def bandwidth_tracking(dut):
    await bandwidth_run(dut, 1, 400_000)


# ---------------------------------------------------------------------------
# RESET
# ---------------------------------------------------------------------------
@cocotb.test()
async def reset_midstream(dut):
    """Reset with symbols in flight: nothing of them comes out, and the unit seeds and locks again."""
    rng = np.random.default_rng(120)
    bench = Bench(dut, seed=13)
    await bench.start()
    count = 400
    stream, tx, _ = hunt_stream(cm.MOD_QPSK, count, 14.0, 1.0e-3, 0.2, rng)
    first = await bench.run(stream, drain=False)
    assert lock_index(bench.record, first) is not None
    in_flight = {(first + n) & 0xFFFF for n in range(count - 6, count)}
    await bench.reset_pulse()
    bench.record = Record()
    tx2 = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, _ = cm.channel(tx2, 14.0, AMPLITUDE, 1.0e-3, 0.2 + 1.0e-3 * count, rng)
    first2 = await bench.run(Stream(re, im), lead=False)
    seqs = [out["seq"] for out in bench.record.demap]
    assert not in_flight & set(seqs), "symbols in flight at reset came out"
    assert seqs[0] == first2 and len(seqs) == count
    crec = by_index(bench.record.crec, first2, count)
    assert crec[0]["unconfirmed"] == 1 and crec[0]["lock"] == 0
    found = lock_index(bench.record, first2)
    assert found is not None and found < LOCK_LIMIT


# ---------------------------------------------------------------------------
# LOCK DETECTOR
# ---------------------------------------------------------------------------
def hysteresis(above, enter, leave, lock=0):
    """Lock after each window from the window verdicts, by the enter and leave counts."""
    enter, leave = max(enter, 1), max(leave, 1)
    run, out = 0, []
    for verdict in above:
        if verdict == lock:
            run = 0
        else:
            run += 1
            if run >= (leave if lock else enter):
                lock, run = 1 - lock, 0
        out.append(lock)
    return out


WARM_ROUND = 240  # symbols from one warm reseed to the next
WARM_FIRST_STEP_RS = 2e-4  # one loop step of the acquisition gear at a quarter cycle of error, rounded up


def first_rate(crec):
    """The integrator at its first move after a reseed, Rs, or None."""
    return next((c["integrator"] / cm.FCW_PER_CYCLE_PER_SYMBOL for c in crec if c["integrator"]), None)


@cocotb.test()
async def warm_seed_rate(dut):
    """A warm reseed keeps the prediction's frequency: QPSK at Es/N0 8.5 dB, 1e-5 Rs off the FCW, and
    two 16-symbol seed blocks, whose rate alone spreads by about 1e-3 Rs. In each of eight rounds
    the integrator leaves zero by no more than one loop step, and the loop locks within the lock
    budget after the reseed. A cold reseed on the same stream still takes the block rate."""
    rng = np.random.default_rng(150)
    bench = Bench(dut, seed=16)
    await bench.start(seed_log2=4)
    rounds = 8
    count = rounds * WARM_ROUND
    frequency = 1.0e-5
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, _ = cm.channel(tx, 8.5, AMPLITUDE, frequency, 1.1, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    for index in range(rounds):
        stream.at(index * WARM_ROUND, "warm_reseed")
    first = await bench.run(stream)
    crec = by_index(bench.record.crec, first, count)
    for index in range(rounds):
        begin = index * WARM_ROUND
        after = crec[begin + 2:begin + WARM_ROUND]
        rate = first_rate(after)
        locked = next((k + 2 for k, c in enumerate(after) if c["lock"]), None)
        dut._log.info(f"round {index}: first integrator {rate:+.2e} Rs, lock at {locked}")
        assert abs(rate) < WARM_FIRST_STEP_RS, f"round {index}: the seed moved the integrator to {rate:.2e} Rs"
        assert locked is not None and locked < LOCK_LIMIT, f"round {index}: no lock within {LOCK_LIMIT}"
    assert bench.record.saturations == 0

    # the same stream from the start, reseeded cold
    bench = Bench(dut, seed=16)
    await bench.start(seed_log2=4)
    stream = Stream(re[:WARM_ROUND], im[:WARM_ROUND])
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(0, "reseed")
    first = await bench.run(stream)
    cold = by_index(bench.record.crec, first, WARM_ROUND)
    rate = first_rate(cold[2:])
    dut._log.info(f"cold seed: first integrator {rate:+.2e} Rs")
    assert abs(rate) >= WARM_FIRST_STEP_RS, "a cold seed sets the integrator from the block rate"


@cocotb.test()
async def frame_sync_hold(dut):
    """Frame sync is held from reset and from every reseed until the cycle after the seed's phase jump:
    a cold and a warm reseed, a blocked symbol inside a seed block that restarts the seed, and a reseed
    while the seed of the one before still runs."""
    rng = np.random.default_rng(170)
    bench = Bench(dut, seed=17)
    await bench.start(seed_log2=4)
    bench.watch_hold()
    count = 4 * WARM_ROUND
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, _ = cm.channel(tx, 14.0, AMPLITUDE, 2.0e-4, 0.7, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(20, "reseed")
    stream.at(WARM_ROUND, "warm_reseed")
    stream.at(2 * WARM_ROUND, "reseed")
    stream.blocked[2 * WARM_ROUND + 10] = True
    stream.at(3 * WARM_ROUND, "reseed")
    stream.at(3 * WARM_ROUND + 20, "reseed")
    await bench.run(stream)

    trace = bench.hold_trace
    assert trace[0][3] == 1, "frame sync must be held out of reset"
    jumps = [cycle for cycle, _, jump, _ in trace if jump]
    falls = [cycle for (cycle, _, _, hold), (_, _, _, before) in zip(trace[1:], trace) if before and not hold]
    rises = [cycle for (cycle, _, _, hold), (_, _, _, before) in zip(trace[1:], trace) if hold and not before]
    reseeds = [cycle for cycle, reseed, _, _ in trace if reseed]
    dut._log.info(f"reseeds at {reseeds}, seed jumps at {jumps}, hold falls at {falls} and rises at {rises}")
    assert all(hold for _, reseed, _, hold in trace if reseed), "the hold must be up in the cycle of every reseed"
    assert set(rises) <= set(reseeds), "the hold rises only with a reseed"
    assert falls == [cycle + 1 for cycle in jumps], "the hold falls exactly one cycle after each seed jump"
    # every reseed but the one overtaken by the next gets its jump, the restarted seed later than the others
    assert len(jumps) == 4, f"{len(jumps)} seed jumps, expected 4"
    delays = [next(jump for jump in jumps if jump > reseed) - reseed for reseed in reseeds]
    assert delays[2] > delays[0] and delays[2] > delays[1], "the blocked symbol must restart the seed"


@cocotb.test()
async def lock_hysteresis(dut):
    """Enter and leave counts: lock follows the window verdicts by the counting rule, 0 acting as 1."""
    for enter, leave in ((1, 4), (3, 2), (0, 0), (2, 15)):
        rng = np.random.default_rng(130 + enter)
        bench = Bench(dut, seed=14)
        await bench.start(seed_log2=4, lock_enter=enter, lock_leave=leave)
        bench.watch_lock()
        # signal, noise only, signal again, each long enough for several windows of either verdict
        parts = [(cm.MOD_QPSK, 12.0, 800), (None, None, 1200), (cm.MOD_QPSK, 12.0, 800)]
        re_all, im_all = [], []
        for modulation, esn0_db, count in parts:
            if modulation is None:
                noise = rng.standard_normal((2, count)) * AMPLITUDE
                re_all.append(np.round(noise[0]).astype(int))
                im_all.append(np.round(noise[1]).astype(int))
            else:
                tx = cm.random_points(modulation, count, rng)
                re, im, _ = cm.channel(tx, esn0_db, AMPLITUDE, 1.0e-3, 0.4, rng)
                re_all.append(re)
                im_all.append(im)
        stream = Stream(np.concatenate(re_all), np.concatenate(im_all))
        stream.at(0, "m_hunt", cm.MOD_QPSK)
        stream.at(0, "reseed")
        await bench.run(stream)
        above = [window[1] for window in bench.windows]
        before = [window[2] for window in bench.windows]
        expected = hysteresis(above, enter, leave)
        # the lock register after window i is the lock seen before window i + 1
        assert before[1:] == expected[:-1], f"enter {enter}, leave {leave}: lock does not follow the rule"
        assert any(before) and not all(before), "both lock states must be seen"
        flips = sum(1 for a, b in zip(expected, expected[1:]) if a != b)
        dut._log.info(f"enter {enter}, leave {leave}: {len(above)} windows, {sum(above)} above, "
                      f"{flips} lock changes")


@cocotb.test()
async def lock_unknown_order(dut):
    """A payload of unknown modulation (MOD_RSVD) and the UW after it hold the lock detector: no window
    ends there, so noise under them cannot drop lock, and windows resume with the header."""
    rng = np.random.default_rng(140)
    bench = Bench(dut, seed=15)
    first_seq = 100
    await bench.start(start_seq=first_seq, seed_log2=4)
    bench.watch_lock()
    count = 2000
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, _ = cm.channel(tx, 12.0, AMPLITUDE, 1.0e-3, 0.4, rng)
    noise = rng.standard_normal((2, 600)) * AMPLITUDE
    re[800:1400] = np.round(noise[0]).astype(int)
    im[800:1400] = np.round(noise[1]).astype(int)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(0, "reseed")
    stream.at(400, "gear", 1)
    schedule = [(600, {"section": cm.SEC_PAYLOAD, "modulation": 3}), (1400, {"section": cm.SEC_UW}),
                (1464, {"section": cm.SEC_HEADER})]
    for index, desc in schedule:
        stream.at(index - 20, "desc", dict(desc, start_seq=(first_seq + index) & 0xFFFF))
    await bench.run(stream)

    def cycle_of(index):
        return bench.record.input_cycle[(first_seq + index) & 0xFFFF]

    held_from, held_to = cycle_of(604), cycle_of(1464)
    assert any(window[2] for window in bench.windows if window[0] < held_from), "no lock before"
    held = [window for window in bench.windows if held_from <= window[0] < held_to]
    drops = [cycle for cycle, lock in bench.lock_trace if held_from <= cycle < held_to and lock == 0]
    resumed = [window for window in bench.windows if window[0] >= held_to]
    dut._log.info(f"{len(held)} windows ended while the order was unknown, {len(drops)} lock drops, "
                  f"{len(resumed)} windows after the header")
    assert not held, f"{len(held)} lock windows ended while the order was unknown"
    assert not drops, "lock dropped while the order was unknown"
    assert resumed, "lock windows did not resume after the header"


STEADY_HISTORY = 8  # window verdicts kept for the steady output
STEADY_ABOVE = 6  # of them above threshold


def steady_rule(above, lock_after):
    """Steady lock after each window: lock and at least 6 of the last 8 verdicts above threshold."""
    return [int(lock and sum(above[max(0, index - STEADY_HISTORY + 1):index + 1]) >= STEADY_ABOVE)
            for index, lock in enumerate(lock_after)]


@cocotb.test()
async def lock_steady(dut):
    """Steady lock follows the last eight window verdicts while locked. At QPSK 6 dB on the carrier
    it holds in most windows after lock and first rises within 512 symbols of the reseed. On noise
    at M = 4 and M = 8 it never rises. The wrong line of an eighth-power search (8PSK at 14 dB
    through the matched filter, Rs/8 off, M = 8) is measured and reported."""
    cases = [("right", cm.MOD_QPSK, 6.0, 4, 4000), ("noise", cm.MOD_QPSK, None, 4, 6000),
             ("noise", cm.MOD_8PSK, None, 4, 6000), ("wrong", cm.MOD_8PSK, 14.0, 2, 6000)]
    for kind, modulation, esn0_db, seeds, count in cases:
        windows, steady_windows, first_steady = 0, 0, []
        for seed in range(seeds):
            bench = Bench(dut, seed=seed)
            await bench.start(seed_log2=4)
            bench.watch_lock()
            stream = rate_stream("missed" if kind == "right" else "false", modulation, esn0_db, count, seed)
            if kind == "right":
                stream.at(600, "gear", 1)
            first = await bench.run(stream)
            above = [window[1] for window in bench.windows]
            lock_before = [window[2] for window in bench.windows]
            steady_before = [window[3] for window in bench.windows]
            expected = steady_rule(above, lock_before[1:] + [int(dut.lock_o.value)])
            assert steady_before[1:] == expected[:-1], f"{kind} seed {seed}: steady does not follow the rule"
            assert int(dut.lock_steady_o.value) == expected[-1], f"{kind} seed {seed}: last steady value"
            reseed_cycle = bench.record.input_cycle[first]
            measure_cycle = bench.record.input_cycle[(first + 1000) & 0xFFFF]
            measured = [flag for window, flag in zip(bench.windows[1:], steady_before[1:])
                        if window[0] >= measure_cycle]
            windows += len(measured)
            steady_windows += sum(measured)
            rises = [window[0] for window, flag in zip(bench.windows, steady_before) if flag]
            if rises:
                first_steady.append(round((rises[0] - reseed_cycle) / MIN_SPACING))
        share = steady_windows / max(windows, 1)
        dut._log.info(f"{kind}, M = {2 << modulation}, {esn0_db} dB: steady in {steady_windows} of {windows} "
                      f"windows ({share:.1%}), first steady at about {first_steady} symbols")
        if kind == "right":
            assert share > 0.6, f"steady in only {share:.1%} of the windows on the carrier"
            assert len(first_steady) == seeds and max(first_steady) < 512, "steady lock came late"
        elif kind == "noise":
            assert steady_windows == 0 and not first_steady, "steady lock on noise"


async def window_run(dut, stream, seed, gear_at, measure_from, enter=LOCK_ENTER, leave=LOCK_LEAVE):
    """Windows from symbol measure_from on: count, verdicts above threshold, windows locked, lock drops."""
    bench = Bench(dut, seed=seed)
    await bench.start(seed_log2=4, lock_enter=enter, lock_leave=leave)
    bench.watch_lock()
    if gear_at is not None:
        stream.at(gear_at, "gear", 1)
    await bench.run(stream)
    start_cycle = bench.record.input_cycle[(bench.seq - len(stream.re) + measure_from) & 0xFFFF]
    windows = [window[:3] for window in bench.windows if window[0] >= start_cycle]
    trace = [(cycle, lock) for cycle, lock in bench.lock_trace if cycle >= start_cycle]
    drops = sum(1 for cycle, lock in trace if lock == 0)
    entries = sum(1 for cycle, lock in trace if lock == 1)
    locked = [lock for _cycle, _above, lock in windows[1:]]
    return dict(windows=len(windows), above=sum(above for _c, above, _l in windows),
                locked=sum(locked), drops=drops, entries=entries)


def add(total, part):
    for key, value in part.items():
        total[key] = total.get(key, 0) + value
    return total


def filtered_8psk(count, esn0_db, offset, rng):
    """8PSK through RRC 0.20 shaping and matched filtering, taken at the symbol instants.

    offset is the carrier offset in cycles per symbol that the matched filter sees.
    """
    tx = cm.random_points(cm.MOD_8PSK, count + 40, rng)
    channel = Channel(rolloff=0.20, esn0_db=esn0_db, frequency=offset, timing=0.0, level=1.0,
                      seed=int(rng.integers(1 << 30)))
    x = channel.run(np.exp(2j * np.pi * tx / 8.0), 4 * (count + 40))
    y = matched_filter(x, 0.20)[::4][20:count + 20]
    y = y / np.sqrt(np.mean(np.abs(y) ** 2)) * AMPLITUDE
    return np.round(y.real).astype(int), np.round(y.imag).astype(int)


def rate_stream(kind, modulation, esn0_db, count, seed):
    """Symbols of one measurement run; the same seed gives the same symbols."""
    rng = np.random.default_rng(1000 + 17 * seed + modulation)
    if kind == "missed" and modulation != cm.MOD_8PSK:
        tx = cm.random_points(modulation, count, rng)
        re, im, _ = cm.channel(tx, esn0_db, AMPLITUDE, 1.0e-3, rng.random(), rng)
    elif kind == "missed":
        re, im = filtered_8psk(count, esn0_db, 0.0, rng)
    elif esn0_db is None:
        noise = rng.standard_normal((2, count)) * AMPLITUDE
        re, im = np.round(noise[0]).astype(int), np.round(noise[1]).astype(int)
    else:
        re, im = filtered_8psk(count, esn0_db, 1.0 / 8.0, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", modulation)
    stream.at(0, "reseed")
    return stream


async def rate_cases(dut, cases, enter, leave):
    """Run each case over its seeds; the loop moves to the tracking gear at symbol 600 when a signal
    is present, as the controller does, and windows are counted from symbol 1,000 on."""
    results = {}
    for kind, name, modulation, esn0_db, seeds, count in cases:
        total = {}
        for seed in range(seeds):
            stream = rate_stream(kind, modulation, esn0_db, count, seed)
            part = await window_run(dut, stream, seed, 600 if kind == "missed" else None, 1000, enter, leave)
            add(total, part)
        results[name] = total
        windows = total["windows"]
        if kind == "missed":
            below = windows - total["above"]
            dut._log.info(f"enter {enter}, leave {leave}, {name}: {seeds} seeds x {count} symbols, "
                          f"{windows} windows, {below} below threshold ({below / windows:.2%}), "
                          f"{total['drops']} lock drops ({total['drops'] / windows:.2e} per window)")
        else:
            dut._log.info(f"enter {enter}, leave {leave}, {name}: {seeds} seeds x {count} symbols, "
                          f"{windows} windows, {total['above']} above threshold "
                          f"({total['above'] / windows:.2%}), locked in {total['locked']} "
                          f"({total['locked'] / max(windows - seeds, 1):.2%}), {total['entries']} lock entries")
    return results


MISSED_CASES = [("missed", "QPSK 6 dB", cm.MOD_QPSK, 6.0, 8, 20000),
                ("missed", "BPSK 6 dB", cm.MOD_BPSK, 6.0, 8, 20000),
                ("missed", "8PSK 14 dB filtered", cm.MOD_8PSK, 14.0, 4, 15000)]
FALSE_CASES = [("false", "noise, M = 4", cm.MOD_QPSK, None, 4, 15000),
               ("false", "noise, M = 8", cm.MOD_8PSK, None, 4, 15000),
               ("false", "8PSK 14 dB, Rs/8 off, M = 8", cm.MOD_8PSK, 14.0, 4, 15000)]


@cocotb.test()
async def lock_missed_default(dut):
    """Target: a loop locked at the lowest specified Es/N0 keeps carrier lock, register reset counts.

    Default gains, threshold 0.25, enter 1 and leave 8. QPSK and BPSK at
    Es/N0 6 dB and 8PSK at 14 dB (through shaping and the matched filter),
    tracking gear; a window counts as missed when lock drops in it.
    """
    results = await rate_cases(dut, MISSED_CASES, LOCK_ENTER, LOCK_LEAVE)
    for name, total in results.items():
        assert total["drops"] == 0, f"{name}: lock dropped {total['drops']} times in {total['windows']} windows"


@cocotb.test()
async def lock_missed_leave8(dut):
    """Target: the same QPSK 6 dB runs with a leave count of 8 keep carrier lock."""
    results = await rate_cases(dut, MISSED_CASES[:1], LOCK_ENTER, 8)
    for name, total in results.items():
        assert total["drops"] == 0, f"{name}: lock dropped {total['drops']} times in {total['windows']} windows"


@cocotb.test()
async def lock_false_rates(dut):
    """Measurement: false lock on noise only (M = 4 and 8) and on the wrong line of an eighth-power
    search (8PSK at 14 dB through the matched filter Rs/8 off, M = 8), with enter 1 and 2.

    There is no target; the figures are reported.
    """
    for enter in (1, 2):
        await rate_cases(dut, FALSE_CASES, enter, LOCK_LEAVE)


# ---------------------------------------------------------------------------
# TRACKING GEAR
# ---------------------------------------------------------------------------
SETTLE_WINDOWS = 3  # windows in a row that decide a take
NEAR_LIMIT = 1 << 17  # window sum of M*e for a mean of pi/8, 16-bit phase units
SPAN_LIMIT = 1 << 16  # sum of M*e over the three windows, 2*pi
FAR_LIMIT = 1 << 18  # window sum of M*e for a mean of pi/4
# Largest frequency error at a take, M times it in cycles per symbol. The tracking gear pulls in
# from there without a slip at the lowest Es/N0 of each modulation.
TAKE_ERROR_M = 2e-3


class GearBench(Bench):
    """Bench that also logs every settle window (cycle, sum of M*e, gear before it) and every change
    of the gear taken (cycle, gear, integrator in cycles per symbol)."""

    def __init__(self, dut, seed=1):
        super().__init__(dut, seed)
        self.settle = []
        self.gear_changes = []

    def sample(self):
        super().sample()
        carrier_rec = self.dut.u_carrier_rec
        gear = int(carrier_rec.track_gear_q.value)
        if int(carrier_rec.settle_window_done.value):
            self.settle.append((self.cycle, signed(int(carrier_rec.settle_sum_next.value), 21), gear))
        if not self.gear_changes or self.gear_changes[-1][1] != gear:
            integrator = signed(int(self.dut.integrator_o.value), 32) / cm.FCW_PER_CYCLE_PER_SYMBOL
            self.gear_changes.append((self.cycle, gear, integrator))


def gear_rule(windows, request_cycle):
    """Gear before each window from the window sums, with the gear asked for from request_cycle on:
    taken after SETTLE_WINDOWS windows each within NEAR_LIMIT whose total is within SPAN_LIMIT (at
    once when the request finds the latest window settled), given back after two windows in a row
    beyond FAR_LIMIT."""
    gear, settled, out, sums = 0, False, [], []
    for cycle, value in windows:
        if cycle > request_cycle and settled:
            gear = 1
        out.append(gear)
        sums.append(value)
        last = sums[-SETTLE_WINDOWS:]
        settled = (len(last) == SETTLE_WINDOWS and all(abs(v) <= NEAR_LIMIT for v in last)
                   and abs(sum(last)) <= SPAN_LIMIT)
        if len(sums) > 1 and abs(sums[-1]) > FAR_LIMIT and abs(sums[-2]) > FAR_LIMIT:
            gear = 0
    return out


def check_gear_rule(bench, request_cycle):
    """The gear seen at each window end follows the rule from the window sums before it."""
    seen = [gear for _cycle, _value, gear in bench.settle]
    expected = gear_rule([(cycle, value) for cycle, value, _gear in bench.settle], request_cycle)
    assert seen == expected, "the gear does not follow the settle rule"


async def gear_stream(dut, modulation, esn0_db, frequency, count, seed, reseed="reseed", gear_at=0):
    rng = np.random.default_rng(300 + seed)
    bench = GearBench(dut, seed=seed)
    await bench.start(seed_log2=4)
    tx = cm.random_points(modulation, count, rng)
    re, im, _ = cm.channel(tx, esn0_db, AMPLITUDE, frequency, rng.random(), rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", modulation)
    stream.at(0, reseed)
    stream.at(gear_at, "gear", 1)
    first = await bench.run(stream)
    bench.request_cycle = bench.record.input_cycle[(first + gear_at) & 0xFFFF]
    return bench


@cocotb.test()
async def gear_take_settled(dut):
    """A loop that pulls in through the acquisition gear with the gear asked for from the first
    symbol, after a warm reseed at the fresh bound (the loop starts at the prediction): QPSK at Es/N0
    8.5 dB 1.9e-3 cycles per symbol off over 8 seeds and 8PSK at 14 dB 1e-3 off over 24 seeds. The
    gear follows the settle rule and is taken with the integrator within TAKE_ERROR_M / M of the
    carrier. A single window within pi/16 took it while the loop was still pulling in."""
    errors, benches = [], []
    for modulation, esn0_db, frequency, seeds, count in ((cm.MOD_QPSK, 8.5, 1.9e-3, 8, 900),
                                                         (cm.MOD_8PSK, 14.0, 1.0e-3, 24, 1200)):
        limit = TAKE_ERROR_M / cm.ORDER[modulation]
        for seed in range(seeds):
            bench = await gear_stream(dut, modulation, esn0_db, frequency, count, seed, reseed="warm_reseed")
            benches.append(bench)
            taken = next(((cycle, integrator) for cycle, gear, integrator in bench.gear_changes if gear), None)
            name = f"M = {cm.ORDER[modulation]}, seed {seed}"
            if taken is None:
                errors.append(f"{name}: no tracking gear in {count} symbols")
                continue
            error = taken[1] - frequency
            dut._log.info(f"{name}: gear taken {(taken[0] - bench.gear_changes[0][0]) / MIN_SPACING:.0f} symbols "
                          f"after the start, {error:+.2e} cycles per symbol off; windows "
                          f"{[value for _cycle, value, _gear in bench.settle[:8]]}")
            if abs(error) > limit:
                errors.append(f"{name}: gear taken {error:+.2e} cycles per symbol off, limit {limit:.1e}")
    assert not errors, "; ".join(errors)
    for bench in benches:
        check_gear_rule(bench, bench.request_cycle)


@cocotb.test()
async def gear_give_back(dut):
    """A loop in its tracking gear whose carrier then moves by 1.5e-3 cycles per symbol, QPSK at
    Es/N0 8.5 dB: the gear is held over the 1,000 symbols before the move, given back within 160
    symbols of it, and taken again settled, with the integrator within TAKE_ERROR_M / M of the new
    carrier. Without the give-back the narrow gear pulls in while slipping."""
    rng = np.random.default_rng(320)
    bench = GearBench(dut, seed=21)
    await bench.start(seed_log2=4)
    count, move, before, after = 3000, 1400, 1.0e-3, 2.5e-3
    increments = np.where(np.arange(count) < move, before, after)
    tx = cm.random_points(cm.MOD_QPSK, count, rng)
    re, im, _ = cm.channel(tx, 8.5, AMPLITUDE, increments, 0.3, rng)
    stream = Stream(re, im)
    stream.at(0, "m_hunt", cm.MOD_QPSK)
    stream.at(0, "reseed")
    stream.at(400, "gear", 1)
    first = await bench.run(stream)
    cycle_of = bench.record.input_cycle
    move_cycle = cycle_of[(first + move) & 0xFFFF]
    changes = [(cycle, gear, integrator) for cycle, gear, integrator in bench.gear_changes[1:]]
    dut._log.info("gear changes (symbols, gear, integrator): "
                  f"{[(round((c - cycle_of[first]) / MIN_SPACING), g, f'{i:+.2e}') for c, g, i in changes]}")
    limit = TAKE_ERROR_M / cm.ORDER[cm.MOD_QPSK]
    assert changes and changes[0][1] == 1 and changes[0][0] < cycle_of[(first + 800) & 0xFFFF], \
        "no tracking gear before symbol 800"
    assert abs(changes[0][2] - before) <= limit, "the first take is off the carrier"
    assert all(cycle >= move_cycle for cycle, gear, _ in changes[1:]), "the gear was given back on the carrier"
    given = [cycle for cycle, gear, _ in changes if cycle >= move_cycle and not gear]
    assert given and given[0] - move_cycle <= 160 * MIN_SPACING, "the gear was not given back after the move"
    taken = [(cycle, integrator) for cycle, gear, integrator in changes if cycle > given[0] and gear]
    assert taken, "the gear was not taken again"
    assert abs(taken[0][1] - after) <= limit, f"the gear was taken again {taken[0][1] - after:+.2e} off"
    assert len(changes) == 3, "the gear changed more than three times"
    check_gear_rule(bench, cycle_of[(first + 400) & 0xFFFF])


@cocotb.test()
async def gear_hold_lowest(dut):
    """A loop on the carrier at the lowest Es/N0 of each modulation (BPSK 6 dB, QPSK 8.5 dB, 8PSK
    14 dB), 1e-3 cycles per symbol off the seed's start and the gear asked for at symbol 400: the
    gear is taken within 400 symbols of the request and never given back over 5,000 symbols."""
    for modulation, esn0_db in ((cm.MOD_BPSK, 6.0), (cm.MOD_QPSK, 8.5), (cm.MOD_8PSK, 14.0)):
        bench = await gear_stream(dut, modulation, esn0_db, 1.0e-3, 5000, 40 + modulation, gear_at=400)
        changes = bench.gear_changes[1:]
        cycle_of = bench.record.input_cycle
        first = min(cycle_of.values())
        dut._log.info(f"M = {cm.ORDER[modulation]}, {esn0_db} dB: gear changes at symbols "
                      f"{[round((c - first) / MIN_SPACING) for c, _g, _i in changes]}")
        assert changes and changes[0][1] == 1, "no tracking gear"
        assert changes[0][0] - first <= 800 * MIN_SPACING, "the gear came late"
        assert len(changes) == 1, "the gear was given back on the carrier"
        check_gear_rule(bench, bench.request_cycle)

