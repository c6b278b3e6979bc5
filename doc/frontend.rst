Sample front end
================

The front end of a path is three sample-rate units in a row: ``bgl_ingest``
removes DC, detects blockage and scales the samples to a fixed RMS,
``bgl_derotator`` removes the carrier offset, and ``bgl_matched_filter``
applies the root-raised-cosine filter. Each takes at most one sample per cycle
with a valid and no ready, registers its outputs and reports its saturations
on a 4-bit ``saturate_o``, one pulse per saturating sample.

Ingest
------

Ingest is ``bgl_ingest`` with the blockage detector in
``bgl_ingest_blockage``. The detector holds the window energy, the reference,
the thresholds and the blocked decision. Its window RAM and confirmation RAM
also delay the raw samples for the sample path. The tag alignment, the DC
loop, the AGC and the outputs stay in ``bgl_ingest``, which passes the running
DC estimate to the detector.

Every register of the ingest sample path advances on ``sample_valid_i``. All
delays and loop delays are therefore counted in samples, and the output
stream is the same for any spacing of the input valids. Sample ``s`` leaves
the unit one cycle after input sample ``s + 140`` arrives (``2 x WINDOW + 12``
with the window of 64 samples), so the last 140 samples stay inside until more
samples come.

Window energy and blockage
~~~~~~~~~~~~~~~~~~~~~~~~~~

The energy of a sample is taken against the running DC estimate, rounded to
whole ADC LSBs: ``p = re^2 + im^2``. The window energy ``E[j]`` is the sum of
``p`` over samples ``j - 63 .. j``, kept as a running sum. The window RAM
(``bgl_ram_1r1w``, 64 words of 48 bits) holds each raw sample together with
its rounded DC-free value, so the sample leaving the window subtracts exactly
what it added and the sum never drifts.

The reference ``R`` tracks the unblocked level once per window:

- The energy of the eighth window (samples 448 to 511 after reset) becomes
  ``R``. By then the DC loop has passed its first gears (see DC removal), so an
  offset present from the first sample is not learned into the reference.
- At every later window end ``j`` (``j mod 64 = 63``) that is judged
  unblocked, ``R += round((E[j] - R) / 2^ref_shift)``, rounded half to even.
- ``R`` is an integer, so it settles within ``2^(ref_shift-1)`` of a steady
  window energy.

Each sample's window is compared with both thresholds, and the state changes
with hysteresis:

- Unblocked to blocked when ``E[j] * 2^16 < enter_threshold * R`` and the
  same held for ``E[j - 64]``, the window just before.
- Blocked to unblocked when ``E * 2^16 > exit_threshold * R``.

The entry is confirmed over two windows that do not overlap, because a
single window is too short at low Es/N0. At 6 dB with the blocked level at
0.5 of the reference, the spread of a 64-sample window leaves an entry
threshold only about 2.9 standard deviations from either level. With a
decision on a single window, a path in traffic entered false blockages many
times per run of ``make reacquisition`` (commit not recorded). Requiring both
windows below the threshold squares the chance for a single false window. It
has two costs:

- 64 samples (16 symbols) more latency through ingest, for every sample and
  not only at an entry. A 64 x 24-bit confirmation RAM (``bgl_ram_1r1w``,
  1,536 bits) behind the window RAM gives the extra delay.
- A window is below the entry ratio ``r`` once more than
  ``F = (1 - r) / (1 - b)`` of it is blocked, with ``b`` the blocked level
  against the reference. Both windows need that, so the shortest gap that is
  tagged grows from ``F`` to ``2F`` windows. That is 112 samples at the reset
  ratio with no noise left in the gap, and 81 samples at BPSK 6 dB with the
  reacquisition bench's ratio of 0.684. A shorter gap passes untagged, and
  its symbols reach the outer code as errors, not erasures. The gaps that the
  block must bridge last milliseconds.

There is no divide. ``ratio * R`` is formed exactly from two 16 x 15
partial products, and the comparison uses ``floor(ratio * R / 2^15)`` with a
flag for the remainder. Decisions start with sample 515 (counting from 0 after
reset), and a new reference applies from the fourth sample after its window
end.

A sample is tagged blocked when any decision within the 128 samples from it
on was blocked. A blocked decision thus tags its own window and the window
before it, which confirmed the entry, so the tag still starts with the first
window below the threshold. The sample path waits for the last decision that
can tag a sample, 127 samples after it. A counter of unblocked decisions in a
row gives the tag (blocked while it is below 128). The tag covers every
sample of a gap and extends it by less than one window on each side, because
every decision in the blocked state is preceded by the confirmed window.

With the default ratios (entry 1/8, exit 1/2) and a step change of level,
entry is decided 1 5/8 windows into the gap with the tag starting 3/8 of a
window before it, and exit 1/3 of a window after the return, which
``ingest_hysteresis`` measures exactly.

While the detector is blocked, ``R`` holds. The DC loop and the AGC sit behind
the delay line and hold for exactly the tagged samples, so no blocked sample
moves either loop.

Reload
~~~~~~

A pulse on ``acq_ingest_reload_i`` loads ``R`` with the present window energy
(the window ending six samples before the latest input sample), clears the
blocked state and drops the two comparisons in flight, which used the old
reference. The tag then clears as the windows judged blocked pass. The first
untagged output is the sample that arrived eight samples before the pulse,
and it leaves when the 69th sample after the pulse arrives. This is the
exit for a return below the exit ratio, such as a weaker carrier after a
tunnel (Design review, S1). A pulse in a cycle with a valid sample also forces
that sample's decision to unblocked.

Acquisition trials
~~~~~~~~~~~~~~~~~~

The acquisition controller runs trials through a long blockage, and while one
runs it holds ``acq_ingest_trial_i`` high. Every sample passed on while it is
high leaves with its blocked tag clear, so that the units behind ingest work on
it as on any signal. Nothing else changes: the detector, the reference, the
DC and AGC holds and ``ingest_acq_blocked_o`` still follow the detector's tag.
A return 9 dB weaker therefore leaves at the level the AGC held, 9 dB under the
target, until the reload that ends a locked trial lets the AGC pull it up.

DC removal
~~~~~~~~~~

The estimate ``D`` is Q12.20 in ADC LSBs. The aligned sample becomes
``y = round((x * 2^20 - D) / 2^17)``, Q12.3 in 16 bits, and ``D`` then steps by
``y * 2^(17 - s)`` unless the sample is tagged. No bit of the step is lost for
any shift. ``dc_shift = 0`` stops the loop and holds ``D``.

The loop is ``D[n+1] = D[n] + mu * (x[n-1] - D[n-1])`` with ``mu = 2^-s``, a
delay of two samples. Its characteristic ``z^2 - z + mu`` is stable for every
``mu < 1``, so for every shift from 1 to 15. For white input the estimate
carries noise of about ``RMS * sqrt(mu / 2)``. With the carrier near DC the
signal's spectral density at DC is about four times its average, so the
signal's share is about twice that. A slow loop (a shift of 10 or more) is the
normal setting.

A slow loop alone would leave a start-up offset in the samples for tens of
thousands of samples. The first frequency search takes its frames a few hundred
samples after the first sample, and an offset in its input turns the cross
terms of the M-th power into lines (for example ``6 D^2 s^2`` of the fourth
power, a line at twice the carrier offset for the BPSK unique word and header),
which can outweigh the carrier's own line. The loop therefore starts in a fast
gear after reset and steps down to the register's rate:

- The gear ``g`` is 2 after reset. Every sample step of ``D`` counts, and after
  ``2^g`` steps in gear ``g`` the gear moves to ``g + 1``, up to 15. Tagged
  samples take no step, so the gears hold through a blockage.
- The shift of a step is ``s = min(g, dc_shift)``, with the gear as it stands
  before that step. A new ``dc_shift`` applies from the second cycle after it
  is written.
- The first steps thus form a running mean. A constant offset is gone to
  within the estimate noise of the present gear after about a hundred steps,
  and the gear reaches 14 after 16,380 steps. At the first search's frames the
  residual is a few percent of the RMS.

Only a reset starts the gears again from 2. The first decision step after
reset takes a gear above 10 back to 10 (below).

Decision-directed steps
~~~~~~~~~~~~~~~~~~~~~~~

With the carrier at or near DC the signal has a mean of its own. The unique
word and the header repeat nearly unchanged in every burst (for QPSK bursts of
RS(48,32) their symbols sum to 0.072 of the symbol count), and the random
payload adds a mean that wanders from burst to burst. A first-order loop
cannot tell either from an offset of the analogue front end. It learns
``D + mean(s)`` and subtracts it from every sample, payload included.

Carrier recovery therefore tells the loop what the signal contributed. A
symbol ``a`` adds ``A a`` to the mean of its four samples (``A`` the signal
amplitude, the pulse samples summing to four), so each decided symbol steps
the estimate back by

.. code-block:: text

   D -= 4 A e^(j beta) 2^-s

with ``s`` the shift that the sample steps take at that moment and ``beta``
the symbol's direction at the ingest input. The loop then converges to ``D``
alone, and in lock its input is the noise and the error of ``D``.

- Carrier recovery sends the direction of the decided point
  (``crec_ingest_decision_phase_o``), which is the measured phase less the
  loop error, taken before the loop's NCO and the UW rotation come off. It
  does not depend on the M-fold ambiguity, so unconfirmed symbols step too.
  Symbols that are blocked or frozen by a hold send nothing, and nothing is
  sent while the lock detector is low (carrier notes, Decisions for the DC
  loop).
- Ingest adds the derotator's phase at the symbol's centre sample
  (``derot_ingest_phase_i``). The decision reaches ingest 35 samples and 39
  cycles after that sample entered the derotator (74 samples at one sample
  per cycle, from the pipeline depths of the derotator, matched filter,
  interpolator and carrier recovery). The derotator therefore takes the FCW
  times the samples in between off its accumulator before it sends the phase
  (see Derotator). The direction is then right for any FCW to within the
  part of a sample by which the symbol's centre misses its nearest sample,
  at most ``pi f / 4`` rad for a carrier at ``f`` Rs (0.1 rad at 1/8 Rs).
- The steps are taken whenever the carrier loop is locked, at any carrier
  frequency. Away from DC the signal still has a mean when the carrier sits
  on a line of the burst rate (``k / T``, ``T`` the time from one unique
  word to the next), because the repeated unique word and header then turn
  by whole cycles from burst to burst. For QPSK bursts of RS(48,32), 352
  symbols long, that mean is about 0.06 of the amplitude on the first line
  against 0.07 at DC. Because each direction carries its own symbol's
  phase, the steps take the mean out wherever the carrier sits.
- ``A`` is the input RMS, ``agc_target / (8 g)`` with the AGC gain
  ``g = (1 + f) 2^int(L)``. A 64-entry table of ``1 / (1 + f)`` at the
  midpoints of the top six fraction bits (``bgl_ingest_inverse_rom``,
  generated by ``rtl/gen/gen_carrier_tables.py``) gives
  ``amplitude = round(agc_target / (1 + f))`` within 0.8 %, and the step is
  ``amplitude * cos(beta) * 2^(4 - int(L) - s)`` in Q12.20, rounded once.
  The RMS includes the noise, so ``A`` is ``sqrt(1 + 4 / (Es/N0))`` times the
  amplitude, 2 % high at 20 dB and 41 % high at 6 dB. The loop then removes
  that share more than the signal's mean, which only matters where the bias
  is far below the noise.
- cos and sin come from one quarter-wave table (``bgl_cos_rom``, the
  midpoints of 256 steps), addressed by the top ten bits of ``beta`` and read
  for the real rail and then for the imaginary one.
- One 17 x 17 multiplier serves the steps. A decision takes it for two
  cycles, and in every other cycle it forms ``amplitude`` from the target and
  the table, which is held while a decision uses it. One shifter rounds the
  two rails in turn. Each rail passes the table read, the sign, the product
  and the rounding, the imaginary rail one cycle behind the real one, and
  the step is added to ``D`` six cycles after the decision arrives, in the
  same stage as the sample step and in a cycle with or without a sample.
  Decisions are at least three cycles apart, so two never meet.
- Nothing is taken during an acquisition trial, whose samples take no DC
  step, or with ``dc_shift = 0``. A decision still in the pipeline when the
  lock falls is dropped.
- The first step after reset takes a gear above 10 back to 10, and the
  gears climb from there. That step itself still takes the shift of the old
  gear. The mean learned in the start-up gears before the first carrier
  lock, at gear 11 or 12, then decays within a few thousand samples instead
  of tens of thousands. Later steps never drop the gear (``decision_seen_q``
  records the first one). A drop at each return from a gap would throw away
  the accuracy that the estimate had reached, and a lock taken by chance off
  the carrier, as a loop held at a warm prediction can take, would then step
  the estimate at the fast shift with decisions that are noise.

Symbols that the demapper erases for a low reliability still step, because
their samples stepped the loop, and leaving them out would leave their share
of the mean. A wrong decision only scales the removed mean by the symbol error
rate.

AGC
~~~

The gain is ``2^L`` with ``L`` in Q5.27, clamped to [-4, 12). ``L`` is rounded
to Q5.15 and applied as a shift by its integer part and a multiply by the
mantissa ``1 + f`` (Q1.15, ``f`` the fraction). The output is
``round(y * (1 + f) * 2^int(L))`` in 16 bits, scaled so that its complex RMS
settles at ``agc_target`` (values above 32767 act as 32767).

The loop steps ``L`` by

.. code-block:: text

   step = (T^2 - re^2 - im^2) / 2^(2k) * 2^-(agc_shift + 7),   2^k <= T < 2^(k+1), k >= 8

with ``T`` the target, using the output sample's power. The normalised error
is Q3.14 in 17 bits and the step is 24 bits in LSBs of ``L``, each through
``bgl_round_sat``. From ``L`` to ``L`` the loop passes eight registers (gain
rounding, multiply, output, squares, error, normalise, step, update), so the
step taken at sample ``n`` uses the output of sample ``n - 7``.

Linearised, the loop is ``L[n+1] = L[n] - K * L[n-7]`` with
``K = 2 * (T^2 / 2^(2k)) * mu / (1 + f)`` and ``mu = 2^-(agc_shift + 7)``.
``T^2 / 2^(2k)`` lies in [1, 4) and ``1 / (1 + f)`` in (0.5, 1], so ``K`` lies
between ``mu`` and ``8 mu``:

- The characteristic ``z^8 - z^7 + K`` is stable for
  ``K < 2 sin(pi/30) = 0.209``.
- It settles without ringing for ``K < 7^7 / 8^8 = 0.049``.
- The largest ``K`` is 1/16, at ``agc_shift = 0`` with ``T`` just below a
  power of two, which is stable with a margin of 3.3.
- At a target of 8192 ``K`` lies between ``2^-(agc_shift+7)`` and
  ``2^-(agc_shift+6)``, below the ringing bound for every shift, and the time
  constant is 64 to 128 samples at ``agc_shift = 0``.

Fixed-point formats and flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ==========================  ===============================
Quantity               Format                      Note
=====================  ==========================  ===============================
input                  12-bit two's complement     ADC LSB
DC estimate            Q12.20, 32 bits             saturated
DC-free sample         Q12.3, 16 bits              into the AGC
energy sample          12 bits, whole LSBs         against the running DC estimate
window energy ``E``    30 bits unsigned            64 samples
reference ``R``        30 bits unsigned            integer
ratios                 Q0.16                       ``ingest_cfg_t``
log2 gain ``L``        Q5.27                       clamped to [-4, 12)
output                 16 bits                     RMS ``agc_target``
=====================  ==========================  ===============================

=========  =====================================================
Flag bit   Saturation counted
=========  =====================================================
0          DC-free sample, DC estimate, decision step, amplitude (cannot occur)
1          energy sample, reference step and sum (the last two cannot occur)
2          AGC output
3          gain rounding (cannot occur), AGC error, AGC step, gain clamp
=========  =====================================================

Bit 3 counts the normalised power error (Q3.14 in 17 bits) saturating on a
single output sample above about 2.24 times the target at the reset target
(1.41 to 2.24 times, by target), which the peaks of a nominal signal reach. It
also counts the step and the clamp on a large overload or a silent input that
drives the gain to its limit, and the AGC error clipping at -4 while the loop
pulls down a strong return. The gain rounding cannot saturate.

Limits
~~~~~~

- An offset that appears or changes after start-up is followed only at the
  register's rate, with a time constant of ``2^dc_shift`` samples (16,384 at
  reset) once the gears have climbed. Until the loop has removed it, it costs
  a search as a start-up offset would without the gears.
- While the carrier is unlocked after the first lock, for example through an
  untagged fade or a cold search, the loop learns the signal's own mean where
  the carrier sits at DC or on a line of the burst rate. When the lock
  returns, the steps take that mean out only at the present shift (a time
  constant of 16,384 samples at the reset shift), because the gear is not
  dropped again.
- A decision steps the estimate about 38 samples and 45 cycles after its
  symbol's samples took their step (83 samples at one sample per cycle), so a
  run of equal symbols moves the estimate by up to ``83 x 2^-s`` of the
  amplitude until its decisions arrive (0.5 % at the reset shift, 8 % at gear
  10 just after lock).
- The phase sent to ingest assumes that the FCW held over the decision
  delay. For 74 samples after an FCW move (a search result, a warm seed or
  an FCW step) the directions are off by the move times the samples before
  it. A move that comes with a reseed drops the lock two cycles later, so
  only an FCW step sent while the loop stays locked (acquisition notes, FCW
  steps) reaches decisions this way, about 18 symbols of steps at most. A
  misturned step is off by at most twice its size, so together they move
  the estimate by at most 0.14 of the amplitude at gear 10 and 0.009 at the
  reset shift, and much less for the small moves of an FCW step. We accept
  this, and the loop removes it at its own rate.
- The detector sees only samples that arrive. A gap with no samples at all is
  invisible to it, so a testbench must drive at least two windows of
  low-level samples for a gap to be tagged.
- A tagged stretch over a header or unique word still costs the burst, and
  at D = 1 the whole frame.

Derotator
---------

The NCO accumulates ``fcw_i`` once per sample in a 32-bit phase. Each sample
is mixed with the phase it arrives at, and the FCW presented with it moves
the phase of the next sample, so a new FCW applies from the next sample on.
The first sample after reset has phase 0. The output is

.. code-block:: text

   out = in * exp(-j 2 pi phase / 2^32),
   re = round((re * cos + im * sin) / 2^15),  im = round((im * cos - re * sin) / 2^15)

so a carrier at ``+fcw / 2^32`` cycles per sample is moved to DC.

The table phase is the top 20 bits of the accumulator: 2 quadrant, 8 address
and 10 interpolation bits. Dropping the lower 12 bits is the usual NCO phase
truncation, a modular quantity with nothing to saturate, and its effect is in
the measured spur level.

- The table (``bgl_derot_table``, generated by ``rtl/gen/gen_derot_table.py``)
  holds ``round(32767 sin(pi k / 512))`` for ``k = 0 .. 256`` with the
  difference to the next entry in 8 bits. It is split into two banks of 128
  points and a constant for ``k = 256``, and the bank is picked in the read
  stage, so that no inferred table is over the 4,096 bits that the layout flow
  accepts.
- Quadrants 1 and 3 read the table at ``2^18 - position``, quadrants 2 and 3
  negate, and the cosine is the sine a quadrant on.
- The value is ``round((T[a] * 2^10 + D[a] * frac) / 2^10)`` in Q1.15, with
  the sign applied before the rounding.

The pipeline is eight cycles from input valid to output valid (accumulator,
fold, table read, interpolation multiply, interpolation add, sign and
rounding, mixer multiply, mixer add and rounding). The blocked tag travels
with its sample. Flag bits 0 and 1 count the real and imaginary outputs, and
bit 2 the sine and cosine rounding, which cannot saturate.

Phase for ingest
~~~~~~~~~~~~~~~~

The DC decision steps of ingest take one registered signal from the
derotator, which changes in every cycle, with or without a sample.
``derot_ingest_phase_o`` in cycle ``t`` is the top 16 bits of
``P - F * (35 + n)``, computed modulo ``2^20`` on the top 20 bits of the
accumulator ``P`` and of ``fcw_i`` (``F``) as they stood in cycle ``t - 3``.
``n`` is the number of sample valids in the 35 cycles ``t - 38`` to
``t - 4``. The two counts come from the parameters
``DECISION_DELAY_SAMPLES`` (35) and ``DECISION_DELAY_CYCLES`` (39, less the
three lead stages and one cycle), which ``bgl_demod_path`` sets to the
pipeline depths. Dropping the low 12 FCW bits costs at most 74 x 2^12
accumulator steps, 4.4e-4 rad.

The lead takes a 20 x 7 multiply, a 35-cycle history of the valids and a
20-bit subtract.

Matched filter
--------------

Each rail (``bgl_fir_rail``) is a direct-form 65-tap FIR with symmetric
folding. The delay line advances on ``sample_valid_i``. The pre-adders form
``x[n-k] + x[n-64+k]`` (17 bits) at the valid, and a pipeline follows with one
stage of 33 multipliers (17 x 15), three stages of three-input adds
(33, 11, 4 and 2 partial sums) and a final add with the rounding. The output
register is six cycles after the input valid, and the output of sample ``n``
has its symbol peak at the centre tap, 32 samples back.

Coefficients
~~~~~~~~~~~~

``rtl/gen/gen_mf_coeff.py`` writes ``bgl_mf_coeff_table`` with one set per
``rolloff_e`` value. The 65 taps of the root-raised-cosine at four samples per
symbol are scaled so that their squares sum to 1/4, then rounded to Q0.15
(15 bits signed). The generator checks that the sum of ``|c|`` is below
``2^16``, so every partial sum of a full-scale input fits in 32 bits.

The output is ``round(sum(c[k] x[n-k]) / 2^15)`` in 16 bits, which gives:

- A PSK signal shaped by the same pulse at input RMS ``A`` reaches magnitude
  ``A`` at the symbol instants (unity gain at the symbol peak).
- White noise loses 6.02 dB.
- With the AGC target of 8192 the symbol instants are at 8192, and the
  largest rail value seen for random QPSK is 17096 at roll-off 0.05
  (``mf_scaling``, recorded in commit ``89e3157``).
- The worst case over all symbol patterns is 2.63 times the symbol magnitude
  for BPSK at roll-off 0.05, so a noise-free signal never saturates for ``A``
  up to 12450.

The bank is loaded in one cycle, two cycles after ``rolloff_i`` changes, so
every output is built from one set. Each rail has its own copy of the bank
register, which halves the fan-out of a coefficient bit. The copies carry a
keep attribute, because synthesis would otherwise merge them. The acquisition
controller owns the roll-off. It uses the 0.35 set for the cold search and
loads the configured set once the frequency is found (Design review, R22).

Blocked tag
~~~~~~~~~~~

An output is blocked when any of the 65 samples under the filter was (Design
review, R15). A counter of unblocked input samples in a row gives the tag,
which travels in step with the rails. The counter starts from zero, so the
first 64 outputs after reset, built on a stale delay line, are blocked too.
Flag bits 0 and 1 count the real and imaginary outputs, and only once the
delay line has filled.

Latency
-------

======================  =========================  ==================================
Unit                    Samples                    Cycles at one sample per cycle
======================  =========================  ==================================
ingest                  140                        141
derotator               0                          8
matched filter          32 to the symbol peak      38
front end               172 to the symbol peak     187
======================  =========================  ==================================

Verification
------------

The benches are in ``dv/tests/frontend`` and run with ``make test``. The
models are written from these notes: ``ingest_model.py`` follows the sample
recurrences above, ``nco_model.py`` the table and mixer, and ``mf_model.py``
derives the coefficients from the root-raised-cosine formula itself.
Checkers in ``dv/sva`` assert the fixed latencies, the tag alignment, the holds
while blocked, the effect of a reload and the ranges of the gain and
reference. ``bgl_ingest_blockage_sva`` is bound to the detector (reference
hold, reload, reference range, blocked decision to tag) and
``bgl_ingest_sva`` to the rest of ingest (output tag, DC and gain holds, gain
range, the decision steps and their enable, and the one gear drop after
reset).

.. list-table:: Front-end benches
   :header-rows: 1
   :widths: 22 44 34

   * - Test
     - Check
     - Result
   * - ingest_model_match
     - every output and tag against the model over gaps, a weaker return and a reload, with sparse valids
     - bit-exact, 13,000 samples
   * - ingest_hysteresis
     - levels 1, 1/4, 1/20, 1/4 and 1 of the reference
     - one blocked run, entry and exit at the predicted samples
   * - ingest_reload
     - return 9 dB weaker, reload, then a fade
     - blocked until the reload, clear within a window after it, fade entered and left
   * - ingest_trial
     - return 9 dB weaker, a trial, a reload inside it
     - samples and detector tag bit-exact with the model as without the trial, sample tags clear exactly for the samples passed on during the trial
   * - ingest_hold
     - gap carrying another DC offset
     - level within 0.5 dB and DC within 8 % of the RMS after the return
   * - ingest_alignment
     - exact zeros in a gap
     - all tagged, tag within a window of them, latency 140 samples and one cycle
   * - ingest_agc
     - three input levels, each from reset
     - RMS within 0.25 dB of 8192, no output saturation
   * - ingest_dc
     - offset twice the signal RMS
     - removed by more than 30 dB
   * - ingest_dc_decisions
     - bursts of 352 QPSK symbols whose first 160 repeat (mean 0.338 of the RMS over them, 0.151 over the stream) over a real offset, every symbol's direction sent 80 samples after its DC step from sample 12,000 on, then the same without the carrier lock
     - estimate error 0.149 of the RMS before the lock, over the last four bursts mean 0.0029, RMS 0.0084 and largest 0.024 (limits 0.005 and 0.015 on the first two), gear 13 to 10 at the first step, bit-exact with the model without the lock
   * - ingest_dc_gear_once
     - a decision for every symbol with the lock high over samples 12,000 to 19,999, 22,000 to 29,999 and 35,000 to 39,999
     - gear 13, 13 and 14 before the three lock spans and 10, 13 and 14 over their first 16 samples, and no fall of the gear after the first drop
   * - ingest_dc_startup
     - offset 1.5 times the RMS from the first sample, reset AGC register (shift 14), then 3 times the RMS after a reset
     - residual DC at most 0.08 of the RMS from output 512 on (0.019, 0.042 and 0.012 over outputs 512 to 1,535, 1,536 to 4,095 and 8,192 to 16,383), bit-exact with the model, no blockage tagged
   * - derot_exact
     - random samples, tags and FCW changes, sparse valids
     - bit-exact, 6,000 samples
   * - derot_ingest_outputs
     - valid densities from 1/8 to 1, FCW changes
     - phase bit-exact with the cycle model, 12,000 cycles
   * - derot_latency
     - dense input
     - 8 cycles
   * - derot_spurs
     - four FCWs, 8,192 samples each
     - worst spur -107.8 dBc
   * - derot_spurs_long
     - eight FCWs, 65,536 samples each (``make targets``)
     - worst spur -100.2 dBc
   * - mf_rolloff_005 to mf_rolloff_035
     - PSK with full-scale noise bursts and blocked bursts, sparse valids
     - bit-exact, 6,000 samples each
   * - mf_switch
     - roll-off change between two samples
     - bit-exact on both sides
   * - mf_scaling
     - QPSK at RMS 8192 for every roll-off, white noise at RMS 8192
     - symbol instants 0.00 to +0.02 dB, noise -6.06 dB, no saturation

The results were recorded in commit ``89e3157``, except those of
``ingest_trial`` (``710b022``), of ``ingest_alignment`` (``03822cf``) and of
``ingest_dc_decisions``, ``ingest_dc_gear_once`` and ``derot_ingest_outputs``
(the commit that adds ``ingest_dc_gear_once``).

The spur level is measured on the output after subtracting the exact carrier
(least-squares amplitude on the ideal phase), so the window's own leakage,
about -92 dB at seven bins, does not limit it. The target is -80 dBc.

``dv/tests/path/test_path_dc.py`` runs the DC loop on the path bench, from
the decisions to the estimate. The QPSK cases with the carrier at DC or on a
burst-rate line require the estimate's RMS to stay below 0.04 of the signal
RMS after a settling symbol, and ``carrier_at_dc_short`` requires the error
against a real offset to stay below 0.01 of the RMS.

.. list-table:: Path DC cases
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Case
     - Result
   * - carrier_at_dc
     - 20 dB, carrier at -3e-5 Rs, from symbol 8,192 on
     - RMS 0.0027
   * - carrier_on_burst_line
     - as carrier_at_dc with the carrier on the third burst-rate line, 3/352 Rs (FCW +8.55e-3 Rs), where the sent symbols turned by the carrier have a mean of 0.057
     - RMS 0.0014
   * - carrier_at_dc_short
     - 8PSK bursts of RS(3,1) at 25 dB with the carrier at DC and a real offset of half the RMS, from symbol 8,192 on
     - error RMS 0.0016
   * - carrier_drift_to_dc
     - 20 dB, carrier from +2.5e-3 Rs to DC over symbols 3,000 to 7,000 while tracking (FCW +2.47e-3 Rs, the integrator holding the rest), from symbol 10,000 on
     - RMS 0.0021
   * - carrier_drift_to_dc_far
     - as carrier_drift_to_dc from +8e-3 Rs (FCW +7.61e-3 Rs), one sample per two cycles on average
     - RMS 0.0017
   * - decision_direction
     - 30 dB, carrier at +0.03 Rs, one sample per cycle, the direction ingest forms for each decision against the channel's phase of its symbol from symbol 3,000 on
     - mean error -0.0078 rad (limit 0.05, one sample of the derotator phase is 0.047)
   * - decision_direction_sparse
     - as decision_direction with one sample per 2.5 cycles on average
     - mean error -0.0072 rad

The results were recorded in the commit that adds ``carrier_on_burst_line``.

A reload is checked against the model only in an idle cycle. Its effect in a
cycle with a valid sample is covered by the checkers alone.
