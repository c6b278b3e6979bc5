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

``make coverage`` runs ``make test`` again with ``BGL_COVERAGE=1``, so every
Verilator build of that run is made with ``--coverage-line --coverage-user``
and every simulation writes its own data file to ``build/coverage/data`` (one
file per build, test and seed). It then merges the files with
``verilator_coverage --write`` and prints the figures of the RTL per unit and
for the whole block, then every cover point of this plan that was not hit. The
line and branch figures count only the files under ``rtl/``. Testbench modules
and the checkers are left out. ``python dv/coverage_report.py --files
--missed`` adds the figures of every file and the lines and branches that were
not hit. The data of a failed test, a listed known failure included, are
deleted, so its coverage is not counted.

Coverage is not collected in ``make ci``. In a ``make ci`` run on eight cores the
coverage build of the path model was still compiling after twenty-two minutes,
and the whole-block simulations take about 2.8 times the CPU with coverage, so
``make ci`` with coverage in every build did not fit its time. No full
coverage run has been made yet.

We count coverage the way Verilator instruments it:

- A line is a source line inside a block or branch that Verilator instruments
  (procedural code). It is hit when the block that holds it ran at least once
  in any instance. Continuous assignments carry no line points.
- A branch is each arm of an ``if``, ``else`` and ``case`` and each side of a
  conditional operator in procedural code, hit when it was taken once.
- Instances and parameter values of one module are merged, so a line is hit
  when any instance ran it. Code of a parameter value that no build uses is
  not elaborated and does not count.
- Cover properties of instances with equal parameters are merged as well,
  under a hierarchy name with a wildcard. The saturation cover points are
  therefore given the unit's mask group as a parameter, so that each unit
  keeps points of its own.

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
that the plan does not list, and every missed target. An exclusion is a line
of ``dv/coverage_exclusions.txt`` in the form ``rtl/FILE.sv:LINE[-LINE]
reason``, and an exclusion that matches no point fails the report. A unit
under target gets tests, not exclusions. A target that no test can reach is
listed in ``dv/coverage_known.txt`` (``unit NAME | figure | reason`` or
``point NAME | figure | reason``) and in the known issues of the README, and
the report prints it as a known miss.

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
     - ``bgl_fft256*``, ``bgl_freq_*``, ``bgl_seq_*``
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
