"""Ingest unit bench: DC removal, AGC and the blockage detector against the model."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from frontend_bench import (
    constant_envelope,
    noise,
    pack_adc,
    psk,
    quantize,
    reset,
    rms_db,
    start,
    unpack_sample,
    valid_pattern,
)
from ingest_model import IngestConfig, IngestModel
from mf_model import rrc_taps

WINDOW = 64
LATENCY = 2 * WINDOW + 12  # samples from input to output register
DC_STAGE = 2 * WINDOW + 10  # samples from input to the DC step


async def stream(dut, config, samples, rng, density=1.0, reloads=(), trial=range(0), sample_tags=None,
                 decisions=None, lock_from=None, lock_spans=(), derotator_phase=0):
    """Drive samples and collect outputs with the detector's tag; a reload is pulsed in an idle
    cycle just before the input sample with the given index. The trial input is high from the
    cycle of the first sample in trial to that of the last. decisions maps an input sample index
    to the decided phase (2 pi = 2^16) sent in that sample's cycle; the carrier lock input is high
    from the cycle of input sample lock_from on and over each (first, end) input sample span of
    lock_spans, and the derotator phase is held over the run. sample_tags gets the tag that
    travels with each output sample."""
    dut.cfg_i.value = config.packed()
    dut.acq_ingest_reload_i.value = 0
    dut.acq_ingest_trial_i.value = 0
    dut.crec_ingest_lock_i.value = 0
    dut.crec_ingest_decision_valid_i.value = 0
    dut.crec_ingest_decision_phase_i.value = 0
    dut.derot_ingest_phase_i.value = derotator_phase
    decisions = decisions or {}
    reloads = sorted(reloads)
    outputs = []
    input_cycles = []
    output_cycles = []
    saturations = np.zeros(4, dtype=int)
    index = 0
    cycle = 0
    idle = 0
    while idle < 8:
        await FallingEdge(dut.clk_i)
        cycle += 1
        if dut.ingest_derot_valid_o.value:
            re, im, blocked = unpack_sample(dut.ingest_derot_sample_o.value)
            detector = int(dut.ingest_acq_blocked_o.value)
            if len(outputs) + LATENCY not in trial:
                assert detector == blocked, f"output {len(outputs)}: tag {blocked}, detector {detector}"
            outputs.append(((re, im), bool(detector)))
            if sample_tags is not None:
                sample_tags.append(bool(blocked))
            output_cycles.append(cycle)
        flags = int(dut.saturate_o.value)
        saturations += [(flags >> bit) & 1 for bit in range(4)]
        dut.acq_ingest_reload_i.value = 0
        dut.sample_valid_i.value = 0
        dut.crec_ingest_decision_valid_i.value = 0
        if reloads and reloads[0] == index:
            dut.acq_ingest_reload_i.value = 1
            reloads.pop(0)
        elif index < len(samples) and valid_pattern(rng, density):
            dut.sample_i.value = pack_adc(*samples[index])
            dut.sample_valid_i.value = 1
            dut.acq_ingest_trial_i.value = int(index in trial)
            locked = any(first <= index < end for first, end in lock_spans)
            dut.crec_ingest_lock_i.value = int(locked or (lock_from is not None and index >= lock_from))
            if index in decisions:
                dut.crec_ingest_decision_valid_i.value = 1
                dut.crec_ingest_decision_phase_i.value = decisions[index] & 0xFFFF
            input_cycles.append(cycle)
            index += 1
        if index == len(samples):
            idle += 1
    return outputs, input_cycles, output_cycles, saturations


def compare(outputs, expected, label):
    assert 0 < len(outputs) <= len(expected), f"{label}: {len(outputs)} outputs, model has {len(expected)}"
    for index, (got, want) in enumerate(zip(outputs, expected)):
        assert got == want, f"{label}: sample {index} got {got}, model {want}"


def tag_runs(tags):
    """[(first, last)] of each run of blocked tags."""
    runs = []
    start_index = None
    for index, tag in enumerate(tags):
        if tag and start_index is None:
            start_index = index
        if not tag and start_index is not None:
            runs.append((start_index, index - 1))
            start_index = None
    if start_index is not None:
        runs.append((start_index, len(tags) - 1))
    return runs


def with_dc(samples, dc):
    return [(re + dc[0], im + dc[1]) for re, im in samples]


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def ingest_model_match(dut):
    """Every output sample and tag equals the model over gaps, a weaker return
    and a reload, with sparse valids and a DC offset."""
    rng = np.random.default_rng(11)
    await start(dut)
    floor = 60
    segments = [
        psk(rng, 750, 600) + noise(rng, 3000, floor),
        noise(rng, 1500, floor),
        psk(rng, 625, 600) + noise(rng, 2500, floor),
        noise(rng, 600, floor),
        psk(rng, 1100, 213) + noise(rng, 4400, floor),
        noise(rng, 800, floor),
        psk(rng, 400, 213) + noise(rng, 1600, floor),
    ]
    samples = with_dc(quantize(np.concatenate(segments), 12), (37, -21))
    config = IngestConfig(agc_shift=2, dc_shift=6, ref_shift=3)
    reloads = [9500]
    outputs, *_ = await stream(dut, config, samples, rng, density=0.7, reloads=reloads)
    expected = IngestModel(config).run(samples, reloads)
    compare(outputs, expected, "model match")
    assert len(outputs) == len(samples) - LATENCY
    assert any(tag for _, tag in outputs) and not all(tag for _, tag in outputs)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def ingest_hysteresis(dut):
    """Entry below the entry ratio, no exit between the ratios, exit above the
    exit ratio, each within the window of the level change."""
    rng = np.random.default_rng(12)
    await start(dut)
    amplitude = 800
    levels = [1.0, 0.25, 0.05, 0.25, 1.0]  # power against the learned reference
    length = 1000
    signal = np.concatenate([constant_envelope(rng, length, amplitude * np.sqrt(level)) for level in levels])
    samples = quantize(signal, 12)
    config = IngestConfig(enter_threshold=0x2000, exit_threshold=0x8000, agc_shift=4, dc_shift=0, ref_shift=12)
    outputs, *_ = await stream(dut, config, samples, rng, density=1.0)
    expected = IngestModel(config).run(samples)
    compare(outputs, expected, "hysteresis")

    runs = tag_runs([tag for _, tag in outputs])
    # the start-up windows have no reference yet and are never blocked
    assert len(runs) == 1, f"blocked runs {runs}"
    first, last = runs[0]
    enter_level, exit_level = 2 * length, 4 * length
    # entry once 5/8 of the window is at 0.05, exit once 1/3 is back at 1.0
    assert abs(first - (enter_level + 40 - (WINDOW - 1))) <= 2, f"entry run starts at {first}"
    assert abs(last - (exit_level + 21)) <= 2, f"exit run ends at {last}"
    # the 0.25 level before entry never blocks, and after entry never releases
    assert first > length * 2 - WINDOW and last > 3 * length + WINDOW


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def ingest_reload(dut):
    """A return 9 dB weaker stays blocked until the reload pulse; after it the
    reference follows the new level, so a later fade enters and leaves."""
    rng = np.random.default_rng(13)
    await start(dut)
    floor = 50
    clear = psk(rng, 750, 700) + noise(rng, 3000, floor)
    tunnel = noise(rng, 2000, floor)
    weak = psk(rng, 1500, 700 * 10 ** (-9 / 20)) + noise(rng, 6000, floor)
    fade = noise(rng, 1000, floor)
    after = psk(rng, 500, 700 * 10 ** (-9 / 20)) + noise(rng, 2000, floor)
    samples = quantize(np.concatenate([clear, tunnel, weak, fade, after]), 12)
    config = IngestConfig(agc_shift=2, dc_shift=6, ref_shift=4)
    reload_at = 3000 + 2000 + 3000
    outputs, *_ = await stream(dut, config, samples, rng, density=0.8, reloads=[reload_at])
    expected = IngestModel(config).run(samples, [reload_at])
    compare(outputs, expected, "reload")

    tags = [tag for _, tag in outputs]
    # stuck from the tunnel up to the reload
    assert all(tags[3100:reload_at - WINDOW]), "weak return left the blocked state without a reload"
    # clear within two windows of the reload and up to the fade
    release = next(index for index in range(reload_at - WINDOW, len(tags)) if not tags[index])
    assert release <= reload_at + WINDOW, f"released at {release}"
    fade_start = 3000 + 2000 + 6000
    assert not any(tags[reload_at + 2 * WINDOW:fade_start - WINDOW])
    # the fade blocks, and the weak level afterwards releases against the new reference
    assert all(tags[fade_start + WINDOW:fade_start + 1000 - WINDOW])
    assert not any(tags[fade_start + 1000 + 2 * WINDOW:])
    # the AGC has pulled the weak signal to the target before the fade
    settled = [value for value, _ in outputs[fade_start - 1000:fade_start - WINDOW]]
    assert abs(rms_db(settled) - 20 * np.log10(config.agc_target)) < 0.5


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def ingest_trial(dut):
    """While a trial runs, the samples of a return 9 dB weaker leave untagged, but the detector,
    its reference, the AGC and DC holds and the tag to the controller go on as without it, until
    the reload."""
    rng = np.random.default_rng(17)
    await start(dut)
    floor = 50
    clear = psk(rng, 750, 700) + noise(rng, 3000, floor)
    tunnel = noise(rng, 2000, floor)
    weak = psk(rng, 1500, 700 * 10 ** (-9 / 20)) + noise(rng, 6000, floor)
    samples = quantize(np.concatenate([clear, tunnel, weak]), 12)
    config = IngestConfig(agc_shift=2, dc_shift=6, ref_shift=4)
    trial = range(6000, 8300)
    reload_at = 8000
    tags = []
    outputs, *_ = await stream(dut, config, samples, rng, density=0.8, reloads=[reload_at], trial=trial,
                               sample_tags=tags)
    expected = IngestModel(config).run(samples, [reload_at])
    compare(outputs, expected, "trial")

    detector = [tag for _, tag in outputs]
    for index, (tag, blocked) in enumerate(zip(tags, detector)):
        masked = index + LATENCY in trial
        assert tag == (blocked and not masked), f"output {index}: tag {tag}, detector {blocked}, trial {masked}"
    # the detector stays blocked through the trial up to the reload
    assert all(detector[3100:reload_at - WINDOW]), "the trial moved the detector"
    assert not any(tags[6000 - LATENCY:reload_at - WINDOW]), "samples tagged during the trial"
    assert all(tags[3100:6000 - LATENCY]), "samples untagged before the trial"


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def ingest_hold(dut):
    """DC estimate, reference and gain hold through a gap whose noise carries
    another DC offset, so the samples after the return keep level and DC."""
    rng = np.random.default_rng(14)
    await start(dut)
    signal = psk(rng, 1500, 500) + noise(rng, 6000, 20)
    gap = noise(rng, 3000, 20) + 100
    back = psk(rng, 500, 500) + noise(rng, 2000, 20)
    samples = with_dc(quantize(np.concatenate([signal, gap, back]), 12), (-60, 45))
    config = IngestConfig(agc_shift=1, dc_shift=10, ref_shift=3)
    outputs, *_ = await stream(dut, config, samples, rng, density=0.6)
    expected = IngestModel(config).run(samples)
    compare(outputs, expected, "hold")

    tags = [tag for _, tag in outputs]
    assert all(tags[6000 + WINDOW:9000 - WINDOW]), "the gap was not blocked"
    release = next(index for index in range(6100, len(tags)) if not tags[index])
    before = [value for value, _ in outputs[5000:6000 - WINDOW]]
    after = [value for value, _ in outputs[release:release + 1000]]
    assert abs(rms_db(after) - rms_db(before)) < 0.5, f"level moved by {rms_db(after) - rms_db(before):.2f} dB"
    # A DC estimate that followed the gap would sit 100 LSB (20 % of the RMS)
    # off; the sample mean of 1000 samples alone varies by about 3 %.
    rms = 10 ** (rms_db(after) / 20)
    mean = np.mean([complex(*value) for value in after])
    assert abs(mean) < 0.08 * rms, f"DC after the gap {abs(mean) / rms:.3f} of the RMS"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def ingest_alignment(dut):
    """Exact zeros in a gap reach the output tagged; the tag extends at most a
    window past them on each side; latency is 2 x WINDOW + 12 samples and one cycle."""
    rng = np.random.default_rng(15)
    await start(dut)
    gap_start, gap_length = 2000, 500
    signal = constant_envelope(rng, 4000, 900)
    signal[gap_start:gap_start + gap_length] = 0
    samples = quantize(signal, 12)
    config = IngestConfig(agc_shift=3, dc_shift=0, ref_shift=6)
    outputs, input_cycles, output_cycles, _ = await stream(dut, config, samples, rng, density=1.0)
    expected = IngestModel(config).run(samples)
    compare(outputs, expected, "alignment")

    assert len(outputs) == len(samples) - LATENCY
    for index, cycle in enumerate(output_cycles):
        assert cycle == input_cycles[index + LATENCY] + 1, f"output {index} at cycle {cycle}"
    zeros = [index for index, (value, _) in enumerate(outputs) if value == (0, 0)]
    assert zeros == list(range(gap_start, gap_start + gap_length))
    runs = tag_runs([tag for _, tag in outputs])
    first, last = runs[-1]
    assert gap_start - WINDOW <= first <= gap_start
    assert gap_start + gap_length - 1 <= last <= gap_start + gap_length + WINDOW


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def ingest_agc(dut):
    """From reset at three input levels the output settles to the RMS target
    with the DC offset removed, and nothing saturates."""
    rng = np.random.default_rng(16)
    await start(dut)
    config = IngestConfig(agc_shift=0, dc_shift=10, ref_shift=4)
    target_db = 20 * np.log10(config.agc_target)
    for level in (30, 300, 1500):
        samples = quantize(psk(rng, 1000, level) + noise(rng, 4000, level / 20), 12)
        outputs, _, _, saturations = await stream(dut, config, samples, rng, density=1.0)
        expected = IngestModel(config).run(samples)
        compare(outputs, expected, f"agc level {level}")
        settled = [value for value, _ in outputs[-1000:]]
        error = rms_db(settled) - target_db
        assert abs(error) < 0.25, f"level {level}: output {error:+.2f} dB from target"
        assert saturations[2] == 0, f"level {level}: {saturations[2]} output saturations"
        # reset in mid-stream, then the next level from a cold start
        await reset(dut)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def ingest_dc(dut):
    """A DC offset twice the signal RMS is removed to 30 dB below itself. The
    estimate's own noise, RMS * sqrt(2^-dc_shift / 2), is 34 dB below the
    offset here."""
    rng = np.random.default_rng(17)
    await start(dut)
    level, offset = 30, (50, -40)
    samples = with_dc(quantize(constant_envelope(rng, 6000, level), 12), offset)
    config = IngestConfig(agc_shift=2, dc_shift=8, ref_shift=4)
    outputs, *_ = await stream(dut, config, samples, rng, density=0.9)
    expected = IngestModel(config).run(samples)
    compare(outputs, expected, "dc")
    settled = [complex(*value) for value, _ in outputs[-2000:]]
    gain = np.sqrt(np.mean(np.abs(settled) ** 2)) / level
    residual = abs(np.mean(settled)) / gain
    suppression = 20 * np.log10(abs(complex(*offset)) / residual)
    assert suppression > 30, f"DC suppressed by only {suppression:.1f} dB"


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def ingest_dc_startup(dut):
    """With the reset AGC register (DC loop shift 14) an offset of 1.5 times the signal RMS,
    present from the first sample, is gone from the output within 512 samples of the first one,
    where the first frequency search after reset takes its frames, and stays below the 0.1 of
    the RMS that the search stands while the loop moves up its gears. An offset of three times
    the RMS is not learned into the first blockage reference."""
    rng = np.random.default_rng(18)
    await start(dut)
    level = 450
    offset = (int(round(1.5 * level * np.cos(0.7))), int(round(1.5 * level * np.sin(0.7))))
    samples = with_dc(quantize(psk(rng, 5000, level) + noise(rng, 20000, level / 10), 12), offset)
    config = IngestConfig(agc_shift=2, dc_shift=14, ref_shift=10)
    outputs, _, _, saturations = await stream(dut, config, samples, rng, density=0.9)

    # residual DC in the output, against the AC RMS of the same samples
    values = np.array([complex(*value) for value, _ in outputs])
    for first, last in ((512, 1536), (1536, 4096), (8192, 16384)):
        stretch = values[first:last]
        residual = abs(np.mean(stretch)) / np.sqrt(np.mean(np.abs(stretch - np.mean(stretch)) ** 2))
        dut._log.info("outputs %d to %d: residual DC %.4f of the RMS", first, last, residual)
        assert residual < 0.08, f"outputs {first} to {last}: residual DC {residual:.3f} of the RMS"
    assert not any(tag for _, tag in outputs[LATENCY:]), "the removed offset was taken for a blockage"
    assert saturations[2] == 0, f"{saturations[2]} output saturations"

    expected = IngestModel(config).run(samples)
    compare(outputs, expected, "dc start-up")

    # An offset of three times the RMS, once removed, would leave a window energy a tenth of a
    # reference learned with it, below the entry ratio of 1/8.
    await reset(dut)
    level = 200
    samples = with_dc(quantize(psk(rng, 1500, level) + noise(rng, 6000, level / 10), 12), (420, -424))
    outputs, *_ = await stream(dut, config, samples, rng, density=0.9)
    assert not any(tag for _, tag in outputs[LATENCY:]), "the removed offset was taken for a blockage"
    compare(outputs, IngestModel(config).run(samples), "dc start-up, three times the RMS")


def repeated_bursts(rng, level, bursts, symbols, repeated, lead):
    """QPSK bursts whose first repeated symbols are the same in every burst, the first lead of them
    on one point, so the stream has a mean. Returns the samples, pulse-shaped at four per symbol
    with the given RMS, and the symbols."""
    fixed = rng.integers(0, 4, repeated)
    fixed[:lead] = 0
    points = np.concatenate([np.concatenate([fixed, rng.integers(0, 4, symbols - repeated)])
                             for _ in range(bursts)])
    values = np.exp(1j * (np.pi / 4 + np.pi / 2 * points))
    upsampled = np.zeros(len(values) * 4, dtype=complex)
    upsampled[::4] = values
    taps = rrc_taps(0.35)
    shaped = np.convolve(upsampled, taps, mode="same")
    return shaped * (level / np.sqrt(np.mean(np.abs(shaped) ** 2))), values


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def ingest_dc_decisions(dut):
    """Bursts of 352 QPSK symbols whose first 160 repeat in every burst, with a mean of 0.31 of the
    RMS over them, on top of a real offset. With the carrier locked and every symbol's decided
    direction sent 80 samples after its samples took their DC step, the loop learns the real offset
    alone. The gear drops back to 10 at the first step. Without the carrier lock the decisions are
    ignored, bit-exact with the model of the loop without them."""
    rng = np.random.default_rng(23)
    await start(dut)
    level, bursts, symbols, repeated, lead = 400, 20, 352, 160, 48
    offset = (60, -35)
    shaped, values = repeated_bursts(rng, level, bursts, symbols, repeated, lead)
    samples = with_dc(quantize(shaped + noise(rng, len(shaped), level / 10), 12), offset)
    mean = abs(np.mean(values[:repeated]))
    config = IngestConfig(agc_shift=2, dc_shift=12, ref_shift=10)
    # The derotator phase is added to the decided phase, and symbol k is centred on sample 4 k.
    derotator_phase = 0x3000
    decided = np.round(np.angle(values) / (2 * np.pi) * 65536).astype(int) - derotator_phase
    lock_from = 12000
    decisions = {4 * k + DC_STAGE + 80: int(decided[k]) for k in range(len(values))
                 if 4 * k + DC_STAGE + 80 >= lock_from}

    # estimate and gear of the loop at every input sample
    estimates = []
    gears = []

    async def probe():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.sample_valid_i.value:
                estimates.append(complex(dut.dc_q[0].value.to_signed(), dut.dc_q[1].value.to_signed()) / 2**20)
                gears.append(int(dut.gear_q.value))

    watcher = cocotb.start_soon(probe())
    outputs, *_ = await stream(dut, config, samples, rng, density=0.8, decisions=decisions, lock_from=lock_from,
                               derotator_phase=derotator_phase)
    watcher.cancel()
    assert len(outputs) > 0

    # the gear is 13 when the lock comes and drops back to 10 at the first step
    assert gears[lock_from - 1] == 13, f"gear {gears[lock_from - 1]} before the lock"
    assert min(gears[lock_from:lock_from + 16]) == 10, f"gears after the lock {gears[lock_from:lock_from + 16]}"

    # The estimate against the real offset, before the lock and over the last four bursts. The
    # decision of a symbol comes 80 samples after its step, so a run of equal symbols moves the
    # estimate by up to 80 / 2^12 of the amplitude (0.02) until their decisions arrive.
    truth = complex(*offset)
    before = abs(np.mean(estimates[lock_from - 2000:lock_from]) - truth) / level
    after = np.array(estimates[-4 * symbols * 4:]) - truth
    bias = abs(np.mean(after)) / level
    spread = np.sqrt(np.mean(np.abs(after) ** 2)) / level
    dut._log.info("repeated-symbol mean %.3f of the RMS, %.3f over the stream; estimate error before the lock "
                  "%.4f, over the last four bursts mean %.4f, RMS %.4f, largest %.4f of the RMS", mean,
                  abs(np.mean(values)), before, bias, spread, np.max(np.abs(after)) / level)
    assert before > 0.08, f"estimate error {before:.4f} of the RMS before the lock, the stream mean is learned"
    assert bias < 0.005, f"estimate error {bias:.4f} of the RMS on average with the decisions"
    assert spread < 0.015, f"estimate error RMS {spread:.4f} of the RMS with the decisions"

    # the same decisions without the carrier lock take no step
    await reset(dut)
    unlocked, *_ = await stream(dut, config, samples, rng, density=0.8, decisions=decisions,
                                derotator_phase=derotator_phase)
    compare(unlocked, IngestModel(config).run(samples), "decisions without the carrier lock")


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def ingest_dc_gear_once(dut):
    """A decision for every symbol over a lock that drops twice, for 2,000 and then 5,000 samples.
    The first step after reset drops the gear from 13 to 10, and from there it only climbs: the
    returns of the lock, at gears 13 and 14, keep it."""
    rng = np.random.default_rng(31)
    await start(dut)
    level, bursts, symbols, repeated, lead = 400, 29, 352, 160, 48
    shaped, values = repeated_bursts(rng, level, bursts, symbols, repeated, lead)
    samples = quantize(shaped + noise(rng, len(shaped), level / 10), 12)
    config = IngestConfig(agc_shift=2, dc_shift=12, ref_shift=10)
    decided = np.round(np.angle(values) / (2 * np.pi) * 65536).astype(int)
    decisions = {4 * k + DC_STAGE + 80: int(decided[k]) for k in range(len(values))}
    spans = [(12000, 20000), (22000, 30000), (35000, 40000)]

    gears = []

    async def probe():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.sample_valid_i.value:
                gears.append(int(dut.gear_q.value))

    watcher = cocotb.start_soon(probe())
    await stream(dut, config, samples, rng, density=0.8, decisions=decisions, lock_spans=spans)
    watcher.cancel()

    dut._log.info("gear before each lock span %s, lowest over its first 16 samples %s",
                  [gears[first - 1] for first, _ in spans], [min(gears[first:first + 16]) for first, _ in spans])
    for (first, _), gear in zip(spans, (13, 13, 14)):
        assert gears[first - 1] == gear, f"gear {gears[first - 1]} before the lock at sample {first}"
    assert min(gears[12000:12016]) == 10, "no drop at the first step after reset"
    falls = [index for index in range(12017, len(gears)) if gears[index] < gears[index - 1]]
    assert not falls, f"the gear fell again at samples {falls[:4]}"
