Bargello-BDM test plan
======================

The block is checked by self-checking cocotb tests at three levels: unit
benches for the hardest units (RS decoder, deinterleaver, selector, offset
store, timing and carrier loops), a path bench from samples to tokens, and the
top level in the single-path and diversity builds. Expected values come from
the Python model or from reedsolo and galois, and the checker modules in
``dv/sva`` are bound to the units in every build. This note lists what the
test run has to reach, and how we measure it.

Coverage collection
-------------------

``make test`` is the coverage run, and ``make ci`` runs it as its test stage.
Every Verilator build of the run is made with ``--coverage-line
--coverage-user``, and every simulation writes its own data file to
``build/coverage/data`` (one file per build, test and seed). The simulations
write their data per instance (``--coverage-per-instance``), because Verilator
otherwise merges the instances of a module under one hierarchy name with
wildcards, and a cover point could not be told by its checker instance.
``make coverage`` merges the files with ``verilator_coverage --write``, prints
the figures of the RTL per unit and for the whole block, and lists every cover
point of this plan that was not hit. ``make ci`` runs it after the test stage
as a stage of its own. The line and branch figures count only the files under
``rtl/``. Testbench modules and the checkers are left out. ``python
dv/coverage_report.py --files --missed`` adds the figures of every file and the
lines and branches that were not hit. The data of a failed test, a listed known
failure included, are deleted, so its coverage is not counted.

Each configuration is built once, in ``build/coverage/<build>``, by the first
test that needs it. The other tests of that configuration wait on its lock and
then find it up to date. ``make mutants`` builds its copies with the same
options, so the compiler cache serves every file that a mutant leaves
unchanged. The models of the target measurements are built without coverage in
``build/<build>``, so neither kind rebuilds the other.

Coverage puts a counter into every block and branch. Verilator emits the
combinational logic of a large model as a few functions of about 11,000 lines
each, and the largest one of the path model holds 2,000 counters and 1,800
branches. gcc at its default ``-Os`` had not finished either of the two files
that hold such functions after 13 minutes and more than 250 CPU-seconds each,
on a loaded machine. The instrumented builds
therefore pass ``--output-split 3000 --output-split-cfuncs 500``. The largest
function of the path model is then about 2,200 lines long, and the parallel
make compiles about 90 files for the path model, 250 for the single-path top
level and 300 for the diversity build. The other options are those of every
build, with no trace.

.. list-table:: Instrumented builds, ``BGL_BUILD_JOBS=2``, no compiler cache, on a loaded eight-core machine (load average 26 to 30)
   :header-rows: 1

   * - Build
     - C++ files
     - CPU
     - Wall
   * - ``path``
     - 89
     - 171 s
     - 394 s
   * - ``top``
     - 250
     - 347 s
     - 871 s
   * - ``diversity/top``
     - 307
     - 435 s
     - 1,043 s

The figures include the Verilator step and the run-time library, which the
compiler cache serves in ``make ci``.

We count coverage the way Verilator's line coverage instruments it:

- A line is a source line inside a block or branch that Verilator instruments
  (procedural code). It is hit when the block that holds it ran at least once
  in any instance. Continuous assignments carry no line points.
- A branch is a point that Verilator writes with the type ``branch``. These are
  the two arms of every ``if``, with the arm that has no ``else`` counted too,
  and the two sides of every conditional operator in procedural code. A branch
  is hit when it was taken once.
- Verilator writes each ``case`` item and each ``else if`` arm as a line point,
  not a branch. A case item that never ran therefore shows as missed lines.
- Instances and parameter values of one module are merged, so a line is hit
  when any instance ran it. Code of a parameter value that no build uses is
  not elaborated and does not count.
- Cover properties of instances with equal parameters are merged as well,
  under a hierarchy name with a wildcard. The saturation cover points are
  therefore given the unit's mask group as a parameter, so that each unit
  keeps points of its own.
- The store and saturation cover points count only from the first reset.
  Verilator can take a clock edge on the random initial state before the
  testbench drives the reset, and a flag that the state left set was counted
  there. Before this rule ``path::cold_qpsk`` hit
  ``u_store_cover.drift_saturated`` and the first site of the derotator,
  timing and interpolator that way, with no flag in its saturation mask.
  ``store::store_cover_from_reset`` checks the store's point on a coverage
  build of its own.

.. list-table:: Targets
   :header-rows: 1

   * - Figure
     - Target
   * - RTL lines, whole block and each unit
     - 90 %
   * - RTL branches, whole block and each unit
     - 90 %
   * - cover points of this plan
     - every one hit

The report fails on a missing or empty data file, a line it cannot parse, a
cover point of the plan that no build contains, a cover point in the checkers
that the plan does not list, and every missed target. It names each miss on a
line of its own (``coverage: FAIL unit selector: lines 76.9 %, branches
70.0 %`` or ``coverage: FAIL cover point u_dil_cover.depth_16 not hit``), so
``make ci`` fails with the list of what is missing.

An exclusion is a line of ``dv/coverage_exclusions.txt`` in the form
``rtl/FILE.sv:LINE[-LINE] reason``, and an exclusion that matches no point
fails the report. Exclusions are kept for code that cannot run in any build,
such as a constant function evaluated at elaboration, an assertion-only branch
or the code of a parameter value that no build uses. A unit under target gets
tests, not exclusions. A target that no test can reach yet may be listed in
``dv/coverage_known.txt`` (``unit NAME | figure | reason`` or ``point NAME |
figure | reason``) and in the known issues of the README, and the report then
prints it as a known miss. No such file is kept at present, so every miss fails
``make ci``.

.. list-table:: Units of the report
   :header-rows: 1

   * - Unit
     - Files
   * - ingest
     - ``bgl_ingest*``
   * - derotator
     - ``bgl_derot*``, ``bgl_cos_rom``
   * - matched_filter
     - ``bgl_matched_filter``, ``bgl_mf_coeff_table``, ``bgl_fir_rail``
   * - frequency_search
     - ``bgl_fft256*``, ``bgl_freq_*``, ``bgl_seq_*``, ``bgl_search_ctrl``
   * - acquisition_control
     - ``bgl_acq_*``
   * - offset_store
     - ``bgl_offset_store``, ``bgl_regs_store``
   * - timing
     - ``bgl_timing_*``
   * - interpolator
     - ``bgl_interpolator``, ``bgl_farrow_rail``
   * - carrier
     - ``bgl_crec_*``, ``bgl_carrier_rec``, ``bgl_cordic``
   * - demapper
     - ``bgl_demap*``
   * - frame_sync
     - ``bgl_frame_*``, ``bgl_golay_dec``, ``bgl_uw_corr``
   * - path
     - ``bgl_demod_path``
   * - selector
     - ``bgl_div_select*``
   * - deinterleaver
     - ``bgl_deinterleaver*``
   * - rs_decoder
     - ``bgl_rs_*``, ``bgl_gf256_mul``
   * - registers
     - the other files of ``rtl/top``
   * - common
     - the other files of ``rtl/common``

Cover points
------------

Each point is an SVA ``cover property`` in a checker module bound to its unit,
named by the checker instance and the property label. A point bound to a unit
is also hit by the path and top-level tests that contain the unit. The last
column names the test that is meant to hit it (``build::test``).

Verilator ignores ``iff`` on a covergroup bin and counts the bin anyway, so we
write the points as cover properties and keep covergroups out of the checkers.

.. list-table:: Modulations, roll-offs and codes
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``u_frame_cover.burst_bpsk``
     - frame sync starts a burst with a BPSK payload
     - ``framing/frame_sync::lock_clean``
   * - ``u_frame_cover.burst_qpsk``
     - the same with QPSK
     - ``framing/frame_sync::lock_clean``
   * - ``u_frame_cover.burst_8psk``
     - the same with 8PSK
     - ``framing/frame_sync::lock_clean``
   * - ``u_path_cover.rolloff_005_lock``
     - timing and carrier lock with the matched filter at roll-off 0.05
     - ``path::rolloff_005_cold``
   * - ``u_path_cover.rolloff_010_lock``
     - the same at 0.10
     - ``path::rolloff_010_cold``
   * - ``u_path_cover.rolloff_020_lock``
     - the same at 0.20
     - ``path::cold_qpsk``
   * - ``u_path_cover.rolloff_035_lock``
     - the same at 0.35
     - ``path::cold_mixed_sparse``
   * - ``u_rs_cover.code_n_255``
     - a codeword of n = 255 enters the decoder
     - ``rs/decoder::throughput_255``
   * - ``u_rs_cover.code_n_shortest``
     - a codeword of n = p + 1 enters the decoder
     - ``rs/decoder::small_codes``
   * - ``u_rs_cover.code_p_2``
     - a codeword of p = 2, the lowest parity a header may give
     - ``rs/decoder::small_codes``
   * - ``u_rs_cover.code_p_32``
     - a codeword of p = 32
     - ``rs/decoder::throughput_33_32``
   * - ``u_dil_cover.depth_1``
     - a burst of a frame of depth D = 1 enters the deinterleaver
     - ``dil/bench::random_tiny_frames``
   * - ``u_dil_cover.depth_16``
     - the same with D = 16
     - ``dil/bench::code_change_while_draining``

.. list-table:: Code change against a drain
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``u_dil_cover.code_change_bank_waiting``
     - a burst of a new code arrives while the previous frame waits for the
       read side, which is busy with the frame before it
     - ``dil/bench::code_change_while_draining``
   * - ``u_dil_cover.code_change_drain_first``
     - a burst of a new code arrives while the other bank reads its first
       codeword
     - ``dil/bench::random_tiny_frames``
   * - ``u_dil_cover.code_change_drain_middle``
     - the same while it reads a middle codeword
     - ``dil/bench::code_change_while_draining``
   * - ``u_dil_cover.code_change_drain_last``
     - the same while it reads its last codeword
     - ``dil/bench::random_tiny_frames``

.. list-table:: Verdicts, decoder results and selector outcomes
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``u_frame_cover.verdict_clean``
     - a clean verdict
     - ``framing/frame_sync::lock_clean``
   * - ``u_frame_cover.verdict_slipped``
     - a slipped verdict
     - ``framing/frame_sync::slip``
   * - ``u_frame_cover.verdict_missing``
     - a missing burst
     - ``framing/frame_sync::missing_bursts``
   * - ``u_frame_cover.verdict_abort``
     - a burst aborted by a restart
     - ``framing/frame_sync::restart_mid_burst``
   * - ``u_rs_cover.codeword_ok``
     - a codeword decoded without change
     - ``rs/decoder::random_codes``
   * - ``u_rs_cover.codeword_corrected``
     - a codeword corrected
     - ``rs/decoder::random_codes``
   * - ``u_rs_cover.codeword_failed``
     - a codeword that failed
     - ``rs/decoder::erasure_limits``
   * - ``u_rs_cover.codeword_erasures_decoded``
     - a codeword with erasures that decodes
     - ``rs/decoder::erasure_limits``
   * - ``u_dil_cover.frame_overflow``
     - a frame dropped because both banks are busy
     - ``dil/bench::overflow_drops_whole_frame``
   * - ``u_dil_cover.burst_dropped``
     - a burst of a closed frame dropped
     - ``dil/bench::burst_events``
   * - ``u_div_cover.copy_none``
     - a selection report with no byte passed
     - ``diversity/select::missing_and_aborts``
   * - ``u_div_cover.copy_path0``
     - every byte of a burst from path 0
     - ``diversity/select::random_absent_late``
   * - ``u_div_cover.copy_path1``
     - every byte of a burst from path 1
     - ``diversity/select::random_absent_late``
   * - ``u_div_cover.copy_mixed``
     - bytes of one burst from both paths
     - ``diversity/select::random_matched``
   * - ``u_div_cover.late_byte``
     - a late byte dropped
     - ``diversity/select::random_absent_late``
   * - ``u_div_cover.header_mismatch``
     - two copies of one key with different headers
     - ``diversity/select::header_mismatch``
   * - ``u_div_cover.overflow``
     - a skew buffer overflow
     - ``diversity/select::byte_fifo_cut``
   * - ``u_div_cover.absent``
     - a burst passed with one path absent
     - ``diversity/select::random_absent_late``

.. list-table:: Saturation sites (PATH_SAT_MASK bits)
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``u_ingest_saturate_cover.site0``
     - bit 0, DC-free sample or DC estimate
     - ``saturation/ingest::ingest_dc_sites``
   * - ``u_ingest_saturate_cover.site1``
     - bit 1, energy sample
     - ``top::saturation_overdrive``
   * - ``u_ingest_saturate_cover.site2``
     - bit 2, AGC output
     - ``top::saturation_overdrive``
   * - ``u_ingest_saturate_cover.site3``
     - bit 3, AGC error, step or gain clamp
     - ``saturation/ingest::ingest_dc_sites``
   * - ``u_derotator_saturate_cover.site0``
     - bit 4, mixer output, real
     - ``saturation/derotator::derotator_mixer_sites``
   * - ``u_derotator_saturate_cover.site1``
     - bit 5, mixer output, imaginary
     - ``saturation/derotator::derotator_mixer_sites``
   * - ``u_derotator_saturate_cover.site2``
     - bit 6, sine and cosine rounding
     - ``saturation/derotator::derotator_sine_cosine``
   * - ``u_matched_filter_saturate_cover.site0``
     - bit 8, output rounding, real
     - ``top::saturation_overdrive``
   * - ``u_matched_filter_saturate_cover.site1``
     - bit 9, output rounding, imaginary
     - ``top::saturation_overdrive``
   * - ``u_freq_search_saturate_cover.site0``
     - bit 12, normalizer
     - ``saturation/freq_search::freq_search_normalizer_site``
   * - ``u_freq_search_saturate_cover.site1``
     - bit 13, squaring stages and rail limit
     - ``saturation/freq_search::freq_search_sites``
   * - ``u_freq_search_saturate_cover.site2``
     - bit 14, FFT rescaling and twiddle products
     - ``saturation/freq_search::freq_search_sites``
   * - ``u_freq_search_saturate_cover.site3``
     - bit 15, bin power
     - ``saturation/freq_search::freq_search_sites``
   * - ``u_timing_saturate_cover.site0``
     - bit 16, squared envelope
     - ``saturation/timing::timing_sites``
   * - ``u_timing_saturate_cover.site2``
     - bit 18, tracker error, phase and rate steps
     - ``saturation/timing::timing_sites``
   * - ``u_timing_saturate_cover.site3``
     - bit 19, tracker rate and phase output
     - ``saturation/timing::timing_sites``
   * - ``u_interpolator_saturate_cover.site0``
     - bit 20, Farrow internal terms
     - ``saturation/interpolator::interpolator_farrow_terms``
   * - ``u_interpolator_saturate_cover.site1``
     - bit 21, Farrow output
     - ``saturation/interpolator::interpolator_farrow_terms``
   * - ``u_carrier_saturate_cover.site0``
     - bit 24, CORDIC magnitude
     - ``saturation/carrier::carrier_sites``
   * - ``u_carrier_saturate_cover.site1``
     - bit 25, loop products
     - ``saturation/carrier::carrier_sites``
   * - ``u_carrier_saturate_cover.site2``
     - bit 26, NCO rounding and loop integrator
     - ``saturation/carrier::carrier_sites``
   * - ``u_carrier_saturate_cover.site3``
     - bit 27, seed terms and average
     - ``saturation/carrier::carrier_sites``
   * - ``u_demapper_saturate_cover.site0``
     - bit 28, symbol reliability
     - ``saturation/demapper::demapper_weight_sites``
   * - ``u_demapper_saturate_cover.site1``
     - bit 29, symbol power
     - ``saturation/demapper::demapper_power_site``
   * - ``u_demapper_saturate_cover.site2``
     - bit 30, Es/N0 mantissa, fourth moment, square root, dB output
     - ``saturation/demapper::demapper_esn0_sites``
   * - ``u_demapper_saturate_cover.site3``
     - bit 31, short-window Es/N0 code
     - ``saturation/demapper::demapper_weight_sites``

.. list-table:: Requests that meet
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``u_irq_cover.race_clear_with_set``
     - a W1C of IRQ_STATUS in the cycle of a hardware set of the same bit
     - ``top::register_races``
   * - ``u_regs_cover.race_counter_read_with_increment``
     - a counter read in the cycle of its increment
     - ``top::register_races``
   * - ``u_regs_cover.race_clear_with_increment``
     - a statistics clear in the cycle of an increment
     - ``top::register_races``
   * - ``u_regs_cover.race_write_with_read_same_address``
     - a write and a read of one address taken in one cycle
     - ``top::register_races``
   * - ``u_report_cover.report_two_paths``
     - reports of both paths in one cycle
     - ``report::reports_meet``
   * - ``u_report_cover.report_selection_with_path``
     - a selection report in the cycle of a path report
     - ``report::reports_meet``
   * - ``u_store_cover.race_write_with_confirm``
     - a register write of an entry in the cycle of its confirm
     - ``store::store_register_meets_confirm``
   * - ``u_store_cover.race_write_in_update``
     - a register write of an entry between its tracking read and write
     - ``store::store_register_meets_update``
   * - ``u_store_cover.race_write_with_update_write``
     - a register write in the cycle of the tracking write of that entry
     - ``store::store_register_meets_update``
   * - ``u_store_cover.race_writes_two_entries``
     - a register write and a confirm of different entries in one cycle
     - ``store::store_register_meets_confirm``
   * - ``u_store_cover.race_read_of_written_entry``
     - a register write of the entry that the read address selects
     - ``store::store_register_access``
   * - ``u_write_sva.start_at_backstop``
     - a new frame's burst start decided in the cycle in which the live
       frame's backstop expires
     - ``dil/bench::backstop_meets_next_start``
   * - ``u_write_sva.missing_at_backstop``
     - the same with a new frame's missing burst
     - ``dil/bench::backstop_meets_next_missing``
   * - ``u_write_sva.token_before_backstop``
     - a new frame's start or missing burst decided one cycle before the
       live frame's backstop would expire
     - ``dil/bench::random_backstop_meets_token``
   * - ``u_write_sva.token_after_backstop``
     - the same one cycle after the backstop closed the frame
     - ``dil/bench::random_backstop_meets_token``

.. list-table:: Offset store trust and carrier change
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``u_store_cover.trust_write_anchor``
     - the first write after trust opens re-anchors the entry
     - ``store::store_gap_reanchor``
   * - ``u_store_cover.trust_write_step``
     - an alpha-beta write after a whole trusted interval
     - ``store::store_trust_interval``
   * - ``u_store_cover.trust_lost_mid_interval``
     - trust falls inside an update interval, so no write
     - ``top::trust_lock_drop``
   * - ``u_store_cover.trust_withdrawn_restart``
     - a restart pulse withdraws trust
     - ``store::store_trust_withdrawal``
   * - ``u_store_cover.trust_withdrawn_lock_loss``
     - a loop leaving its lock withdraws trust
     - ``diversity/top::trust_lock_drop_staggered``
   * - ``u_store_cover.trust_withdrawn_gear_drop``
     - a loop leaving its tracking gear withdraws trust
     - ``store::store_trust_withdrawal``
   * - ``u_store_cover.trust_withdrawn_carrier_change``
     - a carrier select that differs from the entry withdraws trust
     - ``diversity/top::trust_carrier_change_staggered``
   * - ``u_store_cover.trust_update_dropped``
     - a register write drops an update in flight
     - ``store::store_register_meets_update``
   * - ``u_store_cover.drift_saturated``
     - the drift update saturates
     - ``store::store_drift_saturation``
   * - ``u_bgl_acq_ctrl_sva.carrier_change_in_search``
     - a carrier change during a search restarts the path
     - ``acq_ctrl::ctrl_carrier_change``
   * - ``u_bgl_acq_ctrl_sva.carrier_change_in_track``
     - a carrier change while tracking restarts the path
     - ``acq_ctrl::ctrl_carrier_change``
   * - ``u_bgl_acq_ctrl_sva.rate_load_at_warm_start``
     - the stored timing rate is loaded at a warm start
     - ``acq_ctrl::ctrl_timing_rate``
   * - ``u_bgl_acq_ctrl_sva.seed_wait_in_warm``
     - the carrier is held in ``ACQ_WARM`` for the seed wait after a gap
       past ``phase_gap_ticks``
     - ``acq_ctrl::ctrl_blockage``
   * - ``u_bgl_acq_ctrl_sva.lock_clear_in_warm``
     - the carrier lock detector is held clear in ``ACQ_WARM`` with the loop
       outside the window
     - ``acq_ctrl::ctrl_warm_window_lock``
   * - ``u_bgl_acq_ctrl_sva.warm_reseed_at_result``
     - a warm line found with another M than the hunting one re-seeds in the
       warm form
     - ``acq_ctrl::ctrl_warm_orders``
   * - ``u_bgl_acq_ctrl_sva.resume_with_timing_restart``
     - a resume past ``phase_gap_ticks`` restarts the timing window
     - ``acq_ctrl::ctrl_gap_from_lock``
   * - ``u_bgl_acq_ctrl_sva.warm_line_run_out``
     - a warm line gives no lock within the warm lock wait and the path falls
       back to a cold search
     - ``acq_ctrl::ctrl_warm_lock_wait``
   * - ``u_bgl_acq_ctrl_sva.cold_first_eighth``
     - the first cold search after a return takes M = 8 after an 8PSK header,
       with M_acq = 4
     - ``acq_ctrl::ctrl_cold_order``
   * - ``u_bgl_acq_ctrl_sva.first_search_at_sample``
     - an idle path starts its cold search at its first sample
     - ``acq_ctrl::ctrl_first_sample``
   * - ``u_bgl_acq_ctrl_sva.line_left_on_timer``
     - the line timer, not the RETRY window, ends a line without frame lock
     - ``acq_ctrl::ctrl_line_timer``
   * - ``u_bgl_acq_ctrl_sva.held_line_left``
     - a held line is left on the line timer after its hold
     - ``acq_ctrl::ctrl_line_held``
   * - ``u_bgl_acq_ctrl_sva.judged_past_base``
     - a line with both locks and no steady lock is kept past 512 symbols
       while it awaits its first verdict
     - ``acq_ctrl::ctrl_line_judged``
   * - ``u_bgl_acq_ctrl_sva.held_after_off``
     - a held line stays held on one verdict off the carrier
     - ``acq_ctrl::ctrl_line_off_twice``
   * - ``u_bgl_acq_ctrl_sva.check_exit_taken``
     - a line check verdict off the carrier leaves a locked line
     - ``acq_ctrl::ctrl_line_check_off``
   * - ``u_bgl_acq_ctrl_sva.line_back_taken``
     - frame lock during a cold search takes the path back to the line the
       search left
     - ``acq_ctrl::ctrl_line_back``
   * - ``u_bgl_acq_ctrl_sva.search_reading_swap``
     - the search reading swaps a cold line for the candidate its two halves
       name
     - ``acq_ctrl::ctrl_search_reading``
   * - ``u_bgl_acq_ctrl_sva.search_reading_swap_outward``
     - the candidate named lies further from ``base_fcw`` than the found line
       (carrier at the window edge, alias found near ``base_fcw``)
     - ``acq_ctrl::ctrl_search_reading``
   * - ``u_bgl_acq_ctrl_sva.search_reading_kept``
     - a cold line is kept with a search reading that does not swap it
     - ``acq_ctrl::ctrl_search_reading``
   * - ``u_bgl_ingest_sva.decision_step_taken``
     - a decided symbol takes its share of the input mean out of the DC
       estimate
     - ``frontend::ingest_dc_decisions``
   * - ``u_bgl_ingest_sva.gear_back_taken``
     - the first decision step after reset drops the DC gear back to 10
     - ``frontend::ingest_dc_decisions``, ``frontend::ingest_dc_gear_once``
   * - ``u_bgl_crec_decision_sva.decision_sent``
     - carrier recovery sends a decided direction to ingest
     - ``path::carrier_at_dc_short``

.. list-table:: Reset
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``u_bdm_cover.reset_mid_traffic``
     - ``rst_ni`` asserted while samples flow and a frame is in the
       deinterleaver
     - ``top::reset_mid_traffic``
   * - ``u_bdm_cover.reset_mid_output``
     - ``rst_ni`` asserted while a data byte is offered
     - ``top::reset_mid_output``
   * - ``u_bdm_cover.reset_access_first_cycle``
     - an AXI4-Lite request pending in the first cycle after the synchronized
       reset is released
     - ``top::reset_mid_traffic``
   * - ``u_dil_cover.reset_mid_drain``
     - reset while a bank is read
     - ``dil/bench::reset_mid_traffic``
   * - ``u_rs_cover.reset_mid_codeword``
     - reset while a codeword enters or leaves the decoder
     - ``rs/decoder::reset_mid_traffic``
   * - ``u_div_cover.reset_mid_traffic``
     - reset while a burst is open on a path, between its start token and
       its end or abort token
     - ``diversity/select::reset_mid_traffic``

The block has one reset, so the unit points above are that reset seen from
each unit's own bench.

.. list-table:: Corner cases of the requirements
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``u_frame_cover.blockage_in_unique_word``
     - the first blocked symbol of a blockage falls inside a unique word
     - ``top::blockage_in_unique_word``
   * - ``u_path_cover.warm_fail_then_cold``
     - a warm search finds no line and the path starts a cold search
     - ``top::return_outside_window``
   * - ``u_path_cover.strobe_skip_in_payload``
     - the interpolator skips a strobe while the path is in a payload
     - ``top::strobe_skip_mid_codeword``
   * - ``u_path_cover.strobe_insert_in_payload``
     - the interpolator inserts a strobe while the path is in a payload
     - ``top::strobe_insert_mid_codeword``
   * - ``u_frame_cover.slip_8psk``
     - a slipped verdict of an 8PSK burst
     - ``top::cycle_slips``
   * - ``u_bdm_cover.path_blocked_whole_frame``
     - in the diversity build, every burst of a frame of two or more bursts
       taken from one path while the other was blocked, judged by the
       selection reports because they lag the path inputs
     - ``diversity/top::one_path_frame_blocked``

A code change while the deinterleaver drains is the group above.

Reacquisition
-------------

``make reacquisition`` runs the reacquisition bench (``dv/tests/reacq``) on
both builds and then prints the results table. Each run drives one stream with
blockages of 10 ms, 100 ms, 1 s and 2 s in sequence, each ending in
mid-payload, and measures the symbols from each return to both lock detectors
against the 256 of the specification. The first whole burst after each return
must decode with no erasure beyond the blocked bytes.

The lock of a return is the first lock that holds. Counting starts once a lock
bit has been seen low after the return, so a lock held from before the gap
does not count. A lock seen in cycle t holds when both lock bits stay high
from t on and:

- if a search (PATH_STATE cold or warm search) runs at t, that search ends
  with a line found, and both locks stay high for 64 symbols after its result
  with no new search started;
- otherwise both locks stay high for 64 symbols after t with no search
  started.

The return's lock time is then t. A lock that drops, whose search finds no
line or after which a search starts (a failed warm search followed by a cold
one, for example) is logged and not counted, and the watch goes on from the
next lock. Every return of ``make reacquisition`` must also be one warm
acquisition and no cold one on every blocked path (PATH_WARM_ACQS and
PATH_COLD_ACQS read before the gap's ticks and 1,300 symbols after the
return, past the result of an alternating warm search), and a run fails on a return that goes cold.

Time base
~~~~~~~~~

One tick is one microsecond in traffic and in gaps alike. The bench compresses
the tick only inside a gap:

- In traffic a tick is driven with every 4 x Rs-th sample (every 400th sample
  at 100 Msym/s and every 4th at 1 Msym/s), also when the samples are driven
  back to back. The drift per symbol is then the channel's own at the run's
  symbol rate.
- Inside a gap the samples stop and the gap's ticks are driven one per cycle,
  so a 2 s gap is 2,000,000 ticks and takes 2,000,000 cycles.
- At 1 Msym/s the samples are spaced 100 cycles apart from the pause before a
  return to 16 symbols past the lock, and back to back otherwise. Outside
  those stretches, latencies counted in cycles act as at 100 Msym/s and those
  counted in ticks as at 1 Msym/s.

GAP, STORE_ERROR, RETRY, TRIAL_DELAY and STORE keep their reset values. PHASE_GAP is
set to 9,000 ticks, and after every gap at or above it the bench moves the
channel's timing phase by a random fraction of a symbol.

The burst of each return is followed by enough traffic for the store to write
its entry again before the next gap. The bench sizes it from the STORE value
of the run as the UW and header that open trust, one update interval of 2^U
ticks and two of the longest bursts in case the first UWs are missed. At the
reset value this is up to 104,480 symbols at 100 Msym/s and 3,104 at
1 Msym/s. With less traffic the entry written before the 1 s gap would also
serve the 2 s return, with the age and error bound of both gaps. Masts and tunnels on a
line are seconds apart, so such a return would be an artefact of the bench.

Channel drift
~~~~~~~~~~~~~

The channel model drifts at its own constant rate, in FCW per tick, through
traffic and gaps. The bench reads the offset store only to report it, so an
error in the learned drift shows as a prediction error at the return.

The nominal drift comes from the train's Doppler rate. A train at up to
300 km/h that brakes at about 1 m/s² on a curve with up to 2 m/s² of
centripetal acceleration sees at most about 2.2 m/s² along the line of sight,
which is about 150 Hz/s at a 20 GHz Ka-band carrier. We take 300 Hz/s to leave
a margin. With four samples per symbol the drift in FCW per tick is
300 Hz/s x 1e-6 s / (4 Rs) x 2^32. Every nominal run of ``make
reacquisition`` uses it.

.. list-table:: Drift figures
   :header-rows: 1

   * - Figure
     - Symbol rate
     - FCW per tick
     - STORE_DRIFT
     - Move over a 2 s gap
   * - nominal, 300 Hz/s
     - 100 Msym/s
     - 0.00322
     - 211
     - 6,442 FCW, 0.08 % of the half-width
   * - nominal, 300 Hz/s
     - 1 Msym/s
     - 0.322
     - 21,111
     - 644,245 FCW, 7.7 % of the half-width
   * - stress
     - 1 Msym/s (11.2 kHz/s)
     - 12
     - 786,432
     - 24,000,000 FCW, 2.9 half-widths

The warm window is the SEARCH_WINDOW reset value, +-8,388,608 FCW (a
half-width of Rs/128). Over a 2 s gap the stress drift moves the carrier 2.9
half-widths,
so a warm search centred on a prediction without the drift misses the line,
and only the learned drift brings the search onto it.

The stress figure runs once per build at 1 Msym/s (QPSK, Es/N0 8.5 dB,
roll-off 0.20, seed 1) with 240,000 symbols of learning traffic before the
first gap, 234 store updates at the reset interval of 1,024 ticks. The
acquisition notes (Gains, interval and stale limit) have the drift learned
within about 0.2 s of trusted tracking, so a shorter stretch would test the
learning time rather than the learned value. At 100 Msym/s the same number
of updates takes 24 million symbols, which the bench cannot drive in a run,
so the stress figure is not run there.

The acquisition notes derive a drift error of 0.195 FCW per tick at one
sigma for the reset gains. The bench bound is looser, a quarter of the warm
window's half-width over the longest gap, so that it fails only on a learning
error that would put a return near the edge of the window.
Before every gap and on every blocked path, the stress run and the stress
trust test require the stored drift (STORE_DRIFT / 2^16) within 1.05 FCW per
tick of the channel's, so that its error over 2,000,000 ticks stays within
2,097,152 FCW.

Results table
~~~~~~~~~~~~~

``dv/tests/reacq/reacq_table.py`` prints one line per run with the symbols to
both locks per gap, and then one row per gap with:

- the symbols from the return to both locks, against 256;
- whether the first whole burst after the return decoded with no erasure;
- STORE_DRIFT read during the gap, per path, against the channel's drift;
- the prediction error at the return, PATH_FCW read in the warm search less
  the channel's carrier at the return, as a fraction of Rs (``not warm`` when
  the return did not go through a warm search).

Trust rule of the offset store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The store may learn only from a lock it can trust, so a bad return must leave
the entry's frequency, drift and timing rate as they were. The tests in
``dv/tests/reacq/trust_cocotb.py`` run on both builds (``top::NAME`` and
``diversity/top::NAME_staggered``, with path 1 blocked 48 symbols after
path 0). All of them use ticks at 1 Msym/s and the nominal drift unless the
table says otherwise. The first four run in ``make test`` and take under a
minute each. The last two drive two 2 s gaps (4,000,000 cycles of ticks) and
are targets.

.. list-table:: Trust rule tests
   :header-rows: 1
   :widths: 26 46 28

   * - Test
     - Stimulus
     - Check
   * - ``trust_wrong_line``
     - 8PSK at 20 dB, STORE with U = 4, 10 ms gap. At the end of the gap
       each path's entry is written Rs/8 below its carrier at the return,
       with the channel's drift and order set {8PSK}, so the warm search with
       M = 8 finds the neighbouring line at the prediction and the loops lock
       Rs/8 off the carrier.
     - on every path, tracking with both locks and the loop within Rs/64 of
       -Rs/8 from the carrier, held without a break for 2,000 symbols within
       4,000 symbols of the return, no frame lock gained after the return, and
       STORE_FCW, STORE_DRIFT, STORE_STAMP and STORE_INFO as written
   * - ``trust_noise_at_tunnel_mouth``
     - QPSK at 12 dB, U = 4. A 10 ms dead gap ends in 1,000 symbols of noise
       alone at the power of signal plus noise, then 10 ms more of dead input.
       The carrier lock threshold is 0 over the noise.
     - entry unchanged up to the real return, and both locks on the noise for
       at least one update interval
   * - ``trust_lock_drop``
     - QPSK at 12 dB, U = 7 (128 symbols). 64 symbols after a header the
       carrier lock detector leaves lock for about one 32-symbol window
       (threshold raised, one window to leave) and relocks.
     - entry written in the 600 symbols before the drop, and unchanged from
       the drop to 16 symbols before the next UW
   * - ``trust_carrier_change``
     - QPSK at 12 dB, U = 4. Entry 5 is preloaded 0.002 Rs above the carrier,
       and in mid-burst CTRL selects it while the channel moves onto it, with
       no gap.
     - entry 0 unchanged over the next 3,000 symbols, and entry 5 written
       within 0.0005 Rs of the new carrier
   * - ``trust_second_gap_after_30ms`` (target)
     - QPSK at 8.5 dB, roll-off 0.20, samples 100 cycles apart around each
       return. A 2 s gap, 30 ms of traffic, a second 2 s gap.
     - both returns one warm acquisition with both locks within 256 symbols
   * - ``trust_two_long_gaps_stress`` (target)
     - as above under the stress drift, with 240,000 symbols of learning and
       the two 2 s gaps 200 ms apart
     - as above, and the stored drift within 1.05 FCW per tick of the
       channel's before each gap

The stress run of ``make reacquisition`` checks the same drift bound before
each of its four gaps.

Warm-start rules
~~~~~~~~~~~~~~~~

Four rules of warm start are being changed in the design: the offset store
entry records the set of orders its trusted headers carried, a cold result
after a failed warm search is loaded with the loop integrator cleared, both
gap limits (GAP and PHASE_GAP) count from the last cycle in which both loops
held lock in their tracking gears, and the stale limit becomes the age at
which the prediction's error bound reaches half the warm window. The tests in
``dv/tests/reacq/warm_start_cocotb.py`` check these rules at the ports. Each
runs on both builds, as ``top::NAME`` and ``diversity/top::NAME_staggered``
(path 1 blocked 48 symbols after path 0). The input is dead over each
blockage unless the table says otherwise, roll-off is 0.20 and M_acq is 4.

Tests that need a warm search to fail on the noise keep the SEARCH reset
value of 16 frames for every search. With the one-frame searches of the
reacquisition runs the warm search over the window bins took a noise peak for
the line in a first run of ``cold_after_warm_fail``, so that case is kept as
``cold_after_warm_fail_one_frame``. Where a test writes the entry itself, it
writes STORE_FCW and STORE_DRIFT in the gap so that the prediction has a
stated error at the return, and the order set through one function of the
bench (``order_info``). Until the store defines the fields of the set, that
function writes the highest order of the set into STORE_INFO[2:1].

.. list-table:: Warm-start tests
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Check
   * - ``cold_after_warm_fail``
     - QPSK at 8.5 dB, 1 Msym/s ticks, 10 ms gap, the entry written 0.05 Rs
       above the carrier, searches of 16 frames
     - one failed warm search and one cold acquisition, both locks within
       2,048 symbols of the cold search start, no lock while the loop is more
       than Rs/64 from the carrier, bursts from 256 symbols after the lock on
       decoded clean and none wrong unflagged before
   * - ``cold_after_warm_fail_one_frame``
     - as above with searches of one frame
     - as above
   * - ``warm_return_qpsk_on_8psk_entry``
     - QPSK at 8.5 dB, 100 Msym/s, 10 ms gap, the entry written with the
       order set {QPSK, 8PSK} 1e-3 Rs from the carrier
     - one warm and no cold acquisition, both locks within 256 symbols, the
       first whole burst after the return clean
   * - ``warm_return_8psk_on_mixed_entry``
     - as above with 8PSK at 14 dB
     - as above
   * - ``return_8psk_mod8_line``
     - 8PSK at 14 dB, 100 Msym/s, bursts of eight codewords (5,440 payload
       symbols, so that the cold searches see no BPSK unique word or header),
       order set {QPSK, 8PSK}, the entry three window half-widths from the
       carrier, searches of 16 frames
     - the line found by the first or second cold search, both locks within
       2,048 symbols of the start of the last cold search, no lock off the
       carrier by more than Rs/64, bursts after the relock clean
   * - ``qpsk_return_after_8psk_header``
     - 1 Msym/s, 10 ms gap, 8PSK bursts at 14 dB up to the gap, which starts
       after the header of the last one and takes the unique word and header
       of the first QPSK burst, then QPSK at 8.5 dB, order set {QPSK, 8PSK},
       the entry three window half-widths from the carrier, searches of 16
       frames
     - one failed warm search and one cold acquisition, both locks within
       2,048 symbols of the start of the first cold search, no lock off the
       carrier by more than Rs/64, bursts from 256 symbols after the lock on
       decoded clean and none wrong unflagged before
   * - ``psk8_return_after_8psk_header``
     - 8PSK at 14 dB, 1 Msym/s, 10 ms gap after an 8PSK header, bursts of
       eight codewords, order set {QPSK, 8PSK}, the entry three window
       half-widths from the carrier, searches of 16 frames
     - as above
   * - ``blockage_inside_relock``
     - QPSK at 12 dB, 100 Msym/s, a 500 ms gap with the timing phase moved by
       half a symbol, then a 20 us gap 40 symbols after its return, PHASE_GAP
       9,000 ticks
     - one warm and no cold acquisition at the second return, both locks
       within 256 symbols of it, the first whole burst after it clean
   * - ``gap_between_phase_gap_and_gap``
     - QPSK at 12 dB, 100 Msym/s, 50 ppm clock, a 60 us gap (PHASE_GAP 20 and
       GAP 100 ticks, the reset values) with the timing phase moved by half a
       symbol
     - no cold acquisition, both locks within 256 symbols, the first whole
       burst after the return clean
   * - ``two_long_gaps`` (target)
     - QPSK at 8.5 dB, 1 Msym/s ticks, noise through two 1.5 s gaps 20 ms
       apart, samples 100 cycles apart around each return. STORE is set to
       U = 15 in the first gap, so that no trusted update lands between the
       gaps and the entry is 3.02 s old at the second return.
     - both returns one warm acquisition with both locks within 256 symbols,
       and the entry not written between the gaps
   * - ``false_lock_inside_window``
     - 8PSK at 14 dB, 100 Msym/s, order set {8PSK}, the entry 0.75 of the
       window half-width from the carrier, searches of 16 frames
     - the carrier lock never high for 32 symbols with the loop more than
       Rs/1024 from the carrier, both locks within 5,120 symbols (a warm and
       two cold searches), bursts from 256 symbols after the lock clean and
       none wrong unflagged before

The lock near the carrier is judged on the loop's total frequency, PATH_FCW
plus PATH_INTEGRATOR from the path status, against the channel's carrier at
the return. The window half-width is Rs/128, so Rs/64 separates a lock at a
prediction outside the window from one on the line. At Rs/1024 an 8PSK loop
turns by half a decision region (pi/8) in 64 symbols, two lock windows.

Every test but ``two_long_gaps`` runs in ``make test``. The 16 runs took 262
CPU-seconds together with the models built and no coverage (``pytest -m "not
target" dv/tests/reacq`` on the RTL of ``2cc1b91``), 44.6 s for the longest,
``diversity/top::blockage_inside_relock_staggered``. The two cases of the cold
search order after an 8PSK header came later and are not in that figure.
``two_long_gaps`` drives 3,000,000 cycles of ticks and took 208 s of wall time
on the single-path build and 391 s on the diversity build.

The return monitor of these tests logs the M of each search result, read
from the path's ``search_acq_m_log2`` (public in the model of the block).

Run time
~~~~~~~~

Every 2 s gap costs 2,000,000 cycles of ticks, and the whole block simulates
at about 9,400 cycles per second with the samples held and 6,700 with a
sample in every cycle on one core. A run at 1 Msym/s is dominated by its
3.11 s of gaps. A run at 100 Msym/s also drives about 2.1 million samples,
most of them in the traffic after each return. The runs below were timed by
the test runner with the model already built, on a loaded eight-core machine,
so the wall times are long. The two long trust tests were timed with an
earlier bench on a less loaded machine:

.. list-table:: Single-path runs of the reacquisition targets
   :header-rows: 1

   * - Run
     - Wall
     - CPU
   * - ``reacq-qpsk_r020_100m_s1``
     - 1,171 s
     - 419 s
   * - ``reacq-8psk_r020_100m_s1``
     - 1,239 s
     - 430 s
   * - ``reacq-bpsk_r020_100m_s1``
     - 1,716 s
     - 549 s
   * - ``reacq-qpsk_r035_100m_s1``
     - 1,667 s
     - 608 s
   * - ``reacq-qpsk_r020_100m_s1_dead``
     - 1,381 s
     - 581 s
   * - ``reacq-qpsk_r020_1m_s1``
     - 539 s
     - 200 s
   * - ``reacq-8psk_r020_1m_s1``
     - 659 s
     - 219 s
   * - ``reacq-bpsk_r020_1m_s1``
     - 903 s
     - 272 s
   * - ``reacq-qpsk_r035_1m_s1``
     - 832 s
     - 285 s
   * - ``reacq-8psk_r020_1m_s1_dead``
     - 773 s
     - 287 s
   * - ``reacq-qpsk_r020_1m_s1_stress``
     - 1,368 s
     - 415 s
   * - ``top::trust_second_gap_after_30ms``
     - 616 s
     - 366 s
   * - ``top::trust_two_long_gaps_stress``
     - 795 s
     - 538 s

The wall time was about three times the CPU time because the machine was
loaded. Nominal diversity runs at 1 Msym/s took 413 to 451 s of CPU, 1.6 to
2 times the single-path figures. A nominal diversity run at 100 Msym/s took
about 1,990 s of wall time by the simulator's own count, and its CPU time was
not recorded. Earlier, on
the diversity build, the stress run took 573 s of wall time and 515 s of CPU,
and the two trust tests 1,044 s and 1,208 s of wall time and 623 s and 766 s
of CPU, 1.4 to 1.7 times their single-path figures. The full set is 54 runs
(48 target runs, two stress runs and four dead-input runs), half of them on
each build, which comes to about eight CPU-hours if a diversity run costs
1.8 times a single-path one.

Where the time of a 100 Msym/s run goes was measured with short runs of
40,000 cycles each on the single-path top level (``-m target
dv/tests/reacq/test_profile.py``, tree of ``2cc1b91``), as process CPU time,
on the eight-core machine at a load average of about 14. The figures move by
up to a third between runs at that load, so only their ratios are read.

.. list-table:: CPU cost of one cycle of the whole block
   :header-rows: 1

   * - Run
     - Cycles per CPU second
     - CPU per cycle
   * - Verilated model in a C++ clock loop (``model_loop.cpp``), samples held
     - 44,500
     - 22 us
   * - the same with a sample in every cycle
     - 46,400
     - 22 us
   * - cocotb, Python clock (the benches' clock), samples held
     - 13,400 to 15,000
     - 67 to 75 us
   * - cocotb, simulator clock (``impl="gpi"``), samples held
     - 24,200
     - 41 us
   * - cocotb, Python clock, one coroutine writing a sample per cycle
     - 11,200
     - 89 us
   * - cocotb, simulator clock, the same coroutine
     - 15,300
     - 65 us
   * - reacquisition bench in a gap (samples held, ticks one per cycle)
     - 26,900
     - 37 us
   * - reacquisition bench in traffic, samples back to back
     - 7,600
     - 132 us
   * - the same with the lock watch as it was (whole status unpacked)
     - 6,100
     - 163 us
   * - the same with the lock watch reading three fields by shifts
     - 6,400
     - 155 us

The model itself costs about a sixth of a cycle in traffic. The Python clock
costs about twice the model, the sample driver, the output sinks and the
bench's bookkeeping most of the rest, and a per-cycle watch of the path status
about a fifth more. In a 100 Msym/s run (about 2.1 million samples and 3.11
million ticks in gaps) the traffic is therefore about 70 % of the CPU time.
The bench rows were taken with the Python clock, before the two changes below,
which are the cheap part.

- The lock watch and the warm-start monitors read the state and lock fields
  by shifts from handles kept once, instead of unpacking the whole status
  struct through a new handle lookup in every cycle.
- The reacquisition bench lets the simulator drive the clock (cocotb's
  ``impl="gpi"``). The other top-level benches keep the Python clock.

Runs with both clocks gave the same outcome, and the same lock figures where
the test logs them:
``top`` cold_after_warm_fail, warm_return_qpsk_on_8psk_entry,
warm_return_8psk_on_mixed_entry, return_outside_window,
blockage_in_unique_word, warm_return_8psk_stored_order,
timing_cold_rolloff_005, warm_return_8psk_s1 to s3 and trust_lock_drop, and
``diversity/top`` return_outside_window_staggered. The CPU time of the
simulation, as the test runner records it with the model built, fell as
below.

.. list-table:: CPU time of one run with the Python and the simulator clock
   :header-rows: 1

   * - Test
     - Python clock
     - Simulator clock
   * - ``top::return_outside_window``
     - 16.0 s
     - 12.0 s
   * - ``top::warm_return_8psk_s3``
     - 24.2 s
     - 19.2 s
   * - ``top::trust_lock_drop``
     - 7.6 s
     - 5.5 s
   * - ``diversity/top::return_outside_window_staggered``
     - 21.8 s
     - 15.4 s

The gap row of the table above is faster than the bare Python clock although
both run the same clock, which we take for the load on the machine and did
not trace.

Results on 6985a02
~~~~~~~~~~~~~~~~~~

We made 28 of the 54 runs on the RTL of ``6985a02`` with seed 1: the 24
nominal runs, both stress runs and the two dead-input runs at 1 Msym/s. At
each gap the signal falls by 30 dB and the noise goes on, and after each gap
the bench moves the timing phase by a random fraction of a symbol. The 24
seed-2 runs and the two dead-input runs at 100 Msym/s were not made. A run at
100 Msym/s took 40 to 90 minutes of wall time beside other jobs, and the
whole set did not fit in the machine time left after the layouts. No run was
made on the RTL merged after ``6985a02`` (the warm window lock clear, the
eight-frame warm search with M = 8, the store's boundary rule and the
acquisition count at 1,000 symbols).

.. list-table:: Symbols from the return to both locks, worst path, ``make reacquisition`` on ``6985a02`` (seed 1)
   :header-rows: 1
   :widths: 20 40 40

   * - Build and rate
     - Within 256 symbols
     - Missed
   * - single-path, 1 Msym/s
     - QPSK at the four roll-offs 192 to 253, 8PSK 194 to 196 (dead input
       193 to 226)
     - BPSK, 197 to 224 and 302 at the 1 s return
   * - diversity, 1 Msym/s
     - QPSK 197 to 229, 8PSK 195 to 229 (dead input 194 to 227), BPSK 203 to
       256
     - none
   * - single-path, 100 Msym/s
     - BPSK 208 to 240, 8PSK 209 to 242
     - QPSK at every roll-off, 369, 369, 401 and 465 at the 10 ms return
       (roll-off 0.05, 0.10, 0.20 and 0.35) and 243 to 275 at the 100 ms
       return
   * - diversity, 100 Msym/s
     - QPSK at roll-off 0.35 212 to 246, 8PSK 211 to 243
     - QPSK at roll-off 0.05 to 0.20, path 0 277.75 after the 100 ms return
       in all three, and BPSK 264 and 268

Every return started a warm search. On diversity path 1, five warm searches
failed with predictions within 1.4e-5 Rs, and a cold search followed each.
The single-path QPSK misses at 100 Msym/s come with accurate warm predictions
and were not traced. Their figures step in 32-symbol lock windows, and the
same cases lock within 199 symbols at 1 Msym/s. The worst return of the runs
with the noise through the gap took 465 symbols.

The first whole burst decoded with no erasure beyond the blocked bytes after
107 of the 112 returns. It did not after the 10 ms return of single-path QPSK
at roll-off 0.05, 0.10 and 0.35 and of diversity QPSK at 0.10, and after the
2 s return of single-path 8PSK, all at 100 Msym/s. In the diversity 8PSK run
at 100 Msym/s three later bursts were lost after path 1's failed warm
searches. The eight-frame warm search came after these runs, so its effect on
those searches is not measured. Each miss is listed with its figures in
``dv/known_failures.txt``.

.. list-table:: Stored drift before each gap, ``make reacquisition`` on ``6985a02``
   :header-rows: 1

   * - Run
     - Channel drift (FCW per tick)
     - Stored drift (FCW per tick)
   * - stress, single-path
     - 12
     - 10.974 to 11.580
   * - stress, diversity path 0
     - 12
     - 11.447 to 12.018
   * - stress, diversity path 1
     - 12
     - 10.762 to 11.421, missing the bound by 0.19 before the 2 s gap
   * - nominal, 100 Msym/s
     - 0.0032
     - 0
   * - nominal, 1 Msym/s
     - 0.322
     - -1.24 to +1.84

The prediction error at the returns of the stress runs reached -2.3e-3 Rs
(path 1 at the 2 s return). In the nominal runs it stayed within 5.6e-5 Rs at
100 Msym/s and reached 2.4e-3 Rs at 1 Msym/s.

Every return of the stress runs was warm, with both locks within 196 to 200
symbols. At 1 Msym/s the nominal runs do not learn the drift, because each
return adds a re-anchor and at most one alpha-beta step. At 100 Msym/s the
stored drift stays 0.

The two long trust tests were run one by one on the tree of the store's
boundary rule, before its merge with the warm window lock clear and the
eight-frame search. Their commit was not recorded. Both returns of every run
were warm.

.. list-table:: Symbols from the return to both locks in the long trust tests (``make targets``)
   :header-rows: 1

   * - Test
     - Single-path
     - Diversity, path 0 / path 1
   * - ``trust_two_long_gaps_stress``
     - 198.75 and 195.75, stored drift 11.41 and 11.88 against 12
     - 199.75 / 198.75 and 195.75 / 196.75
   * - ``trust_second_gap_after_30ms``
     - 197.75 and 200.75
     - 197.75 / 194.75 and 200.75 / 195.75

With 24,000 symbols of learning before the first gap the stress trust test
had stored 4.2 against 12 FCW per tick, which is why the bench now gives it
240,000 symbols.

The bench has these limits:

- It counts the locks seen during a warm search that then fails as the
  return's lock, and it passes a run whose returns are all cold.
- With the noise going on, the reset blockage thresholds cannot see a 30 dB
  drop at BPSK 6 dB or QPSK 8.5 dB, so the bench sets ``BLOCK_THRESHOLD``
  from the Es/N0.
- The scoreboard can match a failed strict frame to a later lenient frame of
  the same code. The lost-frame lists of the two QPSK runs at roll-off 0.10
  and 100 Msym/s are therefore longer than the decoder's failure counts.
- In the diversity corners with one path blocked, the tick is compressed over
  that path's gap while the other path is in traffic. The unblocked path then
  learns under ticks a few cycles apart, which a terminal never sees.

Acquisition exits, start-up and idle
------------------------------------

These whole-block tests are written from the interface specification (Line
timer, PATH_STATE, When a write takes effect, Reset). The register watch of
the line-timer tests polls PATH_STATE, PATH_FCW, PATH_INTEGRATOR and the
bursts counter about every 16 symbols, so their limits carry a 64-symbol
margin.

==============================  ==============================================
Test file (``dv/tests/top/``)   What it checks
==============================  ==============================================
``test_line_exit.py``           the wrong eighth-power line, noise lines at
                                start-up, long fades without a blockage tag
                                at QPSK 20 dB and over a UW of 4,256-symbol
                                bursts at 8.5 dB (each line without frame
                                lock left within W, both locks on the carrier
                                from at most 2,048 symbols after the return
                                to the end), short ones that keep frame lock
                                and the line, and the first search taking the
                                registers written before the first sample
``test_line_hold.py``           a line with both locks on the carrier kept
                                through the next UW and its header, with
                                1,088 to 16,480 symbols between UWs and in a
                                mixed order of modulations, after the first
                                sample, ``COMMAND[0]``, an enable and warm and
                                cold returns, and that burst and every later
                                one decoded (the requirements: locked when the
                                next UW arrives, payloads up to 2,040 bytes)
``test_cold_line.py``           cold acquisition of 8PSK with M_acq = 8 and
                                the reset search, at 14 dB and 10 dB, with
                                2,040-byte and shorter payloads and random
                                carriers and clocks: both locks on the
                                carrier (1e-3 Rs) within 2,048 symbols, the
                                line kept to its next UW and header, and at
                                14 dB that burst and every later one decoded;
                                and right lines at the lowest Es/N0 of each
                                modulation whose first UW comes past W, past
                                the first verdict or past the second verdict
``test_dc_line.py``             the DC loop with the carrier on a line of the
                                burst rate (k over the UW spacing), QPSK, BPSK
                                and 8PSK bursts of several spacings at
                                DEMAP = 185: every codeword after the lock
                                decoded and its erasures within the model's
                                count on the same samples, with controls at
                                DC, near DC, between two lines and with the
                                DC estimate held
``test_acquisition.py``         a DC offset of 0.5 to 1.5 times the RMS from
                                the first sample, and a disabled path (no
                                burst, report or counter move, lock bits at
                                0, a cold search after the enable)
``test_warm_quality.py``        warm returns with drift and a noise gap at
                                20 dB and after a dead gap at 8.5 dB: locks
                                within 256 symbols, the loop within 2e-4 Rs
                                at the first UW and the first burst verified
``test_lock_clear.py``          lock bits at 0 within 2 cycles of each search
                                start (checked against 10), unchanged through
                                a blockage, and at 0 within 4 cycles of a
                                disable (checked against 10)
``test_reset_pulse.py``         ``rst_ni`` low for 1 to 3 cycles at 1, 1,250
                                and 2,499 ps after a rising edge in traffic,
                                a register read in the first cycle after each
                                reset and a clean reacquisition, with every
                                checker armed from the first reset
==============================  ==============================================

The acquisition, framing, front-end and carrier unit benches check the same
rules at their ports (``ctrl_line_timer``, ``ctrl_line_timer_m8``,
``ctrl_line_confirmed``, ``ctrl_first_sample``, ``ctrl_disable_locks``, the
``hold_*`` framing cases, ``ingest_dc_startup``), and
``dv/tests/reacq/test_gear.py`` checks the carrier's tracking gear after warm
returns. ``dv/tests/path/test_path_dc.py`` runs the DC start-up on the path
bench, and the DC estimate with the carrier at DC (bursts of RS(48,32), and
8PSK bursts of RS(3,1) with a real offset of half the RMS), which must follow
the real offset alone.

CI and regression runs
----------------------

``make ci`` runs ``make lint``, ``make elab``, ``make formal``, ``make
mutants``, ``make test`` and ``make coverage``, and ends with a table of the
wall and CPU time of each stage, taken with ``/usr/bin/time``. The test stage
starts first and runs beside lint, elab, formal and the mutant rows, and the
coverage report follows it. The budget of ``make ci`` is 30 minutes on eight cores
and 200 CPU-minutes, so that the run also ends inside the CI limit of two
hours on a machine with two cores.

``make regress`` is the whole suite, which a release passes. It runs ``make
test`` together with the tests listed below and reports coverage in the same
way. A test leaves ``make ci`` only where a shorter test in ``make ci`` checks
the same feature. The list is kept in ``dv/tests/conftest.py``, which marks
those tests ``regress``.

.. list-table:: Tests in make regress only
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Test in ``make ci`` that checks the same feature
   * - ``model::test_rs_encode_matches_galois[255-32]``
     - ``model::test_rs_encode_matches_galois[33-32]``, the same p = 32
       encoder against galois on a shorter codeword (``[255-2]`` checks a
       codeword of full length)
   * - ``acq::test_line_check_rate``, the line check verdict rates over
       300 blocks for 14 cases of signal, M and Es/N0
     - ``acq::test_line_check[rate_qpsk_carrier_6db]`` for the carrier cases
       and ``acq::test_line_check[rate_8psk_alias_22db]`` for the aliases,
       the same cases over eight blocks
   * - ``top::test_flywheel_long_gap[2]`` to ``[4]`` and the same seeds of
       ``test_flywheel_long_gap_diversity``, three UWs lost over 33,120
       symbols with the carrier and clock drawn per seed
     - ``top::test_flywheel_long_gap[1]`` and
       ``test_flywheel_long_gap_diversity[1]``, the same stimulus on seed 1
   * - ``top::test_cold_line`` and ``test_cold_line_diversity``, the other
       seeds and forms of the 8PSK cold starts at 14 and 10 dB and of the
       right lines at the lowest Es/N0
     - the case of the same kind in ``make ci`` named in
       ``dv/tests/conftest.py`` (the customer's case on both builds, one
       short 14 dB and one 10 dB start, one BPSK and one 8PSK right line)
   * - ``top::test_dc_line`` on the other lines, spacings and controls, and
       the +1/352 Rs case on the diversity build
     - ``top::test_dc_line[line_qpsk_p1_s11]`` for the QPSK and BPSK lines,
       ``test_dc_line_diversity[line_qpsk_m1_s12]`` for the diversity build,
       and ``[control_qpsk_dc_s21]`` and ``[control_qpsk_between_s23]`` for
       the controls

The test order comes from ``dv/tests/durations.json``, which holds the CPU
seconds of each build and test. ``make test`` writes the times of its run to
``build/test_times.jsonl``, and ``python dv/tests/durations.py
build/test_times.jsonl`` enters them in the table. The table now holds the
times of the instrumented run below.

The transaction model loads galois and builds its field on first use. A
simulation whose bench never decodes a codeword no longer spends several
CPU-seconds on it. On the loaded machine a process that loaded the model,
galois and the field took 7.2 CPU-seconds, and one that loaded the model alone
took 1.7.

Lint and elaboration
~~~~~~~~~~~~~~~~~~~~

``make lint`` runs ``verible-verilog-format --verify`` on every SystemVerilog
file and then Verilator ``-Wall`` and slang on both builds. ``make elab``
reads both builds into Yosys with ``read_slang`` and fails on a latch, a
combinational loop, or an undriven or multiply driven net.

Whole-block models
~~~~~~~~~~~~~~~~~~

The whole-block models make public only the ports and the signals listed in
``dv/tests/top/bgl_bdm_public.vlt``, which keeps them about six times faster.
A whole-block bench that reads another internal signal adds it there.

Measured make ci
----------------

We ran ``.ci/run`` on a clean clone of ``42a6f36`` with an empty HOME on an
eight-core machine with no other load. The test stage ran 764 tests on
instrumented builds: 757 passed, and the seven listed known failures among
them failed as listed.

.. list-table:: Coverage of the ``make ci`` test stage (``make coverage``)
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ingest
     - 98.6 % (364 of 369)
     - 100.0 % (112 of 112)
   * - derotator
     - 100.0 % (354 of 354)
     - 100.0 % (40 of 40)
   * - matched_filter
     - 99.1 % (221 of 223)
     - 100.0 % (44 of 44)
   * - frequency_search
     - 99.3 % (576 of 580)
     - 99.0 % (283 of 286)
   * - acquisition_control
     - 99.2 % (818 of 825)
     - 96.9 % (219 of 226)
   * - offset_store
     - 100.0 % (296 of 296)
     - 100.0 % (76 of 76)
   * - timing
     - 97.8 % (444 of 454)
     - 98.8 % (160 of 162)
   * - interpolator
     - 100.0 % (126 of 126)
     - 100.0 % (46 of 46)
   * - carrier
     - 98.4 % (506 of 514)
     - 99.4 % (165 of 166)
   * - demapper
     - 99.7 % (928 of 931)
     - 100.0 % (104 of 104)
   * - frame_sync
     - 100.0 % (911 of 911)
     - 100.0 % (324 of 324)
   * - path
     - 100.0 % (31 of 31)
     - 100.0 % (8 of 8)
   * - selector
     - 96.3 % (392 of 407)
     - 95.0 % (114 of 120)
   * - deinterleaver
     - 99.7 % (364 of 365)
     - 97.2 % (103 of 106)
   * - rs_decoder
     - 100.0 % (351 of 351)
     - 100.0 % (140 of 140)
   * - registers
     - 99.4 % (354 of 356)
     - 96.5 % (83 of 86)
   * - common
     - 99.7 % (344 of 345)
     - 97.4 % (37 of 38)
   * - whole block
     - 99.2 % (7,380 of 7,438)
     - 98.8 % (2,058 of 2,084)

Every unit is above 90 % of lines and branches, and all 119 cover points of the
plan were hit. Three constant functions that only build ROM localparams are
excluded (``dv/coverage_exclusions.txt``).

.. list-table:: Stages of the measured ``make ci``
   :header-rows: 1

   * - Stage
     - Wall (s)
     - CPU (s)
   * - lint
     - 23
     - 23
   * - elab
     - 45
     - 46
   * - formal
     - 83
     - 140
   * - mutants (61 rows)
     - 613
     - 2,096
   * - test (764 tests, instrumented)
     - 1,285
     - 7,785
   * - coverage
     - 33
     - 33
   * - all
     - 1,318
     - 10,123 (168.7 CPU-minutes)

The test stage starts first and runs beside lint, elab, formal and the
mutants, so the wall of the whole is about that of the test stage. The whole
``.ci/run``, with the package installs, took 22.4 minutes and 169.1
CPU-minutes. On a two-core machine the same work would take at least 85
minutes. The run used 7.4 GB of disk in ``build/``, because the mutant stage
keeps only the log of each row.

Limits of the measurement
~~~~~~~~~~~~~~~~~~~~~~~~~

- The mutant stage runs on instrumented builds and is the second largest, at
  29.8 CPU-minutes. Its row M25 still runs all ten RS tests.
- The test order comes from the committed duration table, which goes stale
  as tests are added. It was last written from the ``make ci`` run above.
- Only the store and saturation cover points count from the first reset. The
  frame, path, register, report, interrupt, deinterleaver, selector, RS and
  top cover modules still count from the start of the simulation.

Mutants
-------

``make mutants`` runs the rows of ``dv/mutants/mutants.tsv`` whose units are
listed in ``dv/mutants/enabled.txt``. Each row is applied to a copy of the
tree and run against the test named in the row. All 61 rows run in ``make
ci``. The ten rows drawn last (M61 to M70, ``dv/mutants/README.md``) were run
alone before the final CI run, and M64 and M69 survived them and are proved
equivalent with eqy.

.. list-table:: Survivors
   :header-rows: 1
   :widths: 16 84

   * - Rows
     - Closed by
   * - M24
     - the waiver of ``dv/mutants/waivers.tsv``, with its reason. It was
       judged equivalent by reading the code, not by a proof. The unit alone
       is not equivalent, because the row relies on the writer's byte order
       and on the read side, so eqy on the unit fails.
   * - M16, M25, M38, M42
     - proofs of equivalence with eqy, run by ``make prove``
   * - M69
     - a proof of equivalence with eqy, run by ``make prove``
   * - M64
     - a proof of equivalence with eqy, run by ``make prove``. The row
       changes the reset value of a frame lock flag that every entry to the
       header state overwrites. The state register and the flag are left
       unmatched, the ports that decode the state are bound, and ABC's PDR
       proves the partition that holds the state machine, where induction at
       depth 4 fails from unreachable pairs of states.
   * - M58
     - a SymbiYosys induction proof, run by ``make prove``. The row changes a
       bit of the likelihood weight's energy sum that the symbol spacing keeps
       clear, and the proof shows it equivalent over the reachable states.
       The requirements name eqy or mcy. With the sum left inside its
       partitions, eqy's induction fails from sums that reset never reaches,
       and ABC's PDR did not close the partition within 25 minutes, so the
       row keeps its SBY proof.

``make prove`` is not part of ``make ci``, because its proofs take about
33 minutes for M16, M38 and M42, and the M25 proof alone took 36 minutes
with two jobs on ``8c02d0a``. The M64 proof took 61 seconds (105
CPU-seconds) with two jobs on ``8fb2d6e``.

- No row was drawn from the timing rate, offset store, controller or verdict
  threshold logic, nor from the changes added last (the two-window blockage
  entry, the carrier seed wait, the timing envelope, the held lock detector,
  the warm window lock clear, the eight-frame warm search and the store's
  stamp and boundary rule).
- Rows whose lines moved with those changes were moved to the line that holds
  their text. ``make prove`` was not run again after ``bgl_regs.sv`` changed
  under M38.
- Until the runner checked each row's line, M01, M06 and M32 ran on another
  line holding the same text. On their own lines they are killed.
