Design review
=============

The first table records the faults found in the plan before design work, by
working concrete cases through it against the requirements. Only faults shown
with a failing case are kept. Each finding below is stated in our words with
the fix now in the design and the test or run that covers it.
A test is named by its folder under ``dv/tests`` (or its build name) and its
case, and "not yet" means that no test or run covers it so far. No requirement was eased
by a fix.

First review
------------

.. list-table:: Findings of the first review
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Cold start on QPSK at Es/N0 6 dB with the eighth power: the line is far below the noise after 2,048 symbols and the hunting slicer has no slope.
     - serious
     - M_acq is a register of 2, 4 or 8 with a default of 4; hunting uses M_acq, warm search the stored order; 8PSK cold acquisition is expected to need a higher Es/N0.
     - ``acq_search`` search_bpsk, search_qpsk and search_8psk_6db (listed known failure); ``make acquisition`` per modulation, the 8PSK figure misses and is listed
   * - R2
     - QPSK on odd multiples of pi/4 with the phase error taken modulo pi/2 settles on the decision boundaries.
     - serious
     - QPSK sits on multiples of pi/2, so every constellation is a subset of the 8PSK grid without an offset.
     - ``carrier`` lock_qpsk; ``top`` stream_dense
   * - R3
     - A lost header on a modulation change makes the flywheel expect the wrong burst length and miss the following bursts.
     - serious
     - After a failed header in lock the payload length comes from the open frame, the payload runs with M = 8 and the next UW is sought at the three candidate positions; a failed header at b = 0 returns to hunting.
     - ``framing`` modulation_change_header_fail; ``top`` header_fail_on_modulation_change
   * - R4
     - Closing frames on elapsed time either never closes a frame or opens it twice.
     - serious
     - The deinterleaver decides frame identity from frame counter and burst index; the all-BPSK length is only a backstop; bursts of closed frames are dropped and counted.
     - ``dil`` basic_frames, backstop_closes_silent_frame, random_events with the once-only checker
   * - R5
     - After a return or a slip, wrong bytes leave unerased and win selection in the diversity build.
     - serious
     - A path is unconfirmed from a re-seed or timing restart until a UW resolves the rotation, and its symbols are erased meanwhile; a slip erases the burst before it.
     - ``carrier`` sections; ``framing`` odd_ambiguity, slip; ``diversity/top`` unconfirmed_return and slip_8psk_one_path; ``diversity/select`` slip_of_copy_without_bytes
   * - R6
     - The reacquisition timeline did not close in 256 symbols, and a late search result moved the FCW after the seed had set the integrator.
     - serious
     - A search result moves the loop integrator by the same step; seed blocks and the lock window are at most 32 symbols; the timing tracker extrapolates through the gap.
     - ``carrier`` step_compensation; ``acq_ctrl`` ctrl_step_delay; ``path`` warm_step_tracking; ``make reacquisition`` (not complete: the four runs made on the final RTL locked within 192 to 253 symbols, but on earlier RTL the BPSK run at 1 Msym/s took 302 symbols at its 1 s return and other runs up to 586, listed); ``timing`` warm returns per roll-off
   * - R7
     - A partly blocked header passing the CRC with absurd fields (n = 3 with D = 16, or p > n) breaks the read walk and the decoder.
     - serious
     - Validity rules on every header and assertions at the deinterleaver input.
     - ``framing`` invalid_fields; ``top`` invalid_header_fields; entry assertions in the deinterleaver checker
   * - R8
     - With n = 33 and five stages a later codeword overwrites an earlier one in the RS buffer, or the decoder stalls.
     - serious
     - The buffer has one slot more than the codewords in flight and each stage spends at most one cycle of overhead per codeword.
     - ``rs`` throughput_33_32, throughput_255
   * - R9
     - The decision-directed detector slope changes with Es/N0, so one set of gains cannot meet a 10 % bandwidth tolerance everywhere.
     - serious
     - Each design noise bandwidth is stated at an Es/N0 together with the detector slope there, and measured there.
     - ``make targets``: carrier bandwidth_acquisition and bandwidth_tracking, timing bandwidth_acquisition and bandwidth_tracking
   * - R10
     - The full matched filter is about 60,000 cells, beyond what one layout run can take on the machines.
     - serious
     - One real FIR rail is laid out alone, at 10-bit samples and coefficients because at full width it is 69,584 cells; the frequency search is laid out as four parts (``bgl_freq_power``, ``bgl_fft256``, ``bgl_freq_accumulator`` and the search control ``bgl_search_ctrl``).
     - not yet: the rail, the FFT and the accumulator have no finished layout, and the power stage and the search control have one; ``make pnr`` has laid out four other units (``bgl_acq_ctrl``, ``bgl_deinterleaver``, ``bgl_regs`` and ``bgl_derotator``, implementation notes, Layout results); ``make synth`` times the units and the whole block
   * - R11
     - The carrier loop path needs three register stages, but symbols could come two cycles apart.
     - minor
     - The interpolator slews timing steps, so symbol valids are at least three cycles apart.
     - interpolator checker (symbol valids at least three cycles apart) in every test that builds the path
   * - R12
     - The AGC is a sample-rate recursion through two multiplies.
     - minor
     - The AGC has a stated loop delay and a step small enough for it.
     - ``frontend`` ingest_agc
   * - R13
     - FFT delay lines and the full bin accumulator exceed the flop budget for memories.
     - minor
     - Only the searched bins are accumulated and the longest delay line sits in a 1R1W macro.
     - ``make synth`` memory check; ``acq_fft`` tests
   * - R14
     - With M = 2 during the UW the loop pulls an 8PSK slip partly back before the correlator measures it.
     - minor
     - The UW is demodulated with the previous section's M until the rotation descriptor.
     - ``carrier`` slip_through_uw
   * - R15
     - Symbols at the edge of a blockage are built from blocked samples but kept.
     - minor
     - The matched filter and interpolator widen the blocked tag by their half-spans.
     - ``frontend`` ingest_alignment and mf_rolloff_*; ``timing`` tests check the widened tag
   * - R16
     - The tick age of an offset store entry wraps, so a very old entry looks fresh.
     - minor
     - The age saturates at the stale age, which is at most 2^32 - 1, and stale is sticky until the entry is written.
     - ``store`` store_stale_wrap (a wrapped tick difference stays stale)
   * - R17
     - A dropped report lost its codeword counts.
     - minor
     - Counts are cleared only when a report is accepted.
     - ``integrity`` report_fifo_full
   * - R18
     - A descriptor matched on sequence equality fires 65,536 symbols late when it arrives late.
     - minor
     - Descriptors use a half-range modular compare and a checker asserts they arrive early.
     - descriptor lead assertion in the frame sync checker; ``framing`` long_hunt, uw_late_window, header_late_start, payload_late_start
   * - R19
     - A burst cut short by a restart had its tail read from stale RAM.
     - minor
     - Frame sync sends burst abort and the present bit is set only at burst end.
     - ``framing`` restart_mid_burst; ``dil`` random_events
   * - R20
     - galois assumes the first consecutive root alpha^1.
     - minor
     - The model passes c = 0.
     - ``model`` test_rs_encode_matches_galois
   * - R21
     - A code with ceil(n/D) > p cannot survive a lost burst, and a test could expect it to.
     - minor
     - Test codes state which case they are.
     - test codes in ``top`` missing_burst state which case they are
   * - R22
     - At the edge of +-Rs/8 the 0.05 filter removes part of the signal during cold search.
     - minor
     - Cold search uses the 0.35 coefficients.
     - ``acq_ctrl`` ctrl_cold
   * - R23
     - A two-second gap at one tick per cycle is two million cycles of simulation.
     - minor
     - The testbench compresses the tick and sends no samples for most of a gap.
     - ``top`` blocked_burst (target)

Second review
-------------

A second reading of the plan against the requirements found the cases below.
They come from reading alone, and nothing was run for them.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The blockage reference is frozen at a clear-sky level; the signal returns 9 dB weaker but usable and never crosses the exit threshold.
     - serious
     - After a programmable blocked time the controller runs acquisition trials regardless of the tag; a trial that locks reloads the reference and leaves the blocked state.
     - ``frontend`` ingest_reload and ingest_trial; ``acq_ctrl`` ctrl_trials; ``path`` weak_return_trial; ``top`` weaker_return_after_blockage (target)
   * - S2
     - A slip in the last burst of a frame is found only at the next UW, after reading of the frame has begun with the burst marked good.
     - serious
     - Frame sync sends a verdict for each burst after the next UW; a frame becomes readable only when every burst has its verdict, or when it is closed.
     - ``dil`` last_burst_verdict, backstop_burst_without_verdict; ``framing`` slip, slip_before_missed_uw, slip_before_missed_uw_hunt, missed_uw_then_restart; ``top`` cycle_slips; ``integrity`` slip_then_missed_uw in both builds. A verdict pending at a restart is given slipped. A burst with no verdict when its frame closes early is read as erased (``dil`` test_dil_verdict). In the diversity build a missing verdict is given up 104 symbols after the burst's end once the other copy's verdict is in (``diversity/select`` test_div_select_verdict, ``diversity/top`` test_div_backstop).
   * - S3
     - Burst 0 of a frame with a new code is lost; the later bursts are rejected because their code differs from the open frame.
     - serious
     - The code is compared with the open frame only when the frame counters match; a new frame counter opens a new frame whatever its b.
     - ``framing`` code_change_lost_first; ``dil`` code_change_first_burst_lost; ``top`` lost_burst_zero_at_code_change (target)
   * - S4
     - After a warm return into 8PSK traffic the loop runs with M_acq = 4 and cannot lock.
     - serious
     - Until frame sync locks after a warm search, the seed, loop and lock detector use the order stored with the offset store entry; M_acq serves cold search only.
     - ``carrier`` hunt_order; ``acq_ctrl`` ctrl_warm_order; ``top`` warm_return_8psk_stored_order and warm_return_into_8psk (target)
   * - S5
     - The first good burst after a reacquisition is erased because the path stays unconfirmed until a second UW.
     - serious
     - The descriptor that applies the rotation of an accepted UW also clears the unconfirmed state.
     - ``framing`` lock_clean, crc_fail_after_hunt; ``top`` first_burst_after_restart, first_burst_after_blockage (target)
   * - S6
     - With M_acq = 8 the search window holds two lines Rs apart in the eighth-power domain; the wrong one leaves an error of Rs/8 that no loop sees.
     - serious
     - Without a valid UW within the retry limit the controller retries Rs/8 away, then restarts cold search; the offset store learns only after a valid UW and header.
     - ``acq_ctrl`` ctrl_retry_m8, ctrl_retry_m4, ctrl_retry_flapping, ctrl_store_confirm; ``perf`` wrong_line_retry_8psk (target). The retry is timed from the FCW set by the last search, so a flapping false lock no longer restarts it.

Third review
------------

Three changes were read against the requirements and the plan after the first
measurements of reacquisition and diversity: the timing rate at the gear
change, selection by likelihood, and the verdict of a burst whose next unique
word is blocked. The findings come from reading alone, and nothing was run
for them.

.. list-table:: Findings of the third review
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Roll-off 0.05, estimates at 128 and 256 symbols over windows that start at the return have centres 64 symbols apart, not 128, so a 50 ppm clock reads as 25 ppm.
     - serious
     - The cold slope is taken from full-window estimates only, over 512 x 2^span symbols (a shift), clamped to TIMING_RATE. It is now the mean of the estimates over a second span less the mean over the first (code review findings below).
     - ``timing/bench`` rate_measured; ``timing/bench`` rate_cold_6db (target, passes: -12.1 to +1.6 ppm off the 50 ppm clock once the slope lands, which is after the gear change)
   * - T2
     - Two overlapping estimates 64 symbols apart spread by about 110 ppm, and a warm return would replace a rate refined over seconds with that.
     - serious
     - The rate is kept through every gap and restart, stored with each offset store entry and loaded on a return onto another carrier. The slope runs only at a cold search start.
     - ``timing/bench`` rate_clamped, gap_limit; ``acq`` ctrl_timing_rate; ``store`` store_timing_rate; ``timing/bench`` warm_rate_r005 (target, 20 of 20 within 256 symbols)
   * - T3
     - 1 Msym/s QPSK, path 0 fades 6 dB for part of a burst without a blockage flag and keeps a weight taken from the last burst, so the selected stream is worse than path 1 alone.
     - serious
     - The reliability is 128 + 8 log2 of the nearest-boundary likelihood ratio, weighted per path by a running Es/N0 from leaky sums over 64 symbols (``bgl_demap_quality``), neutral after a restart until filled.
     - ``carrier`` weight_fade, weight_restart, weight_fill, weight_code_change; ``diversity/select`` test_div_select_weight; ``diversity/top`` fade_code_change, weaker_after_restart, qpsk_6_10; ``make diversity-gain`` (all eight pairs, three seeds each, met in every pair and seed, on ``b8496c1``; the results file of that run is not in the tree)
   * - T4
     - 8PSK, a slip in the last 500 symbols of a burst during a mast's fade-in. The lock detector works on M times the phase error and does not see a 2 pi/M slip, so "lock held" would pass about 190 wrong bytes.
     - serious
     - A burst whose next unique word position is blocked is unverified only when its last 64 unblocked payload symbols each had a valid short-window Es/N0 at or above VERDICT, and slipped otherwise. In the diversity build a slip shown at a unique word beats a verified copy, and a verified copy beats an unverified one.
     - ``framing`` blocked_uw_quality, blocked_uw_threshold, slip_before_blocked_uw, restart_before_verdict_low_quality; ``diversity/select`` verdict_combinations, random_unverified; ``top`` and ``diversity/top`` slip_before_blocked_uw
   * - T5
     - D = 1, the frame is readable once its burst has ended, so a verdict decided at a return 10 ms later comes after the frame was read.
     - serious
     - Every verdict is decided at the expected position of the next unique word, blocked or not. A restart after that point changes nothing, one before it uses the T4 rule, and a deferred verdict is slipped at a restart.
     - ``framing`` blocked_uw_after_burst, blocked_uw_inside_burst, blocked_uw_depth_one, restart_after_blocked_verdict; ``dil`` unverified_read_as_received, unverified_depth_one, unverified_last_burst; ``top`` and ``diversity/top`` blockage_after_burst_d1, blockage_inside_burst, blocked_uw_after_last_burst
   * - T6
     - A 1 s gap is simulated as a few thousand symbols, so the held timing phase is still right at the return. In a terminal 0.1 ppm of rate error over 10 ms at 100 Msym/s moves it 0.4 sample.
     - serious
     - The held phase is used only for a warm return whose gap is at most PHASE_GAP ticks (625/d for a rate error of d ppm, 20 ticks at reset for the 30 ppm that ``timing/bench`` rate_cold_6db measured before the cold slope over two spans; the same target now reads up to 44 ppm, which would give 14 ticks), and estimates are then unwrapped against it. The reacquisition bench keeps the noise through the gap and draws the timing phase at the return at random beyond the limit.
     - ``timing/bench`` gap_limit; ``make reacquisition`` (not complete: 20 of the 48 nominal runs were made on some RTL of this tree, four of them on the final RTL; misses listed)

A minor point of the third review is built as well. The weighted reliability
does not fit a linear 8-bit field, so it is carried on a log2 scale.

Code review of the reacquisition and diversity landing
------------------------------------------------------

A reading of the landed tree against the requirements found three faults that
the earlier reviews did not name, and a reading of the offset store's new
learning rule found five more. Each is fixed, and the rows below give the test
that covers it.

.. list-table:: Findings of the code review
   :header-rows: 1
   :widths: 34 8 38 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The reacquisition bench read STORE_DRIFT while the path was blocked and moved the channel over the gap by that value, in the diversity build both channels by path 0's value. The stimulus then agreed with whatever the store had learned, and scored runs held learned drifts of -14,117 and +9,713 FCW per tick against a channel at +200.
     - high
     - The channel model drifts at its own constant rate through traffic and gaps, 300 Hz/s at a 20 GHz carrier (the test plan gives the basis), and one stress figure per build at 12 FCW per tick makes the learned drift decide the warm search. The bench reads the store only to report it, and the results table gives the stored drift against the channel's and the prediction error at each return.
     - every ``make reacquisition`` run; ``reacq`` stress runs; ``top`` and ``diversity/top`` trust_two_long_gaps_stress
   * - The bench compressed the tick through traffic (one tick for 64 cycles standing for 100 us), so the drift per symbol and the update interval in symbols were far from a terminal's.
     - medium
     - In traffic a tick goes with every 4 x Rs-th sample, and only a gap sends its ticks one per cycle.
     - ``model`` test_channel_drift_through_tick_burst; every ``make reacquisition`` run
   * - A bad return wrote the offset store. Trust was a level set at a unique word that outlived a lock loss, a blockage and a short-gap resume, so the first alpha-beta update after a relock took the residual since the last write, gap and settling included, as one interval. At U = 4 and beta 3 a residual of Rs/590 moves the drift by about -14,000 FCW per tick. A resume onto noise at a tunnel mouth wrote at once.
     - high
     - Trust lives in the store. A unique word with a valid header accepted since the last withdrawal opens it, and a restart, a blockage, a carrier change, or either loop leaving its lock or its tracking gear withdraws it. An entry is written only after 2^U ticks of unbroken trust.
     - ``store`` store_trust_interval, store_trust_withdrawal; ``acq`` ctrl_store_confirm; ``top`` and ``diversity/top`` trust_noise_at_tunnel_mouth, trust_lock_drop, trust_wrong_line
   * - A confirm anchored the entry at one instant, before either loop had locked, and the next update read the anchor error and the wait as one interval.
     - high
     - No write at a confirm. The first write after trust opens re-anchors the frequency and the stamp and keeps the drift, as does the first write after a register write of the entry or a dropped update.
     - ``store`` store_gap_reanchor, store_anchor_after_register_write; the store checker; ``top`` trust_second_gap_after_30ms
   * - A carrier change with no gap was no restart, so the new carrier's frequency went into the old entry as one interval's residual.
     - high
     - A carrier change restarts the path through the prediction, with the entry index latched at the request, and the store withdraws trust when the select and the entry differ.
     - ``acq`` ctrl_carrier_change; ``store`` store_trust_withdrawal; ``top`` and ``diversity/top`` trust_carrier_change
   * - The timing rate kept per carrier was stored without a gate, so a false return at a tunnel mouth stored a rate measured on noise, and it was reloaded only on a return onto another carrier.
     - medium
     - The rate is written only by trusted writes and loaded at every warm start, so at every long-gap return and carrier change.
     - ``store`` store_timing_rate; ``acq`` ctrl_timing_rate; ``top`` trust_noise_at_tunnel_mouth
   * - The wait for trust after a return (up to about 35 ms at 1 Msym/s with the longest bursts) was not in the age budget, and the stale limit of 10 s did not follow from the longest gap.
     - medium
     - The acquisition notes derive U = 10, alpha 1 and beta 7 (a drift error of 0.195 FCW per tick at one sigma) and a stale limit of 2.1 s (gap, wait and one interval), now the reset values of STORE and STALE.
     - ``top`` and ``diversity/top`` trust_second_gap_after_30ms (target)
   * - The drift update saturated without being counted.
     - low
     - The store has a saturation output, counted as PATH_SAT_MASK bit 36.
     - ``store`` store_drift_saturation
   * - VERDICT held one threshold of 6 dB for every modulation, chosen by reasoning. At it 95 % of clean BPSK bursts at 6 dB were slipped at a blocked unique word, and every 8PSK burst at 11 dB passed.
     - medium
     - One field per modulation, with reset values set from measured shares of clean bursts passed at the lowest Es/N0 and 3 dB below it (the framing notes, Verdict threshold).
     - ``make verdict-threshold``; ``framing`` blocked_uw_threshold
   * - A 2 pi/M slip shortly before a blocked unique word passes unverified as often as a clean burst at the same Es/N0, because the decision-directed estimate does not move with the slip.
     - high
     - The loop's own slips, which the earlier bench did not make, are refused by a walk rule on the carrier loop's NCO against its integrator's line (VERDICT[31:24]). A step of exactly 2 pi/M that the loop does not follow is not seen by any rule and stays in the known issues.
     - ``make verdict-threshold``; ``framing`` payload_walk
   * - Coverage ran as a second test run outside ``make ci``, and its builds of the path and whole-block models did not finish compiling, because each held combinational functions of about 11,000 lines with 2,000 counters.
     - medium
     - The test stage of ``make ci`` is the coverage run, with the model split into small functions and files and compiled in parallel.
     - ``make ci``
   * - The coverage report named cover points of modules with several instances by a wildcard hierarchy and counted no RTL line, because the builds name their sources relative to their folder.
     - high
     - Coverage is written per instance, and the report strips the relative prefix.
     - ``make coverage``
   * - Six cover properties could not be hit as written (a counter race read one field off, saturation points merged across units, a selector reset that needed a token in the previous cycle, an unreachable waiting-bank code change, a whole-frame blockage judged at lagging frame starts, a report race not reachable at the top level).
     - low
     - Each property was rewritten, and the report race moved to a bench of the report unit.
     - ``top`` register_races, saturation_overdrive; ``diversity/select`` reset_mid_traffic; ``dil/bench`` code_change_while_draining; ``diversity/top`` one_path_frame_blocked; ``report`` reports_meet
   * - The cold timing slope over two estimates 1,024 symbols apart left the rate 83 ppm off a 50 ppm clock at roll-off 0.10 and 6 dB, worse than starting from zero, and it landed after the gear change.
     - medium
     - The slope is the mean of the full-window estimates over a second span less the mean over the first, loaded in either gear, over 2,048 symbols at reset. The tracking gear still starts from the held rate, because no measurement over the 105 to 585 symbols before a cold lock is better than about 900 ppm.
     - ``timing/bench`` rate_cold_6db, ``timing`` test_timing_slope
   * - The mutant runner applied a row to the nearest line holding its old text, so three rows ran on another line with the same text.
     - medium
     - Each row's text is checked on its own line before any row runs, and a command moves a row only to the one line within 60 lines that holds its text.
     - ``make mutants``

Reacquisition runs and the gate-level checks
--------------------------------------------

Runs of ``make reacquisition`` with the noise going on through every gap,
probes of the runs that failed, directed tests written against the
specification and the first runs of the gate-level targets found the faults
below. Each row gives the run or test that showed it. Where no fix is given,
the case is listed in the known issues.

.. list-table:: Findings of the reacquisition runs, the directed tests and the gate-level checks
   :header-rows: 1
   :widths: 34 8 38 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At 100 Msym/s the bench left 16 ticks of traffic between two gaps, so the entry aged over both and the 2 s return went cold and lost a frame.
     - low (bench)
     - The traffic after each return is sized from STORE as the UW and header that open trust, one update interval and two of the longest bursts.
     - every run of ``make reacquisition`` (``reacq-qpsk_r020_100m_s1``)
   * - With the noise going on at BPSK 6 dB, the 64-sample blockage window puts both energy levels about 2.9 standard deviations from the entry threshold. Path 0 counted 223 blockages in a run with four gaps, every blocked flag withdrew trust, the entry was never written and every return was cold.
     - high
     - A blockage entry needs two windows below the threshold, with the tag placed from the first (64 samples more latency through ingest). A gap that resumes keeps trust.
     - ``frontend`` ingest tests; ``reacq_div-bpsk_r020_100m_s1`` (4 blockages counted)
   * - A short blockage while settling took the long-gap route on return (prediction, cold search, frame-sync restart), so a false blockage of one or two windows cost UWs, headers and whole frames.
     - high
     - A gap within GAP resumes settling with the gears it had and no search.
     - ``path`` short_gap_settling; ``acq`` ctrl_short_gap_settling
   * - After a warm start past PHASE_GAP the carrier seed ran on symbols taken at the timing phase the signal returned with. At 8PSK 14 dB the seed's rate missed, the phase walked through the first burst and the next UW slipped it, so it was erased whole. Under the stress drift path 1 of the diversity build locked 412.75 symbols after a 2 s return.
     - high
     - The carrier is held for 320 sample valids (80 symbols) after such a warm start, so the seed follows the first timing estimate.
     - ``acq`` ctrl_blockage, ctrl_timing_rate; ``reacq-8psk_r020_1m_s1``; ``diversity/top`` trust_two_long_gaps_stress_staggered (target)
   * - At roll-off 0.05 and 0.10 a return past PHASE_GAP relocked after up to 330 symbols, because the squared-envelope estimates of 64 symbols spread by 0.8 and 0.57 samples there.
     - high
     - The estimator takes the envelope magnitude at 0.05 and 0.10, and TIMING.squared brings back the squared envelope, which the requirements name, at every roll-off.
     - ``reacq-qpsk_r005_1m_s1``; ``timing`` test_magnitude_envelope, warm_r005_squared; ``timing/bench`` warm_rate_r005
   * - At roll-off 0.20 BPSK returns at 6 dB past PHASE_GAP locked after 264 to 302 symbols. The squared-envelope estimates of 64 symbols spread by 0.32 samples there, and one short window more than a quarter sample off the one before it delays the timing lock by two segments.
     - high
     - The estimator takes the envelope magnitude at 0.20 as well, where the same windows spread by 0.12 samples.
     - ``reacq-bpsk_r020_1m_s1``, ``reacq_div-bpsk_r020_100m_s1``; ``timing`` warm_r020_bpsk_no_prior, test_magnitude_envelope
   * - A change of TIMING.squared latched at a restart while the first symbol of the new window was already in the envelope stages mixed the two envelopes, and the first estimate was 1.67 samples off.
     - medium
     - Each sample carries the envelope it used, and a symbol whose tag differs from the latched choice is dropped whole.
     - ``timing`` squared_at_restart
   * - The store and saturation cover points counted a clock edge on the random start-up state before reset, so the drift saturation point was hit in cold path runs where nothing saturated.
     - medium
     - Those cover modules count from the first reset.
     - ``store`` store_cover_from_reset
   * - The RS decoder, the FFT and the selector were past 40,000 cells with no parameter to reduce them, and the search accumulator was not a module of its own, so none could be laid out.
     - medium
     - PARITY_CAPACITY, DATA_WIDTH and BYTE_DEPTH reduce them with full-size defaults, and ``bgl_freq_accumulator`` holds everything after the FFT.
     - ``syn/synth.sh`` runs of the reduced tops; ``rs``, ``acq`` and selector benches at the defaults
   * - At 8PSK 14 dB and 100 Msym/s the warm search with one 64-symbol frame took another bin of the window in 27 of 96 returns and found nothing in 9 (prediction within 1e-3 Rs). Each miss started a cold search at M_acq = 4, whose fourth power holds no line for 8PSK, and the path settled off the carrier with timing lock only until the next gap.
     - high
     - A warm search with M = 8 accumulates at least eight frames. Its result then comes 753 to 817 symbols after the return, and 96 of 96 searches land on the line. The reacquisition bench counts the acquisitions 1,000 symbols after the return.
     - ``top::warm_return_8psk_s1`` to ``s24`` (seed 3 in ``make test``, the others targets)
   * - In the same returns the carrier seed left up to 4.1e-3 Rs, more than the prediction's error in 26 of 96, so 10 of 96 returns locked after 256 symbols (up to 596.75) and 4 first whole bursts were lost, one with a slip.
     - high
     - None yet. Keeping the integrator on a warm seed, or ending the seed wait on the first timing estimate, are the candidates.
     - ``top::warm_return_8psk_s6``, ``s7``, ``s10``, ``s12`` to ``s16``, ``s18`` (listed)
   * - After a return three windows (0.0234 Rs) from the prediction, the seed's rate is ambiguous (1.5 cycles of the fourth power per seed block). 1,039 symbols after the return one 32-symbol lock window read 0.32 against 0.25 with the loop still slipping 0.0035 Rs off, the carrier took its tracking gear and held that false lock through the failed warm search and the cold search, and the corner bench lost two frames.
     - medium
     - During a warm search the carrier lock detector is held clear while the loop integrator lies outside the search window (at most Rs/8). A false lock of a loop slipping inside the window remains.
     - ``acq`` ctrl_warm_window_lock; ``top::return_outside_window``, ``diversity/top::return_outside_window_staggered``
   * - The reacquisition bench counts a carrier lock held from before the gap at a cold return, and it does not fail a run whose returns are all cold.
     - medium (bench)
     - A return's lock counts only from a lock seen after both locks were low that holds to the result of the search running then and 64 symbols past it (test plan, Reacquisition). Every return of ``make reacquisition`` must be one warm and no cold acquisition on every blocked path.
     - every run of ``make reacquisition`` (not run since the change); ``diversity/top::warm_return_qpsk_on_8psk_entry_staggered`` shows a lock during a failed warm search that is not counted
   * - After a blocked unique word in lock, the payload of unknown modulation ran with M = 8, whose lock term averages near zero on BPSK and QPSK, so carrier lock fell after 32 of 40 blocked unique words at BPSK 6 dB and the path resettled. At BPSK 3 dB half of the bursts after a blocked unique word lost their own unique word or header.
     - high
     - Frame sync sends MOD_RSVD for such a payload, the loop keeps M = 8, and the lock detector skips those symbols until the next header.
     - ``path`` lock_blocked_uw_bpsk_6db, lock_blocked_uw_qpsk_8p5db; ``carrier`` lock_unknown_order; ``make verdict-threshold``
   * - With one store tick every 4 cycles the carrier lock fell in the cycle of the tick that ends an update interval. Trust, registered from the cycle before, still started the update, and the five-stage write carried the next tick's count as its stamp (7108 against a fall at 7107).
     - medium
     - The interval includes its last tick, so an update starts only if trust also holds in that tick's cycle, and otherwise nothing is written and the next write re-anchors. The stamp is latched one cycle after the tick and is that tick's count whatever the tick spacing.
     - ``store`` store_lock_at_interval_tick, store_dense_ticks; the store checker; ``top`` and ``diversity/top`` trust_lock_drop
   * - With 2^U ticks in fewer than six cycles, an interval that ended while an update was in flight was skipped, and the next alpha-beta step took both intervals as one.
     - low
     - The write after a skipped interval re-anchors.
     - ``store`` store_skipped_interval; the store checker
   * - If the running Es/N0 estimate counted payload symbols only, the first 64 payload symbols after a restart would get the neutral weight, so a weaker path would win bytes and a strong burst under a DEMAP threshold would be erased. No top-level test looked at the first bytes.
     - minor
     - None needed in the design, which sums every unblocked symbol, the unique word and header included. The model's floating-point receiver still sums payload symbols only.
     - ``top::first_burst_weight_erasure``, ``diversity/top::first_burst_weight_selection``
   * - The W1C of path 1's interrupt bit was raced only while path 0's bit was set in the same cycle and not checked, and the statistics clear was raced against path 0's counter only.
     - minor
     - None needed, tests added.
     - ``diversity/top::irq_clear_race_path1``
   * - The Yosys-flattened single-path netlist (472,541 cells) took more than 12.5 GB in Verilator's elaboration, and the bench's public-signal list made every net of a flat netlist public, so ``make gate-sim`` could not run.
     - medium
     - Every cell is inlined from its Liberty function (3.1 GiB in Verilator), and the netlist is held in a ``bgl_bdm`` of ports alone.
     - ``make gate-sim``
   * - The cocotb runner replaced the simulator's PYTHONPATH, so the gate-level test could not import its cases after its build, and the reset bench checked neither every output port nor data under its valid, and a hung simulation had no time-out.
     - medium
     - The test folder is put on the module path, and the reset bench checks the netlist's port list, widths and every data output whose valid is asserted, under a time-out.
     - ``make gate-reset``, ``make gate-sim``
   * - The store checker required the write already in flight when an interval was skipped to re-anchor, though that update keeps the kind it started with and only the next one re-anchors. It fired in the diversity corners with one path blocked, where the unblocked path learns under the compressed ticks of the other path's gap.
     - low (checker)
     - A skip or a loss of trust binds the next update to start, and the check takes the expectation at the update's start.
     - ``diversity/top`` blockage_in_unique_word_one_path, return_mid_payload_one_path, warm_return_8psk_stored_order_one_path; ``store`` store_skipped_interval

Review of the warm-start rules
------------------------------

Three rules were changed after the code review of the timing, likelihood and
verdict landing: the carrier seed sets the phase only after a warm start, a
short gap keeps the held timing phase only below PHASE_GAP, and the cold
fallback takes the entry's order. One review of those rules found the cases
below from reading, and the rules were changed for them. The tests were
written from the changed rules before the RTL for them, and were run once on
the RTL of ``2cc1b91``. Those that fail there are listed in
``dv/known_failures.txt`` with what was seen.

.. list-table:: Findings of the review of the warm-start rules
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A failed warm search is followed by a cold search whose result is compensated in the loop integrator, so the total frequency stays at the failed prediction, and a carrier 0.05 Rs from it turns 0.31 rad per symbol and never locks.
     - high
     - Only a result of the search that seeded the running loop is compensated. A cold result is loaded with the integrator cleared and the seed run again in its cold form.
     - ``top`` and ``diversity/top`` cold_after_warm_fail (passes on ``2cc1b91``), cold_after_warm_fail_one_frame (fails there: the one-frame warm search takes a noise peak and both locks are held 0.056 Rs from the carrier)
   * - W2
     - The warm search and the cold fallback take one stored order. An entry that saw 8PSK searches QPSK at 8.5 dB with M = 8 (about -4 dB per bin per frame), and one that saw only QPSK searches 8PSK with M = 4, which holds no line.
     - high
     - The entry records the set of orders its trusted headers carried. With 8PSK in it the warm search runs M = 4 and M = 8 on alternate frames with their window bins kept apart, and successive cold searches alternate M_acq and M = 8.
     - ``top`` and ``diversity/top`` warm_return_qpsk_on_8psk_entry (path 1 of the diversity build fails on ``2cc1b91``), warm_return_8psk_on_mixed_entry, return_8psk_mod8_line (fails there)
   * - W3
     - The search finds the line with M = 8 while the seed, hunting loop and lock detector run at M_acq = 4, so on 8PSK the seed phase is random and the loop sits pi/8 off with a lock metric of zero until a header arrives.
     - high
     - The seed, hunting loop and lock detector run at the M of the search that found the line until the first header gives the modulation.
     - ``top`` and ``diversity/top`` warm_return_8psk_on_mixed_entry, return_8psk_mod8_line (fails on ``2cc1b91``)
   * - W4
     - The phase-gap and short-gap limits see only the latest blockage. A 20 us blockage 40 symbols after a 500 ms return resumes in the tracking gear on a phase that walked several symbols in the long gap.
     - medium
     - Both limits count from the last cycle in which both loops held lock in their tracking gears.
     - ``top`` and ``diversity/top`` blockage_inside_relock, gap_between_phase_gap_and_gap (both fail on ``2cc1b91``)
   * - W5
     - The stale limit covers one gap. Two 1.5 s tunnels with less than the wait for trust between them leave the entry more than 3 s old at the second return, which goes cold although the prediction is still good.
     - medium
     - The stale limit is the age at which the prediction's error bound reaches half the warm window, and the store gives that bound with each prediction.
     - ``top`` and ``diversity/top`` two_long_gaps (target, fails on ``2cc1b91``)

A false lock of a loop slipping inside the window, listed in the findings of
the reacquisition runs, is covered by ``top`` and ``diversity/top``
false_lock_inside_window, which fails on ``2cc1b91``.

With the rules built (``dv/tests/reacq/test_warm_start.py`` on ``c5aaa64``,
both builds), warm_return_qpsk_on_8psk_entry, warm_return_8psk_on_mixed_entry,
blockage_inside_relock, gap_between_phase_gap_and_gap and two_long_gaps pass.
cold_after_warm_fail, which passed on ``2cc1b91``, fails there: the loop held
at the failed prediction passes one lock window by chance and both locks hold
until the warm search fails (W1 is built, the lock detector is the open
fault). return_8psk_mod8_line, cold_after_warm_fail_one_frame and
false_lock_inside_window still fail. Each is listed with its cause in
``dv/known_failures.txt``.

Two rules were changed after that (acquisition notes, Warm lock wait and Seed
form and hunting order) and have not had a review of their own. A warm line
that gives no lock within 256 symbols now falls back to a cold search, and
after an 8PSK header the cold searches of an entry that carried 8PSK begin
with M = 8. On ``42543be`` return_8psk_mod8_line passes on both builds and
cold_after_warm_fail_one_frame on the single-path build. With the two-frame
warm search with M = 4 merged as well, the diversity case of the latter
passes too (``b2342d1``). The cost of the second rule is
qpsk_return_after_8psk_header, a QPSK return after an 8PSK header whose
warm search fails, which locks 2,536 symbols after the first cold search
starts and is listed. cold_after_warm_fail and false_lock_inside_window stay
listed after two attempts at the lock entry, neither of them merged (a lock
entry over two windows, and one over settled windows only).

Review of the held line, the DC removal, the flywheel and the frame close
-------------------------------------------------------------------------

Four changes were reviewed together from the requirements, the architecture
and a written description of the changes, with no access to the RTL or the
tests: the line timer that holds a line locked on the carrier until its next
UW, with the line check that tells a carrier line from its aliases; the hold
of the ingest DC loop over the UW and header in frame lock (replaced after the review, see H2); the flywheel's
search of the next candidate set beside the open one; and the frame close of
the deinterleaver when its backstop expires in the cycle of a new frame's
token. The reviewer checked the figures with small NumPy models of its own.
The carrier tracking-gear rule was not ready then, and the decision-directed
DC steps that replaced the hold (H2) came after it. Both had a review of their
own after they were built (below).

.. list-table:: Findings of the review of the held line and the DC removal
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - A warm return at BPSK 6 dB: the carrier lock holds but a window passes only 75 to 85 % of the time, so the lock is not steady (6 of the last 8 windows) before W runs out in 7 to 20 % of the returns, and the right line is left before any UW.
     - moderate
     - Every line with both locks and no line-check verdict yet is kept by the timer. Steadiness is needed only to become held.
     - ``acq`` ctrl_line_judged; ``top`` test_line_hold_low (CI and regress seeds)
   * - H2
     - 8PSK bursts of the shortest payload (P = 3, bursts of 168 symbols) with the carrier at DC: the DC hold windows of consecutive bursts overlap and leave a fixed slice of each UW unheld, so the loop learns that slice's mean (0.59 of the amplitude in the reviewer's model).
     - moderate
     - The hold was replaced before it was merged. While the carrier loop is locked, every decided symbol takes its own share of the input mean out of the DC estimate, so the loop converges to the offset whatever the payload length, and frame sync sends no hold.
     - ``top`` test_dc_short (five cases), test_dc_carrier; ``path`` carrier_at_dc_short; ``frontend`` ingest_dc_decisions
   * - H3
     - A UW missed where b = 0 was expected, followed by a frame whose code changed: the candidates are built from the old payload length, so the later bursts of the new frame are missed and the whole frame fails.
     - moderate
     - None. The candidates still come from the open frame's length. Listed in the README's known issues.
     - not yet
   * - H4
     - With a QPSK anchor and P = 124 (and a few other lengths) a window of the next set starts one position after the open set's window ends, so the head must change within one symbol slot or a UW at the edge is missed.
     - minor
     - The next window is in place three cycles after the correlator takes the last position of the one before, and symbols are at least three cycles apart. A checker asserts that the correlator has not passed a window's first position when it is loaded.
     - ``framing`` flywheel_coincide (P = 61, 62, 120, 60); the frame-sync checker
   * - H5
     - With a BPSK anchor and P of 2,029 or more, a candidate two bursts ahead is more than half the 16-bit sequence range ahead of the newest symbol, so a modular compare with the newest symbol reads it as behind.
     - minor
     - None needed. Candidates are compared only with each other, and a loaded window is at most one burst ahead.
     - ``framing`` flywheel_longest (P = 2,040)

One further finding came from the description given to the review and not
from the design. It took the retry of the other M = 8 line to keep the total
frequency, as a warm result does, so that the loop would stay on the alias.
The retry re-seeds the carrier loop in its cold form, which clears the
integrator, so the total frequency moves with the FCW (``top``
wrong_line_*).

The review also found sound the line check's statistics (0.46 to 0.86
degrees of spread per block, no wrong verdict in 400 blocks per case at the
lowest Es/N0 of each modulation), the hold of 16,768 symbols, the RETRY
window's 20 ms against the longest wait for a UW at 1 Msym/s, the return to
a line on a frame lock during a cold search, two candidate lists as enough
for the flywheel, and the frame close.

A second finding of the designers' own runs was built with H1: the line
check reads a right line off the carrier in about one block of 1,000 at
M = 8 and roll-off 0.05, so a line that has had a verdict on the carrier is
left only on two off verdicts in a row (``acq`` ctrl_line_off_twice).

Review of the gear rule and the DC decision steps
-------------------------------------------------

The carrier tracking-gear rule (three settled windows to take the gear, two
far windows to give it back) and the decision-directed DC steps were reviewed
from the requirements, the architecture and the text of the carrier and
front-end notes, with no access to the RTL or the tests, after both were
built. The reviewer reproduced the notes' loop tables for QPSK and 8PSK with a
NumPy model of its own. G1 was built afterwards, after top-level tests
written from the specification failed on it. G2 and G3 were left as they are.
The documentation errors it found (the gear
limits in frequency terms, the noise of the DC estimate with the carrier near
DC) are corrected in the notes.

.. list-table:: Findings of the review of the gear rule and the DC decision steps
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The DC decision steps are gated on the derotator FCW alone. A carrier that drifts to DC while the loop integrator holds the difference (a warm line 1.5e-3 Rs off, about 22 s of Doppler drift), or a cold line at 1.2e-3 Rs with a DC shift of 10, leaves the loop blind, and the repeated UW and header are learned as DC again (about 0.5 dB of loss for 8PSK at 14 dB in the reviewer's model).
     - moderate
     - The steps have no frequency gate and run whenever the carrier loop is locked. The derotator sends ingest the phase of each decided symbol's centre sample, its accumulator less the FCW times the samples since that sample, so the direction holds for any FCW, and a carrier on a line of the burst rate, whose repeated UW and header also put a mean at DC, is stepped as well. The gear drops back to 10 only at the first step after reset, so a return from a gap keeps the estimate's accuracy and a chance lock off the carrier steps it only at the present shift.
     - ``path`` carrier_drift_to_dc, carrier_drift_to_dc_far, carrier_on_burst_line, decision_direction, decision_direction_sparse; ``frontend`` derot_ingest_outputs, ingest_dc_gear_once; ``top`` test_dc_drift dc_burst_line_qpsk_s5
   * - G2
     - BPSK at 6 dB hunts with the default M_acq = 4 until its first header, and the gear is taken there: at M = 4 a settled verdict comes in only 48 % of the windows, and from 4e-3 Rs about 8 % of the loops slip after the take until the header switches M to 2. The notes' BPSK figures were modelled at M = 2.
     - minor
     - None. Listed in the README's known issues.
     - not yet
   * - G3
     - After a gap that resumes in the tracking gear, the carrier phase at the return is random within the M-cell, and two far windows follow in 36 to 46 % of the returns, so the gear is given back, the offset store's trust is withdrawn until the next accepted UW, and the gap limits count from before the gap until the gear is taken again.
     - minor
     - None. The pull-in in the acquisition gear is kept; the trust and gap-limit cost is listed in the README's known issues.
     - not yet

Review of the DC steps at any frequency, the frame-sync hold and the re-seed
-----------------------------------------------------------------------------

The DC decision steps at any carrier frequency, the frame-sync hold from a
reseed to the seed's jump and the re-seed of a framed line that lost its
carrier lock were reviewed after they were built, from the requirements, the
notes and the RTL, with a NumPy model of the carrier loop's pull-in in its
acquisition gear. The phase sent with each decision, its truncation, the FCW
moves that come with a reseed, one hunt per reseed, the old-phase symbols
after the jump, the re-seed's priority against the other exits and the
budgets of the line timer held in the cases worked. The gear drop of the DC
steps was changed afterwards, to the first step after reset alone, as G1
states.

.. list-table:: Findings of the review of the DC steps, the frame-sync hold and the re-seed
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - An untagged fade of about 2 ms after which the carrier comes back 0.02 Rs from the line's last steady lock: every re-seed puts the loop back on the record with about 470 symbols to pull in, which the acquisition gear cannot do from there (0 of 200 tries at QPSK 20 dB in the model), so the line is left only when RETRY expires (about 20,000 symbols at 1 Msym/s), and never with RETRY = 0.
     - moderate
     - A re-seed made with the timing lock set, whose W passes with the timing lock held and no carrier lock, has missed, and the line is then left for a cold search with the backoff, whatever RETRY holds. A timing lock that keeps dropping still leaves the line to RETRY (listed in the README's known issues).
     - ``top`` long_fade_return_off_s33/s40/s71 and the RETRY = 0 cases; ``acq`` ctrl_line_reseed_missed

Review of the search reading
----------------------------

The line check's reading of the cold search and the swap at the cold result
were reviewed after they were built, from the requirements and the notes
alone, with a NumPy model of the reading. The review read no RTL and ran no
simulation. A verifier's top-level runs of
cold 8PSK acquisition gave S4. The reading now covers the end of the search
in two halves, counts through the start-up tag, names its candidate on
either side and allows one bin at the window edge (acquisition notes, Search
reading).

.. list-table:: Findings of the review of the search reading
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The reading was the first 4,096 counted samples of the search, while the search finds its line from all its frames. When the signal comes on during the search without a blockage tag, the reading holds noise and reads near 0, so an M = 8 right line more than Rs/16 from ``base_fcw`` is swapped for its alias (SEARCH of 63 frames, carrier +0.09 Rs, signal from symbol 2,000: 92 % of the reviewer's trials).
     - serious
     - The search is read in quarters of 512 samples to its end, and a line is swapped only when both halves of the last 4,096 samples name the candidate. A right line is still swapped when the signal fills less than about a third of the recent half (rates in the notes).
     - ``path`` cold_onset_late_8psk, cold_onset_long_search_8psk; ``acq`` line_check_search, ctrl_search_reading
   * - S2
     - Searches of 8 to 11 frames had no reading after reset, because the line check dropped ingest's start-up tag, so a wrong line they take misses the cold budget (9 frames: both locks at about 2,101 symbols).
     - minor
     - The start-up tag before the first untagged sample is counted, and a reading exists from 2,560 counted samples (about 6 frames).
     - ``acq`` line_check_search_startup, line_check_search_short
   * - S3
     - At the window edge the candidate lay on the wrong side. With M = 8 and the carrier at +Rs/8 the search can take the alias at ``base_fcw`` with an offset of 0 or more, whose candidate was -Rs/8. With M = 4 a -Rs/8 alias with a positive interpolation error put its candidate just outside +-Rs/8.
     - minor
     - The candidate is the line Rs/M above or below the found one that the readings name, and the window test allows one M-th power bin. The retry of a search without a reading still takes the candidate nearer the centre.
     - ``acq`` ctrl_search_reading, ctrl_search_reading_m4
   * - S4
     - On path 1 of a 10 dB 8PSK case the search took a noise line 0.076 Rs off the carrier and the reading swapped it for its candidate, 0.049 Rs off.
     - minor
     - None. The candidate test is the found line's alias relation with a tolerance of Rs/(2M), and the retry would take the same candidate one verdict later, so the swap brings that exit forward. A tighter tolerance would leave more wrong lines unswapped.
     - ``top`` cold_line_8psk_10db_long_s3 (listed)
