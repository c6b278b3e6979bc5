"""RS decoder bench: codeword driver, output monitor and checks against reedsolo and galois."""

import random
from dataclasses import dataclass, field

import cocotb
import galois
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from model.bglmodel import transaction as tx

CLOCK_PS = 2500
MIN_PARITY = 2
MAX_PARITY = 32


# ---------------------------------------------------------------------------
# STIMULUS
# ---------------------------------------------------------------------------
@dataclass
class Codeword:
    n: int
    p: int
    frame_first: bool
    kind: str
    sent: bytes
    received: bytes
    erased: list
    errors: int                 # unerased bytes changed by the channel
    expected: bytes = None      # bounded-distance decode, None when it fails
    out: list = field(default_factory=list)
    users: list = field(default_factory=list)
    lasts: list = field(default_factory=list)
    status: tuple = None
    last_in_cycle: int = None
    first_out_cycle: int = None

    @property
    def k(self):
        return self.n - self.p

    @property
    def erasures(self):
        return sum(self.erased)


def make_codeword(rng, n, p, kind, frame_first=False):
    """One codeword of RS(n, n-p) with errata of the given kind against capacity p."""
    k = n - p
    sent = tx.rs_encode(bytes(rng.randrange(256) for _ in range(k)), p)
    if kind == "clean":
        e, f = 0, 0
    elif kind == "below":
        f = rng.randint(0, p - 1)
        e = rng.randint(0, (p - 1 - f) // 2)
    elif kind == "at":
        f = rng.choice([x for x in range(0, p + 1) if (p - x) % 2 == 0])
        e = (p - f) // 2
    elif kind == "beyond":
        total = rng.randint(p + 1, p + 6)
        f = rng.randint(0, p)
        e = max(1, (total - f + 1) // 2)
    elif kind == "erasure_overflow":
        f = rng.randint(p + 1, min(n, p + 40))
        e = rng.randint(0, 2)
    else:
        raise ValueError(kind)
    f = min(f, n)
    e = min(e, n - f)
    positions = rng.sample(range(n), e + f)
    received = bytearray(sent)
    erased = [False] * n
    for q in positions[:f]:
        erased[q] = True
        if rng.random() < 0.75:
            received[q] ^= rng.randrange(1, 256)
    for q in positions[f:]:
        received[q] ^= rng.randrange(1, 256)
    cw = Codeword(n, p, frame_first, kind, sent, bytes(received), erased, e)
    decoded, _ = tx.rs_decode(cw.received, p, [i for i in range(n) if erased[i]])
    cw.expected = decoded
    return cw


def random_code(rng, small=False):
    if small:
        p = rng.randint(MIN_PARITY, 8)
        return rng.randint(p + 1, p + 8), p
    p = rng.randint(MIN_PARITY, MAX_PARITY)
    n = rng.choice([p + 1, rng.randint(p + 1, 255), 255, rng.randint(p + 1, min(255, p + 40))])
    return n, p


def random_stream(rng, count, small=False, kinds=None, code=None):
    kinds = kinds or ["clean", "below", "at", "at", "beyond", "beyond", "erasure_overflow"]
    out = []
    n, p = code or random_code(rng, small)
    for index in range(count):
        if code is None and rng.random() < 0.3:
            n, p = random_code(rng, small)
        out.append(make_codeword(rng, n, p, rng.choice(kinds), frame_first=(index % 5 == 0)))
    return out


def check_reference_tools(rng):
    """reedsolo encoding cross-checked with galois (first root alpha^0, 0x11D)."""
    field_0x11d = galois.GF(2**8, irreducible_poly=0x11D)
    assert field_0x11d.primitive_element == 2
    assert field_0x11d.irreducible_poly == tx.GF.irreducible_poly
    for p in (2, 7, 16, 32):
        code = galois.ReedSolomon(255, 255 - p, field=field_0x11d, alpha=field_0x11d(2), c=0)
        for n in (p + 1, p + 20, 255):
            message = [rng.randrange(256) for _ in range(n - p)]
            galois_cw = bytes(int(x) for x in code.encode(field_0x11d(message)))
            assert galois_cw == tx.rs_encode(bytes(message), p), (n, p)
            syndromes = galois.Poly(field_0x11d(list(galois_cw)))(field_0x11d(2) ** np.arange(p))
            assert not any(int(s) for s in syndromes)


# ---------------------------------------------------------------------------
# BENCH
# ---------------------------------------------------------------------------
def pack_beat(cw, index):
    return ((cw.received[index] << 18) | (int(cw.erased[index]) << 17) | (int(index == 0) << 16)
            | (int(index == cw.n - 1) << 15) | (int(cw.frame_first) << 14) | (cw.n << 6) | cw.p)


def unpack_user(value):
    return {"corrected": value & 0xFF, "erasures": (value >> 8) & 0xFF,
            "failed": (value >> 16) & 1, "frame_first": (value >> 17) & 1, "reserved": value >> 18}


class Pattern:
    """Random on/off pattern in runs; share is the long-run fraction of on cycles."""

    def __init__(self, rng, share, run=6):
        self.rng = rng
        self.share = share
        self.run = run
        self.left = 0
        self.state = True

    def next(self):
        if self.share >= 1.0:
            return True
        if self.left == 0:
            self.state = self.rng.random() < self.share
            self.left = self.rng.randint(1, self.run)
        self.left -= 1
        return self.state


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.max_cycles = 0
        self.accept_cycles = []   # cycle of every accepted input byte
        self.first_out_cycles = []

    async def start(self):
        Clock(self.dut.clk_i, CLOCK_PS, unit="ps", impl="gpi").start()
        self.drive_idle()
        await self.reset(5)

    def drive_idle(self):
        self.dut.cw_valid_i.value = 0
        self.dut.cw_i.value = 0
        self.dut.out_ready_i.value = 0

    async def reset(self, cycles):
        self.dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            assert int(self.dut.cw_ready_o.value) == 0, "cw_ready_o high during reset"
            assert int(self.dut.out_valid_o.value) == 0, "out_valid_o high during reset"
        self.dut.rst_ni.value = 1

    async def run(self, stream, in_share=1.0, out_share=1.0, max_cycles=None, stop_after=None,
                  probe=None, serial=False):
        """Drive the stream and collect every output byte and status pulse.

        Inputs are driven and outputs sampled at the falling edge; the DUT
        outputs are flops, so a transfer is decided there for the next edge.
        stop_after ends the run early after that many cycles (for a reset).
        probe is called once a cycle; serial holds each codeword back until
        the one before it has left.
        """
        dut = self.dut
        budget = max_cycles or (4 * sum(cw.n for cw in stream) + 400 * len(stream) + 2000)
        in_pattern = Pattern(self.rng, in_share)
        out_pattern = Pattern(self.rng, out_share)
        in_cw, in_byte = 0, 0
        out_cw = 0
        status_cw = 0
        offered = False
        start = self.cycle
        while out_cw < len(stream) or status_cw < len(stream):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.cycle - start > budget:
                raise AssertionError(f"watchdog: {budget} cycles, {out_cw} of {len(stream)} codewords out")
            if stop_after is not None and self.cycle - start >= stop_after:
                return in_cw
            if probe is not None:
                probe()
            # status pulse
            if int(dut.cw_done_o.value):
                assert status_cw < len(stream), "status pulse without a codeword"
                stream[status_cw].status = (int(dut.cw_failed_o.value), int(dut.cw_corrected_o.value),
                                            int(dut.cw_erasures_o.value))
                status_cw += 1
            # output side
            ready = out_pattern.next()
            dut.out_ready_i.value = int(ready)
            if int(dut.out_valid_o.value) and ready:
                assert out_cw < len(stream), "output byte without a codeword"
                cw = stream[out_cw]
                if not cw.out:
                    cw.first_out_cycle = self.cycle
                cw.out.append(int(dut.out_data_o.value))
                cw.users.append(unpack_user(int(dut.out_user_o.value)))
                last = int(dut.out_last_o.value)
                cw.lasts.append(last)
                assert len(cw.out) <= cw.k, f"codeword {out_cw}: more than k = {cw.k} bytes"
                if last:
                    out_cw += 1
            # input side; a valid beat is held until it is taken
            if in_cw < len(stream) and not (serial and in_byte == 0 and out_cw < in_cw):
                if not offered:
                    offered = in_pattern.next()
                if offered:
                    cw = stream[in_cw]
                    dut.cw_valid_i.value = 1
                    dut.cw_i.value = pack_beat(cw, in_byte)
                    if int(dut.cw_ready_o.value):
                        self.accept_cycles.append(self.cycle)
                        offered = False
                        in_byte += 1
                        if in_byte == cw.n:
                            cw.last_in_cycle = self.cycle
                            in_cw += 1
                            in_byte = 0
                else:
                    dut.cw_valid_i.value = 0
            else:
                dut.cw_valid_i.value = 0
        dut.cw_valid_i.value = 0
        return len(stream)

    # -----------------------------------------------------------------------
    def check(self, stream):
        counts = {"within": 0, "failed": 0, "miscorrected": 0}
        for index, cw in enumerate(stream):
            where = f"codeword {index} RS({cw.n},{cw.k}) {cw.kind} e={cw.errors} f={cw.erasures}"
            assert len(cw.out) == cw.k, f"{where}: {len(cw.out)} bytes out"
            assert cw.lasts == [0] * (cw.k - 1) + [1], f"{where}: TLAST misplaced"
            user = cw.users[0]
            assert all(u == user for u in cw.users), f"{where}: TUSER changed within the codeword"
            assert user["reserved"] == 0, f"{where}: reserved TUSER bits set"
            assert user["erasures"] == cw.erasures, f"{where}: erasures {user['erasures']}"
            assert user["frame_first"] == int(cw.frame_first), f"{where}: frame_first"
            out = bytes(cw.out)
            failed = user["failed"]

            # invariant: the sent codeword whenever 2e + f <= p
            if 2 * cw.errors + cw.erasures <= cw.p:
                counts["within"] += 1
                assert not failed and out == cw.sent[:cw.k], f"{where}: within capacity but not the sent data"
            # otherwise a codeword within the decoding radius, or a flagged failure
            if not failed:
                full = tx.rs_encode(out, cw.p)
                assert tx.rs_is_codeword(full, cw.p)
                changed = [i for i in range(cw.n) if full[i] != cw.received[i]]
                errors = [i for i in changed if not cw.erased[i]]
                assert len(changed) == user["corrected"], f"{where}: corrected {user['corrected']}, changed {len(changed)}"
                assert 2 * len(errors) + cw.erasures <= cw.p, f"{where}: output outside the decoding radius"
                if out != cw.sent[:cw.k]:
                    counts["miscorrected"] += 1
            else:
                counts["failed"] += 1
                assert user["corrected"] == 0, f"{where}: failed with corrected {user['corrected']}"
                assert out == cw.received[:cw.k], f"{where}: failed codeword not passed through"

            # reedsolo bounded-distance decode
            if cw.expected is None:
                assert failed, f"{where}: reedsolo fails, decoder does not"
            else:
                assert not failed and out == cw.expected[:cw.k], f"{where}: differs from reedsolo"

            # status pulse
            assert cw.status is not None, f"{where}: no status pulse"
            assert cw.status == (failed, int(user["corrected"] > 0), cw.erasures % 256), \
                f"{where}: status {cw.status}"
        return counts


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------
@cocotb.test()
async def random_codes(dut):
    """Random codes and errata at, below and beyond capacity, gaps and backpressure."""
    bench = await setup(dut, 11)
    check_reference_tools(bench.rng)
    stream = random_stream(bench.rng, 120)
    await bench.run(stream, in_share=0.8, out_share=0.7)
    counts = bench.check(stream)
    dut._log.info(f"random codes: {counts}")
    assert counts["failed"] > 0 and counts["within"] > 0


@cocotb.test()
async def small_codes(dut):
    """Short codes, n from 3, where the pipeline latency is many codewords long."""
    bench = await setup(dut, 12)
    stream = random_stream(bench.rng, 200, small=True)
    await bench.run(stream, in_share=0.9, out_share=0.8)
    counts = bench.check(stream)
    dut._log.info(f"small codes: {counts}")


@cocotb.test()
async def back_to_back(dut):
    """Code changes between back-to-back codewords with ready always high."""
    bench = await setup(dut, 13)
    rng = bench.rng
    stream = []
    for index in range(60):
        n, p = random_code(rng, small=(index % 3 == 0))
        stream.append(make_codeword(rng, n, p, rng.choice(["below", "at", "beyond"]), index % 4 == 0))
    await bench.run(stream)
    bench.check(stream)


@cocotb.test()
async def backpressure(dut):
    """Long output stalls: the decoder fills up, stops taking input, and loses nothing."""
    bench = await setup(dut, 14)
    stream = random_stream(bench.rng, 50)
    stream += random_stream(bench.rng, 50, small=True)
    await bench.run(stream, in_share=1.0, out_share=0.25)
    bench.check(stream)


@cocotb.test()
async def erasure_limits(dut):
    """Erasures only: f = p, f = p + 1, f above 32, every byte erased."""
    bench = await setup(dut, 15)
    rng = bench.rng
    stream = []
    for n, p in [(255, 32), (33, 32), (40, 2), (200, 17), (5, 4)]:
        k = n - p
        for f in sorted({p, p - 1, p + 1, min(n, 40), n}):
            if f < 0 or f > n:
                continue
            sent = tx.rs_encode(bytes(rng.randrange(256) for _ in range(k)), p)
            positions = rng.sample(range(n), f)
            received = bytearray(sent)
            erased = [False] * n
            for q in positions:
                erased[q] = True
                received[q] ^= rng.randrange(0, 256)
            cw = Codeword(n, p, f == p, f"erasures {f}", sent, bytes(received), erased, 0)
            cw.expected, _ = tx.rs_decode(cw.received, p, positions)
            stream.append(cw)
    await bench.run(stream, in_share=0.9, out_share=0.9)
    bench.check(stream)


async def measure(dut, seed, n, p, count):
    """Bytes per cycle in the steady state with valid and ready always high."""
    bench = await setup(dut, seed)
    kinds = ["clean", "below", "at", "beyond", "erasure_overflow"]
    stream = [make_codeword(bench.rng, n, p, kinds[i % len(kinds)]) for i in range(count)]
    peak = {"data": 0, "error": 0, "codewords": 0}
    flight = [0]

    def probe():
        peak["data"] = max(peak["data"], 256 - int(dut.u_syndrome.free_words_q.value))
        peak["error"] = max(peak["error"], 128 - int(dut.u_chien.free_words_q.value))
        flight[0] += int(dut.u_syndrome.allocate.value) - int(dut.u_output.out_syn_release_o.value)
        peak["codewords"] = max(peak["codewords"], flight[0])

    await bench.run(stream, probe=probe)
    bench.check(stream)
    skip = min(8, count // 4)
    first = stream[skip]
    last = stream[count - skip - 1]
    in_rate = (last.last_in_cycle - first.last_in_cycle) and \
        n * (count - 2 * skip - 1) / (last.last_in_cycle - first.last_in_cycle)
    out_spacing = (last.first_out_cycle - first.first_out_cycle) / (count - 2 * skip - 1)
    latency = [cw.first_out_cycle - cw.last_in_cycle for cw in stream]
    dut._log.info(f"RS({n},{n - p}): {in_rate:.4f} input bytes per cycle, "
                  f"{out_spacing:.2f} cycles per codeword out, latency first {latency[0]} "
                  f"steady {latency[skip]}..{max(latency[skip:-skip])} cycles, peak ring use "
                  f"{peak['data']} data words, {peak['error']} error words, {peak['codewords']} codewords")
    # each stage may spend one cycle of overhead per codeword
    assert in_rate >= n / (n + 1), f"input rate {in_rate:.4f} below n/(n+1)"
    assert out_spacing <= n + 1, f"output {out_spacing:.2f} cycles per codeword"
    return in_rate, latency


@cocotb.test()
async def throughput_33_32(dut):
    await measure(dut, 21, 33, 32, 48)


@cocotb.test()
async def throughput_255(dut):
    await measure(dut, 22, 255, 32, 16)


@cocotb.test()
async def throughput_short(dut):
    await measure(dut, 23, 3, 2, 120)


@cocotb.test()
async def latency(dut):
    """Last input byte to first output byte of a codeword entering an idle decoder."""
    bench = await setup(dut, 24)
    rng = bench.rng
    stream = []
    for n, p in [(33, 32), (255, 32), (3, 2), (100, 16)]:
        stream.append(make_codeword(rng, n, p, "clean"))
        for f in (p, 0):
            sent = tx.rs_encode(bytes(rng.randrange(256) for _ in range(n - p)), p)
            received = bytearray(sent)
            erased = [False] * n
            positions = rng.sample(range(n), f + (p - f) // 2)
            for q in positions[:f]:
                erased[q] = True
            for q in positions[f:]:
                received[q] ^= rng.randrange(1, 256)
            cw = Codeword(n, p, False, f"f={f}", sent, bytes(received), erased, len(positions) - f)
            cw.expected, _ = tx.rs_decode(cw.received, p, positions[:f])
            stream.append(cw)
    await bench.run(stream, serial=True)
    bench.check(stream)
    for cw in stream:
        cycles = cw.first_out_cycle - cw.last_in_cycle
        dut._log.info(f"RS({cw.n},{cw.k}) e={cw.errors} f={cw.erasures}: latency {cycles} cycles")
        # bound from the stage budgets, with f and the error count capped at p and p/2
        bound = 16 + cw.n + cw.p + min(cw.erasures, cw.p) + min(cw.errors, cw.p // 2)
        assert cycles <= bound, f"latency {cycles} above {bound}"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-traffic, then a codeword offered in the first cycle after reset."""
    bench = await setup(dut, 31)
    rng = bench.rng
    stream = random_stream(rng, 20)
    await bench.run(stream, in_share=0.9, out_share=0.6, stop_after=900)
    await bench.reset(3)
    # nothing from before the reset may leave
    stream = random_stream(rng, 20)
    stream += random_stream(rng, 20, small=True)
    await bench.run(stream, in_share=0.9, out_share=0.8)
    bench.check(stream)
