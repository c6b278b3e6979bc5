"""Path tests: cold acquisition with a DC offset at the sample input from the first sample on, the DC loop
with the carrier at DC (the shortest payloads included, and a carrier that drifts to DC while tracking), and
the direction of each decided symbol at the ingest input."""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from path_bench import TOK_BYTE, TOK_START, PathBench, Stimulus, frames_covering, make_stimulus
from path_cocotb import FCW_PER_RS, PSK8, QPSK, Case, config, report_errors, token_errors
from model.bglmodel import channel as chm
from model.bglmodel import transaction as tx

LEVEL = 450.0  # complex RMS of the signal in ADC LSBs
DC_PHASE = 0.7
SEARCH_TWO_FRAMES = 0x02000002
BIN_RS = 1 / 256  # one search bin with M = 4, in Rs


def dc_stimulus(case, dc_rms):
    """The channel's samples with a constant offset of dc_rms times the signal RMS added before the ADC,
    and the same samples without it for the floating-point model."""
    rng = np.random.default_rng(case.seed)
    specs = frames_covering(case.code, case.modulations, case.symbols, rng)
    schedule = tx.build_schedule(list(specs), np.random.default_rng(case.seed), 0)
    channel = chm.Channel(seed=case.seed, rolloff=case.rolloff, esn0_db=case.esn0_db, frequency=case.offset,
                          clock_ppm=case.ppm, phase=0.3 + case.seed, timing=0.37, level=LEVEL)
    x = channel.run(tx.k_to_complex(schedule.symbols_k()))
    re, im, clipped = chm.quantize(x + dc_rms * LEVEL * np.exp(1j * DC_PHASE))
    assert clipped == 0, f"{clipped} samples reached a rail"
    clean = Stimulus(schedule, channel, *chm.quantize(x))
    return Stimulus(schedule, channel, re, im, clipped), clean


async def check_dc_case(dut, case, dc_rms):
    stimulus, clean = dc_stimulus(case, dc_rms)
    bench = PathBench(dut, stimulus, config(case, SEARCH=SEARCH_TWO_FRAMES), seed=case.seed)
    await bench.start()
    await bench.run(int(len(stimulus.re) * 1.3) + 20000)
    errors = []

    # the first search must take the carrier's own line
    lines = [(sample, total / FCW_PER_RS) for sample, found, total in bench.observed.search if found]
    dut._log.info("DC offset %.1f x RMS, carrier %+.4f Rs: lines found %s", dc_rms, case.offset,
                  ", ".join(f"{line:+.4f} Rs at symbol {sample / 4:.0f}" for sample, line in lines) or "none")
    if not lines:
        errors.append("no line found")
    elif abs(lines[0][1] - case.offset) > BIN_RS / 2:
        errors.append(f"first line {lines[0][1]:+.4f} Rs for a carrier at {case.offset:+.4f} Rs")
    errors += token_errors(dut, bench, stimulus, case)
    errors += report_errors(dut, bench, clean, case)
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def dc_offset_1x(dut):
    """QPSK at 20 dB, carrier +0.036 Rs, DC offset of the signal RMS, reset AGC register."""
    await check_dc_case(dut, Case("dc_offset_1x", QPSK, 0.036, 0.0, esn0_db=20.0, seed=41), 1.0)


@cocotb.test()
async def dc_offset_1p5x(dut):
    """QPSK at 20 dB, carrier -0.0555 Rs, DC offset of 1.5 times the signal RMS, reset AGC register."""
    await check_dc_case(dut, Case("dc_offset_1p5x", QPSK, -0.0555, 0.0, esn0_db=20.0, seed=68), 1.5)


async def run_dc_probed(dut, bench, stimulus):
    """Run the bench over the stimulus and return the ingest DC estimate of both rails, read once every
    256 cycles, each with the sample position at which it was read."""
    await bench.start()
    estimates = []

    async def probe():
        ingest = dut.u_ingest
        while True:
            for _ in range(256):
                await RisingEdge(dut.clk_i)
            await ReadOnly()
            estimate = complex(ingest.dc_q[0].value.to_signed(), ingest.dc_q[1].value.to_signed()) / 2**20
            estimates.append((bench.position, estimate))

    cocotb.start_soon(probe())
    await bench.run(int(len(stimulus.re) * 1.3) + 20000)
    return estimates


# carrier at DC: the unique word and header repeat in every burst and give the input a mean
CARRIER_AT_DC_CODE = tx.Code(48, 16, 1, 2)
CARRIER_AT_DC_FRAMES = 24
SETTLED_SYMBOL = 8192  # the loop runs at the reset shift of 14 from about here on
BIAS_LIMIT = 0.04  # of the signal RMS, against a UW and header mean of about 0.07


async def check_repeated_mean(dut, name, frequency, seed):
    """QPSK at 20 dB, 20 ppm, bursts of RS(48,32) with D = 2, DEMAP = 185, reset AGC register, with the
    carrier where the unique words and headers put a mean at DC. The DC estimate must not learn it."""
    specs = [(CARRIER_AT_DC_CODE, [QPSK] * CARRIER_AT_DC_CODE.depth)] * CARRIER_AT_DC_FRAMES
    channel = dict(rolloff=0.20, esn0_db=20.0, frequency=frequency, clock_ppm=20.0, phase=0.3 + seed,
                   timing=0.37, level=LEVEL)
    stimulus = make_stimulus(specs, seed, channel)
    case = Case(name, QPSK, frequency, 20.0, esn0_db=20.0, seed=seed)
    bench = PathBench(dut, stimulus, config(case, SEARCH=SEARCH_TWO_FRAMES, DEMAP=185), seed=seed)
    estimates = await run_dc_probed(dut, bench, stimulus)

    # mean of the sent symbols at the carrier, which the loop would learn
    symbols = tx.k_to_complex(stimulus.schedule.symbols_k())
    turned = symbols * np.exp(2j * np.pi * frequency * np.arange(len(symbols)))
    dut._log.info("mean of the sent symbols at the carrier %.4f, of the unique words and headers alone %.4f",
                  abs(np.mean(turned)), abs(np.sum(turned[np.concatenate(
                      [np.arange(start, start + 160) for start in stimulus.schedule.burst_start])]) / len(symbols)))
    settled_sample = stimulus.channel.sample_of_symbol(SETTLED_SYMBOL)
    settled = np.array([value for sample, value in estimates if sample >= settled_sample])
    bias = np.sqrt(np.mean(np.abs(settled) ** 2)) / LEVEL
    dut._log.info("DC estimate from symbol %d on: RMS %.4f of the signal RMS, largest %.4f", SETTLED_SYMBOL, bias,
                  np.max(np.abs(settled)) / LEVEL)

    # codewords of the frames from the settled symbol on: frame byte j = b * n + i is in codeword j % C
    erasures = {}
    burst = index = None
    for _, token in bench.observed.tokens:
        if token["kind"] == TOK_START:
            burst, index = token["desc"], 0
        elif token["kind"] == TOK_BYTE and burst is not None:
            byte = burst["b"] * CARRIER_AT_DC_CODE.n + index
            key = (burst["frame_count"], byte % CARRIER_AT_DC_CODE.codewords)
            erasures[key] = erasures.get(key, 0) + token["erased"]
            index += 1
    first_frame = next(frame.frame_count for frame_index, frame in enumerate(stimulus.schedule.frames)
                       if stimulus.schedule.burst_start[frame_index * CARRIER_AT_DC_CODE.depth] >= SETTLED_SYMBOL)
    late = [count for (frame, _), count in sorted(erasures.items()) if frame >= first_frame]
    dut._log.info("erasures per codeword from frame %d on (p = %d): %s", first_frame, CARRIER_AT_DC_CODE.p,
                  " ".join(str(count) for count in late))
    assert settled.size, "no estimate after the settled symbol"
    assert bias < BIAS_LIMIT, f"DC estimate RMS {bias:.4f} of the signal RMS from symbol {SETTLED_SYMBOL} on"


@cocotb.test()
async def carrier_at_dc(dut):
    """The carrier at -3e-5 Rs: from symbol 8,192 on the DC estimate RMS stays below 0.04 of the signal
    RMS, where the mean of the repeated parts is about 0.07."""
    await check_repeated_mean(dut, "carrier_at_dc", -3e-5, 1)


# carrier on a burst-rate line: the unique word and header repeat every 352 symbols, so with the carrier at
# k / 352 Rs their mean lands at DC as it does with the carrier at DC, while the FCW is far from DC
BURST_SYMBOLS = tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(CARRIER_AT_DC_CODE.payload_bytes, QPSK)


@cocotb.test()
async def carrier_on_burst_line(dut):
    """The carrier on the third burst-rate line, 3/352 Rs (8.5e-3 Rs): from symbol 8,192 on the DC
    estimate RMS stays below 0.04 of the signal RMS."""
    await check_repeated_mean(dut, "carrier_on_burst_line", 3 / BURST_SYMBOLS, 6)


# the shortest payloads at DC: the unique word and header are 160 of every 168 symbols
SHORT_CODE = tx.Code(3, 2, 1, 1)
SHORT_SYMBOLS = 16000
SHORT_DC_RMS = 0.5
SHORT_ERROR_RMS = 0.01  # of the signal RMS, against a mean of the repeated parts of about 0.15
SHORT_ERROR_LARGEST = 0.02


@cocotb.test()
async def carrier_at_dc_short(dut):
    """8PSK bursts of RS(3,1) (8 payload symbols) at 25 dB with the carrier at DC, 10 ppm, and a real DC
    offset of half the signal RMS, reset AGC register. The DC estimate must follow the real offset alone:
    from symbol 8,192 on its error has an RMS below 0.01 of the signal RMS and stays below 0.02."""
    seed = 5
    rng = np.random.default_rng(seed)
    specs = frames_covering(SHORT_CODE, PSK8, SHORT_SYMBOLS, rng)
    schedule = tx.build_schedule(list(specs), np.random.default_rng(seed), 0)
    channel = chm.Channel(seed=seed, rolloff=0.20, esn0_db=25.0, frequency=0.0, clock_ppm=10.0, phase=1.1,
                          timing=0.37, level=LEVEL)
    x = channel.run(tx.k_to_complex(schedule.symbols_k()))
    offset = SHORT_DC_RMS * LEVEL * np.exp(1j * DC_PHASE)
    re, im, clipped = chm.quantize(x + offset)
    assert clipped == 0, f"{clipped} samples reached a rail"
    stimulus = Stimulus(schedule, channel, re, im, clipped)
    case = Case("carrier_at_dc_short", PSK8, 0.0, 10.0, esn0_db=25.0, seed=seed, m_acq_log2=3)
    bench = PathBench(dut, stimulus, config(case, SEARCH=SEARCH_TWO_FRAMES), seed=seed)
    estimates = await run_dc_probed(dut, bench, stimulus)

    starts = np.array(schedule.burst_start)
    repeated = np.concatenate([np.arange(start, start + 160) for start in starts])
    symbols = tx.k_to_complex(schedule.symbols_k())
    dut._log.info("mean of the unique words and headers over the stream %.4f, first lock at sample %s",
                  abs(np.sum(symbols[repeated])) / len(symbols), bench.observed.first_lock)
    settled_sample = channel.sample_of_symbol(SETTLED_SYMBOL)
    errors = np.array([value - offset for sample, value in estimates if sample >= settled_sample]) / LEVEL
    assert errors.size, "no estimate after the settled symbol"
    spread = np.sqrt(np.mean(np.abs(errors) ** 2))
    largest = np.max(np.abs(errors))
    dut._log.info("DC estimate error from symbol %d on: RMS %.4f of the signal RMS, largest %.4f, mean %.4f",
                  SETTLED_SYMBOL, spread, largest, abs(np.mean(errors)))
    assert spread < SHORT_ERROR_RMS, f"DC estimate error RMS {spread:.4f} of the signal RMS"
    assert largest < SHORT_ERROR_LARGEST, f"DC estimate error up to {largest:.4f} of the signal RMS"


# a carrier that drifts to DC while tracking: the FCW stays where the search found the line and the loop
# integrator takes the drift, so the carrier at the ingest input ends at DC with the FCW far from it
DRIFT_START_SYMBOL = 3000
DRIFT_END_SYMBOL = 7000
DRIFT_STEP_SYMBOLS = 16
DRIFT_FRAMES = 30
DRIFT_SETTLED_SYMBOL = 10000
NEAR_DC_FCW = 1 << 20  # 9.8e-4 Rs


async def check_drift_to_dc(dut, name, start_rs, seed, gap_mean):
    steps = (DRIFT_END_SYMBOL - DRIFT_START_SYMBOL) // DRIFT_STEP_SYMBOLS
    frequency_steps = [(4 * (DRIFT_START_SYMBOL + index * DRIFT_STEP_SYMBOLS), -start_rs / steps)
                       for index in range(steps)]
    specs = [(CARRIER_AT_DC_CODE, [QPSK] * CARRIER_AT_DC_CODE.depth)] * DRIFT_FRAMES
    channel = dict(rolloff=0.20, esn0_db=20.0, frequency=start_rs, clock_ppm=20.0, phase=0.3 + seed, timing=0.37,
                   level=LEVEL, frequency_steps=frequency_steps)
    stimulus = make_stimulus(specs, seed, channel)
    case = Case(name, QPSK, start_rs, 20.0, esn0_db=20.0, seed=seed, gap_mean=gap_mean)
    bench = PathBench(dut, stimulus, config(case, SEARCH=SEARCH_TWO_FRAMES, DEMAP=185), seed=seed, gap_mean=gap_mean)
    await bench.start()

    # the estimate and the two halves of the total frequency, once every 256 cycles
    estimates = []

    async def probe():
        ingest = dut.u_ingest
        while True:
            for _ in range(256):
                await RisingEdge(dut.clk_i)
            await ReadOnly()
            estimate = complex(ingest.dc_q[0].value.to_signed(), ingest.dc_q[1].value.to_signed()) / 2**20
            estimates.append((bench.position, estimate, dut.acq_derot_fcw.value.to_signed(),
                              dut.crec_acq_integrator.value.to_signed(), int(dut.crec_acq_lock.value)))

    cocotb.start_soon(probe())
    await bench.run(int(len(stimulus.re) * (1 + gap_mean) * 1.3) + 20000)

    settled_sample = stimulus.channel.sample_of_symbol(DRIFT_SETTLED_SYMBOL)
    settled = [entry for entry in estimates if entry[0] >= settled_sample]
    assert settled, "no estimate after the settled symbol"
    values = np.array([entry[1] for entry in settled])
    bias = np.sqrt(np.mean(np.abs(values) ** 2)) / LEVEL
    fcw = np.array([entry[2] for entry in settled])
    total = fcw + np.array([entry[3] for entry in settled])
    locked = np.mean([entry[4] for entry in settled])
    dut._log.info("from symbol %d on: FCW %+.2e to %+.2e Rs, FCW plus integrator %+.2e to %+.2e Rs, locked %.3f "
                  "of the time", DRIFT_SETTLED_SYMBOL, fcw.min() / FCW_PER_RS, fcw.max() / FCW_PER_RS,
                  total.min() / FCW_PER_RS, total.max() / FCW_PER_RS, locked)
    dut._log.info("DC estimate from symbol %d on: RMS %.4f of the signal RMS, largest %.4f", DRIFT_SETTLED_SYMBOL,
                  bias, np.max(np.abs(values)) / LEVEL)

    # the case needs the FCW far from DC and the integrator holding the difference
    assert np.all(np.abs(fcw) >= NEAR_DC_FCW), "the FCW came within 9.8e-4 Rs of DC"
    assert np.all(np.abs(total) < NEAR_DC_FCW // 4), "the loop did not follow the carrier to DC"
    assert locked == 1.0, "carrier lock lost after the settled symbol"
    assert bias < BIAS_LIMIT, f"DC estimate RMS {bias:.4f} of the signal RMS from symbol {DRIFT_SETTLED_SYMBOL} on"


@cocotb.test()
async def carrier_drift_to_dc(dut):
    """QPSK at 20 dB as carrier_at_dc, with the carrier starting at +2.5e-3 Rs and drifting to DC between
    symbols 3,000 and 7,000 while the loop tracks it. From symbol 10,000 on the DC estimate's RMS stays below
    0.04 of the signal RMS."""
    await check_drift_to_dc(dut, "carrier_drift_to_dc", 2.5e-3, 2, 0.0)


@cocotb.test()
async def carrier_drift_to_dc_far(dut):
    """As carrier_drift_to_dc from +8e-3 Rs with one sample every two cycles on average, so that the
    derotator phase moves 0.7 rad between a symbol's centre sample and its decision."""
    await check_drift_to_dc(dut, "carrier_drift_to_dc_far", 8e-3, 3, 1.0)


# the direction of each decided symbol at the ingest input, against the channel
DIRECTION_OFFSET_RS = 0.03
DIRECTION_SYMBOLS = 6000
DIRECTION_MEAN_LIMIT = 0.05  # rad, one sample of the derotator phase at this offset is 0.047 rad
DIRECTION_FROM_SYMBOL = 3000
DECISION_CYCLES = 39


async def check_decision_direction(dut, name, seed, gap_mean):
    rng = np.random.default_rng(seed)
    specs = frames_covering(CARRIER_AT_DC_CODE, QPSK, DIRECTION_SYMBOLS, rng)
    channel = dict(rolloff=0.20, esn0_db=30.0, frequency=DIRECTION_OFFSET_RS, clock_ppm=20.0, phase=0.3 + seed,
                   timing=0.37, level=LEVEL)
    stimulus = make_stimulus(specs, seed, channel)
    case = Case(name, QPSK, DIRECTION_OFFSET_RS, 20.0, esn0_db=30.0, seed=seed, gap_mean=gap_mean)
    bench = PathBench(dut, stimulus, config(case, SEARCH=SEARCH_TWO_FRAMES), seed=seed, gap_mean=gap_mean)
    await bench.start()

    # the direction that ingest forms for each decision, with the samples accepted 39 cycles before it,
    # when the last of the 35 samples from its symbol's centre entered the derotator
    directions = []
    accepted = []

    async def probe():
        ingest = dut.u_ingest
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            accepted.append(bench.position)
            if ingest.crec_ingest_decision_valid_i.value and len(accepted) > DECISION_CYCLES:
                directions.append((accepted[-1 - DECISION_CYCLES], int(ingest.direction.value)))

    cocotb.start_soon(probe())
    await bench.run(int(len(stimulus.re) * (1 + gap_mean) * 1.3) + 20000)

    # Each decision belongs to the symbol whose centre entered the derotator a fixed number of samples
    # before that count. The delay is found as the one under which the directions match the channel best,
    # and the direction error is then the mean difference to the channel's own phase at the symbol.
    channel_model = stimulus.channel
    carrier = channel_model.carrier_phase(len(stimulus.re))
    symbols = tx.k_to_complex(stimulus.schedule.symbols_k())
    first_sample = channel_model.sample_of_symbol(DIRECTION_FROM_SYMBOL)
    used = [(position, value) for position, value in directions if position >= first_sample]
    assert len(used) > 1000, f"only {len(used)} decisions after symbol {DIRECTION_FROM_SYMBOL}"
    positions = np.array([position for position, _ in used], dtype=float)
    measured = np.array([value for _, value in used]) * 2 * np.pi / 2**16
    best = None
    for delay in range(100, 300):
        k = np.round(channel_model.symbol_time(positions - delay)).astype(int)
        inside = (k >= 0) & (k < len(symbols))
        centre = channel_model.sample_of_symbol(k[inside])
        truth = np.interp(centre, np.arange(len(carrier)), carrier) + np.angle(symbols[k[inside]])
        mean = np.mean(np.exp(1j * (measured[inside] - truth)))
        if best is None or abs(mean) > abs(best[1]):
            best = (delay, mean)
    delay, mean = best
    dut._log.info("%d decisions: best symbol delay %d samples, mean direction error %+.4f rad, coherence %.3f",
                  len(used), delay, np.angle(mean), abs(mean))
    assert abs(mean) > 0.9, f"directions do not follow the channel (coherence {abs(mean):.3f})"
    assert abs(np.angle(mean)) < DIRECTION_MEAN_LIMIT, f"mean direction error {np.angle(mean):+.4f} rad"


@cocotb.test()
async def decision_direction(dut):
    """QPSK at 30 dB with the carrier at +0.03 Rs, one sample per cycle: the direction that ingest forms for
    each decided symbol is the channel's phase of that symbol within 0.05 rad on average."""
    await check_decision_direction(dut, "decision_direction", 4, 0.0)


@cocotb.test()
async def decision_direction_sparse(dut):
    """As decision_direction with one sample every 2.5 cycles on average."""
    await check_decision_direction(dut, "decision_direction_sparse", 5, 1.5)
