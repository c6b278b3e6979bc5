import json
import logging
import os

import cocotb
from cocotb.logging import SimLogFormatter, SimTimeContextFilter

from reacq_bench import (DRIFT_BOUND_FCW, PATH_COUNTERS, PATH_COUNTERS_BASE, PATH_STRIDE, PHASE_GAP_TICKS,
                         ROOT_RESULTS, SEARCH, SEARCH_WARM, STORE, STORE_RESET, STRESS_DRIFT_FCW, TARGET_SYMBOLS, Gap,
                         build_stream, drift_errors, finish, first_burst_errors, following_symbols, load_stream,
                         noise_block_threshold, open_run, pass_gap, payload_start, signed32, stream_checks)
from reacq_cases import (DIVERSITY, GAPS_S, LEARN_SYMBOLS, MOD_LABELS, NOISE, SINGLE, SPARSE_CYCLES, STRESS,
                         STRESS_LEARN_SYMBOLS)


async def reacquisition(dut, case):
    """The four blockages in sequence on one stream: symbols from each return to both locks on every
    path, against 256, and every burst after the return decoded with no erasure. A stress run also
    needs the stored drift within its bound before every gap."""
    paths = int(os.environ.get("REACQ_PATHS", "1"))
    build = os.environ.get("REACQ_BUILD", "reacq")
    keep_log(ROOT_RESULTS / f"{build}__{case.name}.log")
    gaps = [Gap(seconds, expect_warm=True) for seconds in GAPS_S]
    noise = case.blockage == NOISE
    stress = case.drift == STRESS
    stream_args = (dict(drift_fcw=STRESS_DRIFT_FCW, learn_symbols=STRESS_LEARN_SYMBOLS) if stress else
                   dict(learn_symbols=LEARN_SYMBOLS[case.rate_msym]))
    after = following_symbols(case.rate_msym, case.modulation, STORE_RESET)
    stream = build_stream(case.seed, case.modulation, case.rolloff, gaps, noise_blockage=noise, paths=paths,
                          rate_msym=case.rate_msym, after_symbols=after, **stream_args)
    bench, registers = await open_run(dut, case.seed, case.rolloff, paths, SPARSE_CYCLES[case.rate_msym],
                                      stream=stream)
    store, _ = await registers.read(STORE)
    assert store == STORE_RESET, f"STORE reads {store:#010x}, the traffic after each gap is sized for {STORE_RESET:#x}"
    dut._log.info("%d symbols of traffic after the burst of each return (STORE %#010x)", after, store)
    load_stream(bench, stream)
    dut._log.info("channel drift %.4f FCW per tick, one tick per %d samples in traffic", stream.drift_fcw,
                  stream.tick_samples)
    learn = stream.sample(payload_start(stream.schedule, stream.first_checked))
    await bench.wait_position(learn, 4 * learn + 100_000, "end of the warm-up")
    assert await registers.write(SEARCH, SEARCH_WARM) == 0
    errors = []
    for gap in gaps:
        errors += await pass_gap(dut, bench, registers, stream, gap)
        if stress:
            errors += drift_errors(gap, [path for path in range(paths) if gap.blocks(path, paths)])
    delivered, stream_errors = await finish(dut, bench, registers, stream, stream_checks(stream))
    errors += stream_errors
    path_counters = {}
    for path in range(paths):
        values = [(await registers.read(PATH_COUNTERS_BASE + PATH_STRIDE * path + 4 * index))[0]
                  for index in range(len(PATH_COUNTERS))]
        path_counters[path] = dict(zip(PATH_COUNTERS, values))
        dut._log.info("path %d counters: %s", path, ", ".join(f"{k} {v}" for k, v in path_counters[path].items()))
    for index, gap in enumerate(gaps):
        following = gaps[index + 1].frame if index + 1 < len(gaps) else stream.tail_index
        errors += first_burst_errors(stream, delivered, gap, following, stray_allowed=noise)
        for path, symbols in sorted(gap.lock_symbols.items()):
            if symbols is None or symbols > TARGET_SYMBOLS:
                errors.append(f"{gap.seconds} s gap, path {path}: both locks after {symbols} symbols, target "
                              f"{TARGET_SYMBOLS}")
    record = dict(case=case.name, build=build, paths=paths,
                  modulation=MOD_LABELS[case.modulation], rolloff=case.rolloff, rate_msym=case.rate_msym,
                  seed=case.seed, esn0_db=stream.channel_args["esn0_db"], blockage=case.blockage, drift=case.drift,
                  channel_drift=stream.drift_fcw, drift_bound=DRIFT_BOUND_FCW if stress else None,
                  block_threshold=noise_block_threshold(stream.channel_args["esn0_db"]) if noise else None,
                  phase_gap_ticks=PHASE_GAP_TICKS, phase_gap_register=bench.phase_gap_register,
                  gaps=[dict(seconds=g.seconds, ticks=g.measured_ticks, lock=g.lock_symbols, warm=g.warm, cold=g.cold,
                             counters=g.path_counters, drift=g.stored_drift,
                             stored_drift={p: signed32(w[1]) / 2**16 for p, w in g.stored.items()},
                             channel_drift=g.channel_drift, prediction_error=g.prediction_error,
                             timing_steps=g.timing_steps, first_clean=g.first_clean,
                             stray_erasures=g.stray_erasures, stored=g.stored) for g in gaps],
                  path_counters=path_counters,
                  errors=errors[:10])
    ROOT_RESULTS.mkdir(parents=True, exist_ok=True)
    (ROOT_RESULTS / f"{record['build']}__{case.name}.json").write_text(json.dumps(record, indent=1))
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def keep_log(path):
    """Copy of the run's log beside its results, because the test runner shows a run's output only
    when it fails, and not for a listed known failure."""
    path.parent.mkdir(parents=True, exist_ok=True)
    handler = logging.FileHandler(path, mode="w")
    handler.addFilter(SimTimeContextFilter())
    handler.setFormatter(SimLogFormatter(strip_ansi=True))
    logging.getLogger().addHandler(handler)


def _register(case):
    async def test(dut):
        await reacquisition(dut, case)
    test.__name__ = test.__qualname__ = case.name
    test.__doc__ = f"{case.name}: blockages of {', '.join(f'{g:g} s' for g in GAPS_S)}"
    globals()[case.name] = cocotb.test()(test)


for _case in {c.name: c for c in SINGLE + DIVERSITY}.values():
    _register(_case)
