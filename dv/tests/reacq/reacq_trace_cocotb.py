import os

import cocotb
from cocotb.triggers import Event, First, ReadOnly, RisingEdge, Timer, ValueChange

from reacq_bench import (ROOT_RESULTS, SEARCH, SEARCH_WARM, STORE_RESET, TARGET_SYMBOLS, Gap, build_stream,
                         entry_text, following_symbols, load_stream, open_run, pass_gap, payload_start)
from reacq_cases import GAPS_S, LEARN_SYMBOLS, SPARSE_CYCLES, STRESS_RUNS, TARGET
from reacq_cocotb import reacquisition

TRACE_SYMBOLS = int(os.environ.get("REACQ_TRACE_SYMBOLS", "700"))
TRACE_GAP = int(os.environ.get("REACQ_TRACE_GAP", "0"))  # index of the traced gap in GAPS_S
TRACE_PATHS = int(os.environ.get("REACQ_TRACE_PATHS", "1"))
TRACE_PATH = int(os.environ.get("REACQ_TRACE_PATH", "0"))

# path signals made public by reacq_trace.vlt, one column each
SIGNALS = [
    "ingest_acq_blocked", "mf_valid", "interp_crec_valid", "u_acq_ctrl.state_q", "u_acq_ctrl.action",
    "u_acq_ctrl.u_timers.seed_wait_q", "u_acq_ctrl.phase_gap_q", "u_acq_ctrl.short_gap_q",
    "u_acq_ctrl.u_timers.gap_ticks_q", "u_acq_ctrl.u_timers.retry_ticks_q", "u_acq_ctrl.timing_locked",
    "u_acq_ctrl.carrier_locked", "acq_search_start",
    "search_acq_done", "search_acq_found", "search_acq_offset", "acq_derot_fcw", "crec_acq_integrator",
    "acq_timing_restart", "acq_timing_gear", "acq_timing_hold", "acq_timing_prior", "acq_timing_rate_load",
    "acq_timing_rate", "timing_acq_rate", "timing_interp_phase", "u_timing_est.u_tracker.estimate_valid_i",
    "u_timing_est.u_tracker.estimate_i", "u_timing_est.u_tracker.window_class_i", "u_timing_est.u_tracker.phase_q",
    "u_timing_est.u_tracker.rate_q", "u_timing_est.u_tracker.lock_q", "u_timing_est.u_tracker.agree_count_q",
    "u_timing_est.u_tracker.disagree_count_q", "u_timing_est.u_tracker.prior_active_q",
    "u_timing_est.u_tracker.phase_valid_q", "u_timing_est.u_tracker.reference_valid_q", "acq_crec_reseed",
    "acq_crec_gear", "acq_crec_hold", "acq_crec_lock_clear", "acq_crec_step_valid", "acq_crec_step",
    "u_carrier_rec.u_seed.seed_state_q", "u_carrier_rec.u_seed.seed_apply_o", "u_carrier_rec.u_seed.rate_o",
    "u_carrier_rec.u_seed.correction_o", "u_carrier_rec.u_seed.u_lock.sum_q",
    "u_carrier_rec.u_seed.u_lock.term_count_q", "u_carrier_rec.u_seed.u_lock.run_q",
    "u_carrier_rec.u_seed.u_lock.lock_q", "u_carrier_rec.integrator_q", "acq_fs_restart", "fs_acq_locked",
    "fs_acq_confirm", "u_frame_sync.u_frame_lock.state_q", "u_carrier_rec.u_seed.seed_phase0_q",
    "u_carrier_rec.u_seed.seed_angle_q", "u_carrier_rec.u_seed.seed_angle_valid_q",
    "u_carrier_rec.u_seed.seed_block_change_q", "u_carrier_rec.u_seed.seed_count_q",
    "u_carrier_rec.u_seed.seed_take", "u_carrier_rec.cordic_phase", "u_carrier_rec.cordic_out_tag",
    "u_carrier_rec.cordic_magnitude", "u_interpolator.applied_q", "u_ingest.gain_q",
    "u_timing_est.segment_valid_s6", "u_timing_est.segment_re_s6", "u_timing_est.segment_im_s6",
    "u_timing_est.filled_q", "u_timing_est.window_re_q", "u_timing_est.window_im_q",
    # frequency search
    "acq_search_warm", "acq_search_m_log2", "acq_search_alternate", "u_acq_ctrl.blocked",
    "u_acq_ctrl.signal_seen_q", "u_acq_ctrl.predict_pending_q", "u_acq_ctrl.store_acq_predict_done_i",
    "u_acq_ctrl.store_acq_hit_i", "u_acq_ctrl.store_acq_fcw_i", "u_acq_ctrl.store_acq_orders_i",
    "u_acq_ctrl.found_fcw_q", "u_acq_ctrl.search_done_q", "u_acq_ctrl.search_found_q",
    "u_freq_search.u_control.state_q", "u_freq_search.u_control.frames_q", "u_freq_search.u_control.limit_q",
    "u_freq_search.u_control.range_q", "u_freq_search.u_control.span_q", "u_freq_search.u_control.base_q",
    "u_freq_search.u_control.bank_m_log2_q", "u_freq_search.u_control.guard_count_q",
    "u_freq_search.u_control.marked_in_q", "u_freq_search.u_control.marked_out_q",
    "u_freq_search.u_control.in_flight_q", "u_freq_search.power_gain_ready", "u_freq_search.u_control.frame_in",
    "u_freq_search.u_control.frame_out", "u_freq_search.u_accumulator.peak_q",
    "u_freq_search.u_accumulator.peak_bin_q", "u_freq_search.u_accumulator.sum_q",
    "u_freq_search.u_accumulator.count_q", "u_freq_search.u_accumulator.peak_seen_q",
    "u_freq_search.u_accumulator.u_interp.state_q", "u_freq_search.u_accumulator.u_interp.bank_mean_q",
    "u_freq_search.u_accumulator.u_interp.ratio_q", "u_freq_search.u_accumulator.u_interp.threshold_q",
    "u_freq_search.u_accumulator.u_interp.winner_q", "u_freq_search.u_accumulator.u_interp.bank_q",
    "u_freq_search.u_power.norm_shift_q", "u_freq_search.u_power.level_block_q", "mf_sample",
    "u_freq_search.power_valid", "u_freq_search.power",
]

# the same few signals of every other path of the build
OTHER_SIGNALS = ["ingest_acq_blocked", "u_acq_ctrl.state_q", "acq_search_start", "search_acq_done", "search_acq_found",
                 "acq_derot_fcw"]


def handle(root, path):
    for part in path.split("."):
        root = getattr(root, part)
    return root


async def tracer(bench, start_sample, stop_sample, out, path_index=0):
    """One row per cycle in which a traced signal changes, from the end of the gap on."""
    path = bench.path(path_index)
    handles = [(signal, handle(path, signal)) for signal in SIGNALS]
    for other in range(bench.paths):
        if other != path_index:
            handles += [(f"path{other}.{signal}", handle(bench.path(other), signal)) for signal in OTHER_SIGNALS]
    out.write("cycle,sample," + ",".join(signal for signal, _ in handles) + "\n")
    while bench.position < start_sample or bench.hold_at is not None:
        await bench.wait_cycles(1)
    previous = None
    while bench.position < stop_sample:
        await RisingEdge(bench.dut.clk_i)
        await ReadOnly()
        values = []
        for _, h in handles:
            try:
                values.append(str(int(h.value)))
            except ValueError:
                values.append("x")
        if values != previous:
            out.write(f"{bench.cycle},{bench.position}," + ",".join(values) + "\n")
        previous = values


async def traced_return(dut, case):
    """The stream of a reacquisition case up to one of its returns (REACQ_TRACE_GAP, the first by
    default) and a few hundred symbols after it, traced from the end of that gap on one path: both
    locks of that path within the target of the return."""
    paths = TRACE_PATHS
    gaps = [Gap(seconds) for seconds in GAPS_S]
    after = following_symbols(case.rate_msym, case.modulation, STORE_RESET)
    stream = build_stream(case.seed, case.modulation, case.rolloff, gaps, paths=paths, rate_msym=case.rate_msym,
                          learn_symbols=LEARN_SYMBOLS[case.rate_msym], after_symbols=after)
    bench, registers = await open_run(dut, case.seed, case.rolloff, paths, SPARSE_CYCLES[case.rate_msym],
                                      stream=stream)
    load_stream(bench, stream)
    learn = stream.sample(payload_start(stream.schedule, stream.first_checked))
    await bench.wait_position(learn, 4 * learn + 100_000, "end of the warm-up")
    assert await registers.write(SEARCH, SEARCH_WARM) == 0
    for earlier in gaps[:TRACE_GAP]:
        await pass_gap(dut, bench, registers, stream, earlier)
        dut._log.info("%g s gap: both locks after %s symbols", earlier.seconds, earlier.lock_symbols)
    gap = gaps[TRACE_GAP]
    return_sample = stream.sample(gap.block_symbols(TRACE_PATH)[1], TRACE_PATH)
    ROOT_RESULTS.mkdir(parents=True, exist_ok=True)
    stem = f"trace__{paths}__{case.name}__gap{TRACE_GAP}__path{TRACE_PATH}"
    with open(ROOT_RESULTS / f"{stem}.csv", "w") as out:
        task = cocotb.start_soon(tracer(bench, stream.pause_sample(gap), return_sample + 4 * TRACE_SYMBOLS, out,
                                        TRACE_PATH))
        errors = await pass_gap(dut, bench, registers, stream, gap)
        await task
    summary = (f"return sample {return_sample}, pause sample {stream.pause_sample(gap)}, entry before the gap: "
               f"{entry_text(gap.stored[TRACE_PATH])}\ntiming steps {gap.timing_steps}, prediction error "
               f"{gap.prediction_error}, both locks after {gap.lock_symbols} symbols, counters {gap.path_counters}\n")
    dut._log.info(summary)
    (ROOT_RESULTS / f"{stem}.txt").write_text(summary)
    assert not errors, errors
    symbols = gap.lock_symbols.get(TRACE_PATH)
    assert symbols is not None and symbols <= TARGET_SYMBOLS, f"both locks after {symbols} symbols"


for _case in TARGET:
    if _case.seed == 1:
        async def _test(dut, case=_case):
            await traced_return(dut, case)
        _test.__name__ = _test.__qualname__ = f"trace_{_case.name}"
        globals()[_test.__name__] = cocotb.test()(_test)


# OFFSET STORE TRACE
# Offset store signals made public by reacq_trace.vlt, read at each trust change, confirm, blockage
# edge and entry write of one path.
STORE_EVENT_SIGNALS = [
    "tick_count_i", "trust_now", "trust_q", "confirmed_q", "anchored_q", "acq_store_confirm_i",
    "acq_store_restart_i", "acq_store_track_i", "timing_held", "crec_held", "same_carrier", "acq_store_total_fcw_i",
]
STORE_UPDATE_SIGNALS = [
    "update_anchor_q", "update_killed_q", "update_skipped_q", "update_stamp_q", "update_measured_q", "update_fcw_q",
    "update_drift_q", "update_predicted_q", "update_residual_q", "update_new_fcw_q", "update_new_drift_q",
]


def signed_value(handle):
    value = handle.value
    return value.to_signed() if len(value) > 1 else int(value)


async def store_events(dut, path_index, out, stop):
    """One row per trust change, confirm, blockage edge or state change of the path, and one per entry
    write, with the update's operands, until stop is set."""
    path = dut._id(f"g_path[{path_index}]", extended=False).u_demod_path
    store = path.u_offset_store
    events = [handle(store, name) for name in STORE_EVENT_SIGNALS]
    updates = [handle(store, name) for name in STORE_UPDATE_SIGNALS]
    blocked = path.ingest_acq_blocked
    state = path.u_acq_ctrl.state_q
    watched = [store.trust_now, store.acq_store_confirm_i, store.update_write, blocked, state]
    while True:
        await First(stop.wait(), *[ValueChange(signal) for signal in watched])
        if stop.is_set():
            return
        await ReadOnly()
        write = int(store.update_write.value)
        kind = "write" if write else "event"
        row = [str(cocotb.utils.get_sim_time("ns")), str(path_index), kind, str(int(state.value)),
               str(int(blocked.value))]
        row += [str(signed_value(h)) for h in events]
        row += [str(signed_value(h)) for h in updates] if write else [""] * len(updates)
        out.write(",".join(row) + "\n")
        # leave the read-only phase before the next edge, so that a change there is seen
        await Timer(1, "step")


async def traced_store(dut, case):
    """A whole reacquisition case with the offset store of every path traced over the run."""
    paths = TRACE_PATHS
    stem = f"store_trace__{paths}__{case.name}"
    ROOT_RESULTS.mkdir(parents=True, exist_ok=True)
    with open(ROOT_RESULTS / f"{stem}.csv", "w") as out:
        out.write("time_ns,path,kind,state,blocked," + ",".join(STORE_EVENT_SIGNALS) + "," +
                  ",".join(STORE_UPDATE_SIGNALS) + "\n")
        # The monitors end on an event, because cancelling them at the end of the run failed the
        # test ("Task was cancelled, but continued running").
        stop = Event()
        tasks = [cocotb.start_soon(store_events(dut, path, out, stop)) for path in range(paths)]
        try:
            await reacquisition(dut, case)
        finally:
            stop.set()
            for task in tasks:
                await task


for _case in STRESS_RUNS:
    async def _store_test(dut, case=_case):
        await traced_store(dut, case)
    _store_test.__name__ = _store_test.__qualname__ = f"trace_store_{_case.name}"
    globals()[_store_test.__name__] = cocotb.test()(_store_test)
